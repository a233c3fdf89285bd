`include "ct_assert.svh"

module ct_tx_port
  import ct_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input time_t now_i,
    input logic time_step_i,
    // the scheduler uses the preemption and speed fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input port_cfg_t port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  sched_cfg_t [       1:0] sched_cfg_i,
    input  logic                    ver_i,
    input  logic                    flip_i,
    input  logic                    commit_pending_i,
    input  time_t                   commit_eff_i,
    input  logic                    commit_cancel_i,
    input  logic                    gcl_written_i,
    input  logic                    gcl_check_busy_i,
    output logic                    gcl_rd_en_o,
    output logic                    gcl_rd_bank_o,
    output logic       [GCL_AW-1:0] gcl_rd_addr_o,
    input  gcl_word_t               gcl_rd_data_i,

    input cbs_cfg_t [NUM_SHAPERS-1:0] cbs_cfg_i,
    input logic     [     NUM_TC-1:0] backlog_i,
    input len_t     [     NUM_TC-1:0] max_sdu_i,

    input  qhead_t   [NUM_TC-1:0] qhead_i,
    output logic                  deq_valid_o,
    output deq_req_t              deq_o,
    input  logic                  deq_ready_i,
    input  logic                  rsp_valid_i,
    input  deq_rsp_t              rsp_i,

    output logic       [1:0] rd_valid_o,
    output cell_t      [1:0] rd_cell_o,
    output logic       [1:0] rd_urgent_o,
    input  logic       [1:0] rd_ready_i,
    input  logic       [1:0] rd_data_valid_i,
    input  cell_data_t       rd_data_i,
    input  cell_t            rd_next_i,

    output logic  [1:0] done_valid_o,
    output done_t [1:0] done_o,
    input  logic  [1:0] done_ready_i,

    output logic [BEAT_W-1:0] tx_e_tdata_o,
    output logic [KEEP_W-1:0] tx_e_tkeep_o,
    output logic              tx_e_tlast_o,
    output logic              tx_e_tvalid_o,
    input  logic              tx_e_tready_i,

    output logic [BEAT_W-1:0] tx_p_tdata_o,
    output logic [KEEP_W-1:0] tx_p_tkeep_o,
    output logic              tx_p_tlast_o,
    output logic              tx_p_tvalid_o,
    input  logic              tx_p_tready_i,

    output logic hold_o,

    output logic       tx_express_o,
    output logic       tx_preempt_o,
    output len_t [1:0] tx_bytes_o,
    output tc_t  [1:0] tx_class_o,
    output logic [2:0] discard_o,
    output tc_t  [2:0] discard_tc_o
);

  localparam int unsigned CTX_EXPRESS = 0;
  localparam int unsigned CTX_PREEMPT = 1;
  localparam int unsigned TTC_W = 20;

  logic [NUM_TC-1:0] gate_now;
  logic [NUM_TC-1:0][TTC_W-1:0] close_now;
  logic [NUM_TC-1:0] gate_ahead;
  logic [NUM_TC-1:0][TTC_W-1:0] close_ahead;
  tc_t [1:0] head_tc;
  len_t [1:0] head_len;
  logic [1:0][TTC_W-1:0] need_q;
  logic [1:0] first_ok;
  logic [1:0] ctx_free;
  logic [1:0][WIRE_NS_W:0] busy;
  logic [1:0] frame_end;
  logic [1:0] sent;
  logic [1:0] dropped;
  logic seg_push;
  logic [NUM_TC-1:0] seg_gates;
  logic [GCL_DUR_W-1:0] seg_dur;
  logic seg_first;
  logic seg_last;
  logic list_resume;
  logic list_join;
  logic longest_valid;
  logic [NUM_TC-1:0][GCL_WIN_W-1:0] longest;
  logic [1:0] never_fits_q;
  logic [2:0] discard_q;
  tc_t [2:0] discard_tc_q;
  logic [1:0][BEAT_W-1:0] tdata;
  logic [1:0][KEEP_W-1:0] tkeep;
  logic [1:0] tlast;
  logic [1:0] tvalid;
  logic [1:0] tready;

  ct_gcl_engine u_gcl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .now_i           (now_i),
      .time_step_i     (time_step_i),
      .sched_cfg_i     (sched_cfg_i),
      .ver_i           (ver_i),
      .flip_i          (flip_i),
      .commit_pending_i(commit_pending_i),
      .commit_eff_i    (commit_eff_i),
      .commit_cancel_i (commit_cancel_i),
      .written_i       (gcl_written_i),
      .check_busy_i    (gcl_check_busy_i),
      .tc_preempt_i    (port_cfg_i.tc_preempt),
      .busy_ns_i       (busy),
      .rd_en_o         (gcl_rd_en_o),
      .rd_bank_o       (gcl_rd_bank_o),
      .rd_addr_o       (gcl_rd_addr_o),
      .rd_data_i       (gcl_rd_data_i),
      .gate_o          (gate_now),
      .ttc_o           (close_now),
      .gate_ahead_o    (gate_ahead),
      .ttc_ahead_o     (close_ahead),
      .hold_o          (hold_o),
      .seg_push_o      (seg_push),
      .seg_gates_o     (seg_gates),
      .seg_dur_o       (seg_dur),
      .seg_first_o     (seg_first),
      .seg_last_o      (seg_last),
      .list_resume_o   (list_resume),
      .list_join_o     (list_join)
  );

  ct_gcl_window u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seg_push_i   (seg_push),
      .seg_gates_i  (seg_gates),
      .seg_dur_i    (seg_dur),
      .seg_first_i  (seg_first),
      .seg_last_i   (seg_last),
      .list_resume_i(list_resume),
      .list_join_i  (list_join),
      .flip_i       (flip_i && gcl_written_i),
      .cancel_i     (commit_cancel_i && gcl_written_i),
      .valid_o      (longest_valid),
      .longest_o    (longest)
  );

  // guard band of each context's head frame, checked again when its first beat is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        need_q[ctx] <= TTC_W'(wire_ns(head_len[ctx], port_cfg_i.speed)) + TTC_W'(GUARD_MARGIN_NS);
      end
    end
  end

  // A frame longer than every window of its class is refused also at a check made exactly at
  // an opening, where the close is seen from the block time a cycle earlier.
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_first
    assign first_ok[ctx] = gate_now[head_tc[ctx]] && (need_q[ctx] <= close_now[head_tc[ctx]])
        && !(longest_valid && (longest[head_tc[ctx]] != '0)
             && (GCL_WIN_W'(need_q[ctx]) > longest[head_tc[ctx]]));
  end

  // a context's head that is longer than every window of its class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_fits_q <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        never_fits_q[ctx] <= longest_valid && (longest[head_tc[ctx]] != '0)
            && (GCL_WIN_W'(need_q[ctx]) > longest[head_tc[ctx]]);
      end
    end
  end

  ct_scheduler u_scheduler (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_i        (ready_i),
      .tc_preempt_i   (port_cfg_i.tc_preempt),
      .speed_i        (port_cfg_i.speed),
      .qhead_i        (qhead_i),
      .max_sdu_i      (max_sdu_i),
      .longest_valid_i(longest_valid),
      .longest_i      (longest),
      .gate_open_i    (gate_ahead),
      .gate_close_ns_i(close_ahead),
      .now_i          (now_i),
      .cbs_cfg_i      (cbs_cfg_i),
      .gate_now_i     (gate_now),
      .backlog_i      (backlog_i),
      .ctx_free_i     (ctx_free),
      .frame_end_i    (frame_end),
      .deq_valid_o    (deq_valid_o),
      .deq_o          (deq_o),
      .deq_ready_i    (deq_ready_i),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_stream_i   (rsp_i.stream),
      .head_tc_o      (head_tc)
  );

  assign tready = {tx_p_tready_i, tx_e_tready_i};

  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_ctx
    ct_tx_ctx #(
        .PORT(PORT)
    ) u_ctx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .ready_i        (ready_i),
        .speed_i        (port_cfg_i.speed),
        .rsp_valid_i    (rsp_valid_i && rsp_i.stream == 1'(ctx)),
        .rsp_i          (rsp_i),
        .free_o         (ctx_free[ctx]),
        .rd_valid_o     (rd_valid_o[ctx]),
        .rd_cell_o      (rd_cell_o[ctx]),
        .rd_urgent_o    (rd_urgent_o[ctx]),
        .rd_ready_i     (rd_ready_i[ctx]),
        .rd_data_valid_i(rd_data_valid_i[ctx]),
        .rd_data_i      (rd_data_i),
        .rd_next_i      (rd_next_i),
        .done_valid_o   (done_valid_o[ctx]),
        .done_o         (done_o[ctx]),
        .done_ready_i   (done_ready_i[ctx]),
        .tdata_o        (tdata[ctx]),
        .tkeep_o        (tkeep[ctx]),
        .tlast_o        (tlast[ctx]),
        .tvalid_o       (tvalid[ctx]),
        .tready_i       (tready[ctx]),
        .first_ok_i     (first_ok[ctx]),
        .discard_i      (never_fits_q[ctx]),
        .head_len_o     (head_len[ctx]),
        .frame_end_o    (frame_end[ctx]),
        .sent_o         (sent[ctx]),
        .dropped_o      (dropped[ctx]),
        .bytes_o        (tx_bytes_o[ctx]),
        .busy_ns_o      (busy[ctx])
    );
  end

  assign tx_e_tdata_o  = tdata[CTX_EXPRESS];
  assign tx_e_tkeep_o  = tkeep[CTX_EXPRESS];
  assign tx_e_tlast_o  = tlast[CTX_EXPRESS];
  assign tx_e_tvalid_o = tvalid[CTX_EXPRESS];
  assign tx_p_tdata_o  = tdata[CTX_PREEMPT];
  assign tx_p_tkeep_o  = tkeep[CTX_PREEMPT];
  assign tx_p_tlast_o  = tlast[CTX_PREEMPT];
  assign tx_p_tvalid_o = tvalid[CTX_PREEMPT];
  assign tx_express_o  = sent[CTX_EXPRESS];
  assign tx_preempt_o  = sent[CTX_PREEMPT];
  assign tx_class_o    = head_tc;

  // discards: the queue head in slot 0, the contexts in slots 1 and 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
      discard_tc_q <= '0;
    end else begin
      discard_q[0] <= deq_valid_o && deq_ready_i && deq_o.discard;
      discard_tc_q[0] <= deq_o.tc;
      for (int ctx = 0; ctx < 2; ctx++) begin
        discard_q[ctx+1] <= dropped[ctx];
        discard_tc_q[ctx+1] <= head_tc[ctx];
      end
    end
  end

  assign discard_o = discard_q;
  assign discard_tc_o = discard_tc_q;

  `CT_ASSERT(a_no_tx_before_ready, !ready_i |-> (tx_e_tvalid_o == 1'b0 && tx_p_tvalid_o == 1'b0))
  `CT_ASSERT(a_one_read_data, (rd_data_valid_i != 2'b11))
  `CT_ASSERT(a_rsp_known, !$isunknown(rsp_valid_i))

  `CT_COVER(c_both_streams, tx_e_tvalid_o && tx_p_tvalid_o)
  `CT_COVER(c_hold_express_open, hold_o && tx_p_tvalid_o && ((gate_now & ~$past(gate_now)
            & ~port_cfg_i.tc_preempt) != '0))
endmodule
