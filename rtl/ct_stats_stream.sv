`include "ct_assert.svh"

module ct_stats_stream
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     ev_valid_i,
    input psfp_ev_t ev_i,

    input  logic     tbl_req_valid_i,
    // a read carries no data and has one view
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbl_req_t tbl_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     tbl_req_ready_o,
    output logic     tbl_rsp_valid_o,
    output tbl_rsp_t tbl_rsp_o,
    input  logic     sync_req_i,
    output logic     sync_done_o,
    output logic     init_done_o
);

  // matching and passing are sums of these, formed on a read
  typedef struct packed {
    cnt_t red;
    cnt_t not_passing;
    cnt_t not_passing_sdu;
    cnt_t passing_sdu;
  } stored_t;

  localparam int unsigned STORED_W = $bits(stored_t);
  localparam int unsigned NUM_BANKS = 2;

  // each event is a read in one cycle and a write in the next, so two banks take one event a
  // cycle without forwarding: an event goes to the bank that is not writing, and a counter is
  // the sum of its two bank copies
  logic [NUM_BANKS-1:0] ram_en, ram_we;
  stream_t [NUM_BANKS-1:0] ram_addr;
  stored_t [NUM_BANKS-1:0] ram_wdata, ram_rdata;
  logic [NUM_BANKS-1:0] write_q;
  stream_t [NUM_BANKS-1:0] write_stream_q;
  psfp_ev_t [NUM_BANKS-1:0] write_ev_q;
  logic event_bank;

  // initialization sweep
  logic init_q;
  stream_t init_addr_q;

  // table read
  logic busy_q;
  logic cmd_accept;
  logic cmd_read;
  logic read_pend_q;
  logic read_go;
  logic read_data_q;
  logic read_sum_q;
  stream_t read_stream_q;
  logic [TBL_INDEX_W-1:0] cmd_index_q;
  stored_t read_total_q;

  assign event_bank = write_q[0];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic take;
    stored_t sum;

    assign take = ev_valid_i && (event_bank == bank[0]);

    always_comb begin
      sum = ram_rdata[bank];
      sum.passing_sdu = ram_rdata[bank].passing_sdu + cnt_t'(!write_ev_q[bank].sdu_fail);
      sum.not_passing_sdu = ram_rdata[bank].not_passing_sdu + cnt_t'(write_ev_q[bank].sdu_fail);
      sum.not_passing = ram_rdata[bank].not_passing + cnt_t'(write_ev_q[bank].gate_fail);
      sum.red = ram_rdata[bank].red + cnt_t'(write_ev_q[bank].meter_red);

      ram_en[bank] = init_q || write_q[bank] || take || read_go;
      ram_we[bank] = init_q || write_q[bank];
      ram_addr[bank] = init_q ? init_addr_q : write_q[bank] ? write_stream_q[bank] :
          take ? ev_i.stream : read_stream_q;
      ram_wdata[bank] = init_q ? '0 : sum;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q[bank] <= 1'b0;
        write_stream_q[bank] <= '0;
        write_ev_q[bank] <= '0;
      end else begin
        write_q[bank] <= take;
        if (take) begin
          write_stream_q[bank] <= ev_i.stream;
          write_ev_q[bank] <= ev_i;
        end
      end
    end

    ct_ram_sp #(
        .DEPTH(NUM_STREAMS),
        .WIDTH(STORED_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (ram_en[bank]),
        .we_i   (ram_we[bank]),
        .addr_i (ram_addr[bank]),
        .wdata_i(ram_wdata[bank]),
        .rdata_o(ram_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == stream_t'(NUM_STREAMS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // a read takes both banks in a cycle that neither an event nor a write-back needs
  assign tbl_req_ready_o = !init_q && !busy_q;
  assign cmd_accept = tbl_req_valid_i && tbl_req_ready_o;
  assign cmd_read = (tbl_req_i.op == TOP_READ) && (32'(tbl_req_i.index) < NUM_STREAMS);
  assign read_go = read_pend_q && !ev_valid_i && (write_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      read_pend_q <= 1'b0;
      read_data_q <= 1'b0;
      read_sum_q <= 1'b0;
      read_stream_q <= '0;
      cmd_index_q <= '0;
      read_total_q <= '0;
      tbl_rsp_valid_o <= 1'b0;
      tbl_rsp_o <= '0;
      sync_done_o <= 1'b0;
    end else begin
      tbl_rsp_valid_o <= 1'b0;
      sync_done_o <= sync_req_i;
      read_data_q <= read_go;
      read_sum_q <= read_data_q;

      if (cmd_accept) begin
        busy_q <= 1'b1;
        cmd_index_q <= tbl_req_i.index;
        read_stream_q <= tbl_req_i.index[STREAM_W-1:0];
        read_pend_q <= cmd_read;
        if (!cmd_read) begin
          tbl_rsp_valid_o <= 1'b1;
          tbl_rsp_o <= '{
              status: (tbl_req_i.op == TOP_READ) ? TST_BAD_INDEX : TST_BAD_OP,
              index: tbl_req_i.index,
              data: '0
          };
        end
      end
      if (read_go) begin
        read_pend_q <= 1'b0;
      end

      if (read_data_q) begin
        read_total_q.red <= ram_rdata[0].red + ram_rdata[1].red;
        read_total_q.not_passing <= ram_rdata[0].not_passing + ram_rdata[1].not_passing;
        read_total_q.not_passing_sdu <= ram_rdata[0].not_passing_sdu + ram_rdata[1].not_passing_sdu;
        read_total_q.passing_sdu <= ram_rdata[0].passing_sdu + ram_rdata[1].passing_sdu;
      end

      if (read_sum_q) begin
        tbl_rsp_valid_o <= 1'b1;
        tbl_rsp_o.status <= TST_OK;
        tbl_rsp_o.index <= cmd_index_q;
        tbl_rsp_o.data <= '0;
        tbl_rsp_o.data[$bits(
            stream_cnt_t
        )-1:0] <= stream_cnt_t
'{
            red: read_total_q.red,
            not_passing_sdu: read_total_q.not_passing_sdu,
            passing_sdu: read_total_q.passing_sdu,
            not_passing: read_total_q.not_passing,
            passing: read_total_q.passing_sdu - read_total_q.not_passing,
            matching: read_total_q.passing_sdu + read_total_q.not_passing_sdu
        };
        tbl_rsp_o.data[TBL_DATA_W-1] <= 1'b1;
      end

      if (tbl_rsp_valid_o) begin
        busy_q <= 1'b0;
      end
    end
  end

  `CT_ASSERT(a_no_event_in_init, ev_valid_i |-> !init_q)
  `CT_ASSERT(a_one_write_back, !(write_q[0] && write_q[1]))
  `CT_ASSERT(a_event_bank_free, ev_valid_i |-> !write_q[event_bank])
  `CT_ASSERT(a_read_after_accept, read_go |-> busy_q)
  `CT_ASSERT(a_rsp_when_busy, tbl_rsp_valid_o |-> busy_q)
  `CT_ASSERT(a_gate_after_sdu,
             ev_valid_i |-> !(ev_i.sdu_fail && (ev_i.gate_fail || ev_i.meter_red)))
  `CT_ASSERT(a_meter_after_gate, ev_valid_i |-> !(ev_i.gate_fail && ev_i.meter_red))
  `CT_ASSERT_KNOWN(a_ctrl_known, {ev_valid_i, tbl_req_valid_i, sync_req_i})

endmodule
