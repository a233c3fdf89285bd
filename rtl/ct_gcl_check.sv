`include "ct_assert.svh"

module ct_gcl_check
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 start_i,
    input logic                 stop_i,
    input logic [GCL_LEN_W-1:0] len_i,
    input logic [         31:0] cycle_i,

    input  logic                   free_i,
    output logic                   ram_req_o,
    output logic                   ram_en_o,
    output logic                   ram_we_o,
    output logic      [GCL_AW-1:0] ram_addr_o,
    output gcl_word_t              ram_wdata_o,
    // the runs read back are overwritten, never used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gcl_word_t              ram_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic busy_o,
    output logic scanned_o,
    output logic refused_o
);

  localparam int unsigned NS_W = 32;
  localparam int unsigned MIN_SEGMENT_NS = 128;
  localparam int unsigned MAX_EMPTY_RUN = 12;
  localparam int unsigned EMPTY_W = $clog2(MAX_EMPTY_RUN + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCAN,
    ST_READ,
    ST_WRITE
  } state_e;

  typedef logic [GCL_AW-1:0] index_t;
  typedef logic [NS_W-1:0] ns_t;

  state_e state_q;
  index_t last_q;
  logic scanned_q;
  logic refused_q;

  // forward pass: read, capture, then one entry a cycle against the time left in the cycle
  logic more_q;
  index_t read_index_q;
  logic fetched_q;
  index_t fetched_index_q;
  logic scan_valid_q;
  index_t scan_index_q;
  ns_t scan_interval_q;
  ns_t left_q;
  logic [EMPTY_W-1:0] empty_q;
  index_t end_index_q;
  ns_t end_dur_q;

  logic scan_last;
  logic reach;
  ns_t dur;
  logic short_segment;
  logic empty_entry;
  logic empty_run;

  // backward pass: each entry is read, then written back with its runs
  index_t index_q;
  logic pending_q;
  gcl_entry_t entry_q;
  logic [NUM_TC-1:0] next_gates_q;
  ns_t next_dur_q;
  gcl_run_t [NUM_TC-1:0] next_run_q;

  gcl_entry_t entry;
  ns_t entry_dur;
  gcl_run_t [NUM_TC-1:0] run;

  function automatic gcl_run_t run_before(input ns_t next_dur, input logic next_open,
                                          input gcl_run_t next_run);
    logic [GCL_RUN_W:0] sum;
    sum = {1'b0, next_dur[GCL_RUN_W-1:0]} + {1'b0, next_run};
    if (next_dur == '0) begin
      return next_run;
    end else if (!next_open) begin
      return '0;
    end else if (next_dur[NS_W-1:GCL_RUN_W] != '0 || sum[GCL_RUN_W]) begin
      return '1;
    end
    return sum[GCL_RUN_W-1:0];
  endfunction

  assign scan_last = (scan_index_q == last_q);
  assign reach = scan_last || (scan_interval_q >= left_q);
  assign dur = reach ? left_q : scan_interval_q;
  assign short_segment = (dur != '0) && (dur < ns_t'(MIN_SEGMENT_NS));
  // the entry that reaches the cycle end always forms a segment, so a run of empty entries
  // never continues across the wrap and needs no second count
  assign empty_entry = (dur == '0);
  assign empty_run = empty_entry && (empty_q == EMPTY_W'(MAX_EMPTY_RUN));

  assign entry = pending_q ? ram_rdata_i.entry : entry_q;
  always_comb begin
    if (index_q < end_index_q) begin
      entry_dur = entry.interval;
    end else if (index_q == end_index_q) begin
      entry_dur = end_dur_q;
    end else begin
      entry_dur = '0;
    end
  end

  for (genvar tc = 0; tc < NUM_TC; tc++) begin : g_run
    assign run[tc] = run_before(next_dur_q, next_gates_q[tc], next_run_q[tc]);
  end

  // ram port, taken only in cycles the list engine leaves free
  always_comb begin
    ram_req_o   = 1'b0;
    ram_we_o    = 1'b0;
    ram_addr_o  = read_index_q;
    ram_wdata_o = '{run: run, entry: entry};
    unique case (state_q)
      ST_SCAN: ram_req_o = more_q;
      ST_READ: begin
        ram_req_o  = 1'b1;
        ram_addr_o = index_q;
      end
      ST_WRITE: begin
        ram_req_o  = 1'b1;
        ram_we_o   = 1'b1;
        ram_addr_o = index_q;
      end
      default: ;
    endcase
  end

  assign ram_en_o = free_i && ram_req_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      last_q          <= '0;
      scanned_q       <= 1'b0;
      refused_q       <= 1'b0;
      more_q          <= 1'b0;
      read_index_q    <= '0;
      fetched_q       <= 1'b0;
      fetched_index_q <= '0;
      scan_valid_q    <= 1'b0;
      scan_index_q    <= '0;
      scan_interval_q <= '0;
      left_q          <= '0;
      empty_q         <= '0;
      end_index_q     <= '0;
      end_dur_q       <= '0;
      index_q         <= '0;
      pending_q       <= 1'b0;
      entry_q         <= '0;
      next_gates_q    <= '0;
      next_dur_q      <= '0;
      next_run_q      <= '0;
    end else if (stop_i) begin
      state_q      <= ST_IDLE;
      more_q       <= 1'b0;
      fetched_q    <= 1'b0;
      scan_valid_q <= 1'b0;
      pending_q    <= 1'b0;
    end else if (start_i) begin
      state_q      <= ST_SCAN;
      last_q       <= (len_i > GCL_LEN_W'(GCL_DEPTH)) ? '1 : GCL_AW'(len_i - GCL_LEN_W'(1));
      scanned_q    <= 1'b0;
      refused_q    <= 1'b0;
      more_q       <= 1'b1;
      read_index_q <= '0;
      fetched_q    <= 1'b0;
      scan_valid_q <= 1'b0;
      left_q       <= cycle_i;
      empty_q      <= '0;
    end else begin
      unique case (state_q)
        ST_SCAN: begin
          fetched_q       <= ram_en_o;
          fetched_index_q <= read_index_q;
          if (ram_en_o) begin
            more_q       <= (read_index_q != last_q);
            read_index_q <= read_index_q + GCL_AW'(1);
          end
          scan_valid_q    <= fetched_q;
          scan_index_q    <= fetched_index_q;
          scan_interval_q <= ram_rdata_i.entry.interval;

          if (scan_valid_q) begin
            left_q  <= left_q - scan_interval_q;
            empty_q <= empty_entry ? empty_q + EMPTY_W'(1) : '0;
            if (short_segment || empty_run) begin
              scanned_q <= 1'b1;
              refused_q <= 1'b1;
              state_q   <= ST_IDLE;
            end else if (reach) begin
              scanned_q    <= 1'b1;
              end_index_q  <= scan_index_q;
              end_dur_q    <= left_q;
              index_q      <= last_q;
              next_gates_q <= '0;
              next_dur_q   <= '0;
              next_run_q   <= '0;
              state_q      <= ST_READ;
            end
          end
        end

        ST_READ: begin
          if (free_i) begin
            pending_q <= 1'b1;
            state_q   <= ST_WRITE;
          end
        end

        ST_WRITE: begin
          pending_q <= 1'b0;
          entry_q   <= entry;
          if (free_i) begin
            next_gates_q <= entry.gates;
            next_dur_q   <= entry_dur;
            next_run_q   <= run;
            index_q      <= index_q - GCL_AW'(1);
            state_q      <= (index_q == '0) ? ST_IDLE : ST_READ;
          end
        end

        default: ;
      endcase
    end
  end

  assign busy_o    = (state_q != ST_IDLE);
  assign scanned_o = scanned_q;
  assign refused_o = refused_q;

  `CT_ASSERT(a_start_when_idle, start_i |-> (state_q == ST_IDLE))
  `CT_ASSERT(a_start_with_list, start_i |-> ((len_i != '0) && (cycle_i != '0)))
  `CT_ASSERT(a_time_left, (state_q == ST_SCAN && scan_valid_q) |-> (left_q != '0))
  `CT_ASSERT(a_end_forms_segment, (state_q == ST_SCAN && scan_valid_q && reach) |-> (dur != '0))
  `CT_ASSERT(a_ram_only_when_free, ram_en_o |-> free_i)
  `CT_ASSERT(a_refused_scanned, refused_q |-> scanned_q)
  `CT_ASSERT_KNOWN(a_ctrl_known, {start_i, stop_i, state_q})
  `CT_COVER(c_engine_conflict, busy_o && !free_i)
  `CT_COVER(c_stop_while_busy, stop_i && busy_o)

endmodule
