`include "ct_assert.svh"

module ct_gcl_head
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic spare_i,

    input logic                 list_bank_i,
    input logic [GCL_LEN_W-1:0] list_len_i,
    input logic [         31:0] list_cycle_i,
    input logic                 list_drop_i,
    input logic                 list_join_i,

    input logic                 admin_bank_i,
    input logic [GCL_LEN_W-1:0] admin_len_i,
    input logic [         31:0] admin_cycle_i,
    input logic                 admin_want_i,
    input logic                 admin_drop_i,

    output logic                   rd_en_o,
    output logic                   rd_bank_o,
    output logic      [GCL_AW-1:0] rd_addr_o,
    input  gcl_word_t              rd_data_i,

    output logic                  head_ok_o,
    output gcl_run_t [NUM_TC-1:0] head_o,
    output logic     [NUM_TC-1:0] head_full_o,
    output logic                  admin_ok_o,
    output gcl_run_t [NUM_TC-1:0] admin_head_o,
    output logic     [NUM_TC-1:0] admin_full_o
);

  localparam gcl_run_t RUN_MAX = '1;

  typedef struct packed {
    gcl_run_t [NUM_TC-1:0] run;
    logic [NUM_TC-1:0]     full;
  } head_t;

  logic list_active;
  logic admin_active;

  // a read in flight, then a head that waits for its compare with the cycle time
  logic rd_valid_q;
  logic rd_admin_q;
  logic cmp_valid_q;
  logic cmp_admin_q;

  logic head_ok_q;
  head_t head_q;
  logic admin_ok_q;
  head_t admin_q;

  logic list_read_ok;
  logic admin_read_ok;
  logic list_stop;
  logic issue;
  logic issue_admin;
  logic take;
  logic compare;
  logic [NUM_TC-1:0] full_now;
  gcl_run_t [NUM_TC-1:0] run_now;
  logic [GCL_LEN_W-1:0] data_len;
  logic [31:0] data_cycle;

  assign list_active  = (list_len_i != '0) && (list_cycle_i != '0);
  assign admin_active = (admin_len_i != '0) && (admin_cycle_i != '0);

  // Open run from the start of the cycle. A first entry of zero length is skipped, and its run
  // is the one from the cycle start.
  function automatic gcl_run_t head_run(input gcl_word_t word, input logic [GCL_LEN_W-1:0] len,
                                        input logic [31:0] cycle, input tc_t tc);
    logic [31:0] first;
    logic [GCL_RUN_W:0] sum;
    first = (len == GCL_LEN_W'(1) || word.entry.interval > cycle) ? cycle : word.entry.interval;
    if (first == '0) begin
      return word.run[tc];
    end
    if (!word.entry.gates[tc]) begin
      return '0;
    end
    if (first >= 32'(RUN_MAX)) begin
      return RUN_MAX;
    end
    sum = (GCL_RUN_W + 1)'(first) + (GCL_RUN_W + 1)'(word.run[tc]);
    return (sum >= (GCL_RUN_W + 1)'(RUN_MAX)) ? RUN_MAX : GCL_RUN_W'(sum);
  endfunction

  // Entry 0 is read in a free slot of the port, one read at a time, the list in force first.
  // A read or a compare is dropped when its list changes.
  assign list_read_ok = list_active && !head_ok_q;
  assign admin_read_ok = admin_want_i && !admin_ok_q && admin_active;
  assign list_stop = list_drop_i || list_join_i;
  assign issue_admin = !list_read_ok;
  assign issue = spare_i && !rd_valid_q && !cmp_valid_q
      && (issue_admin ? (admin_read_ok && !admin_drop_i) : !list_stop);
  assign take = rd_valid_q && (rd_admin_q ? !admin_drop_i : !list_stop);
  assign compare = cmp_valid_q && (cmp_admin_q ? !admin_drop_i : !list_stop);

  assign rd_en_o = issue;
  assign rd_bank_o = issue_admin ? admin_bank_i : list_bank_i;
  assign rd_addr_o = '0;

  assign data_len = rd_admin_q ? admin_len_i : list_len_i;
  assign data_cycle = rd_admin_q ? admin_cycle_i : list_cycle_i;

  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      run_now[tc] = head_run(rd_data_i, data_len, data_cycle, tc_t'(tc));
    end
  end

  // a class is open through the whole cycle when its head run reaches the cycle time
  always_comb begin
    logic [31:0] cycle;
    cycle = cmp_admin_q ? admin_cycle_i : list_cycle_i;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      gcl_run_t run;
      run = cmp_admin_q ? admin_q.run[tc] : head_q.run[tc];
      full_now[tc] = (cycle >= 32'(RUN_MAX)) ? (run == RUN_MAX) : (32'(run) >= cycle);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      rd_admin_q  <= 1'b0;
      cmp_valid_q <= 1'b0;
      cmp_admin_q <= 1'b0;
      head_ok_q   <= 1'b0;
      head_q      <= '0;
      admin_ok_q  <= 1'b0;
      admin_q     <= '0;
    end else begin
      rd_valid_q <= issue;
      if (issue) begin
        rd_admin_q <= issue_admin;
      end

      // data of the read in the previous cycle
      cmp_valid_q <= take;
      if (take) begin
        cmp_admin_q <= rd_admin_q;
        if (rd_admin_q) begin
          admin_q.run <= run_now;
        end else begin
          head_q.run <= run_now;
        end
      end
      if (compare) begin
        if (cmp_admin_q) begin
          admin_q.full <= full_now;
          admin_ok_q   <= 1'b1;
        end else begin
          head_q.full <= full_now;
          head_ok_q   <= 1'b1;
        end
      end

      // an idle list opens every gate all the time
      if (!list_active) begin
        head_q    <= '{run: {NUM_TC{RUN_MAX}}, full: '1};
        head_ok_q <= 1'b1;
      end
      if (admin_want_i && !admin_active) begin
        admin_q    <= '{run: {NUM_TC{RUN_MAX}}, full: '1};
        admin_ok_q <= 1'b1;
      end

      // the joined list takes the admin head
      if (list_join_i) begin
        head_q    <= admin_q;
        head_ok_q <= admin_ok_q;
      end
      if (list_drop_i) begin
        head_ok_q <= 1'b0;
      end
      if (admin_drop_i) begin
        admin_ok_q <= 1'b0;
      end
    end
  end

  assign head_ok_o    = head_ok_q;
  assign head_o       = head_q.run;
  assign head_full_o  = head_q.full;
  assign admin_ok_o   = admin_ok_q;
  assign admin_head_o = admin_q.run;
  assign admin_full_o = admin_q.full;

  `CT_ASSERT(a_one_read, rd_valid_q |-> !issue)
  `CT_ASSERT(a_read_in_list, (issue && !issue_admin) |-> list_active)
  `CT_ASSERT(a_admin_read_wanted, (issue && issue_admin) |-> admin_want_i)
  `CT_ASSERT(a_no_drop_and_join, !(list_join_i && list_drop_i))
  `CT_ASSERT_KNOWN(a_state_known, {rd_valid_q, cmp_valid_q, head_ok_q, admin_ok_q})
  `CT_COVER(c_admin_read, issue && issue_admin)
  `CT_COVER(c_join_takes_admin, list_join_i && admin_ok_q)

endmodule
