`include "ct_assert.svh"

module ct_switch
  import ct_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic ready_o,

    input  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata_i,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep_i,
    input  logic [NUM_PORTS-1:0]             rx_tlast_i,
    input  logic [NUM_PORTS-1:0]             rx_tuser_i,
    input  logic [NUM_PORTS-1:0]             rx_tvalid_i,
    output logic [NUM_PORTS-1:0]             rx_tready_o,

    output logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_e_tdata_o,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_e_tkeep_o,
    output logic [NUM_PORTS-1:0]             tx_e_tlast_o,
    output logic [NUM_PORTS-1:0]             tx_e_tvalid_o,
    input  logic [NUM_PORTS-1:0]             tx_e_tready_i,

    output logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_p_tdata_o,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_p_tkeep_o,
    output logic [NUM_PORTS-1:0]             tx_p_tlast_o,
    output logic [NUM_PORTS-1:0]             tx_p_tvalid_o,
    input  logic [NUM_PORTS-1:0]             tx_p_tready_i,

    output logic [NUM_PORTS-1:0] hold_o,

    input logic [PTP_W-1:0] ptp_time_i,

    input  logic [  APB_AW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output logic irq_o
);

  logic rst_n;

  // time and configuration
  time_t now;
  time_t now_next;
  logic time_step;
  logic time_valid;
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  port_cfg_t [1:0][NUM_PORTS-1:0] port_cfg_bank;
  glob_cfg_t glob_cfg;
  logic oper_ver;
  logic commit_flip;
  logic commit_pending;
  time_t commit_eff;
  logic commit_cancel;
  sched_ctx_t sched_ctx;
  sched_cfg_t [1:0][NUM_PORTS-1:0] sched_cfg_bank;
  logic [NUM_PORTS-1:0] sched_written;
  class_cfg_t [NUM_PORTS-1:0] class_cfg;
  len_t [NUM_PORTS-1:0][NUM_TC-1:0] max_sdu;
  logic [NUM_PORTS-1:0] gcl_tbl_written;
  logic [NUM_PORTS-1:0] gcl_rd_en;
  logic [NUM_PORTS-1:0] gcl_rd_bank;
  logic [NUM_PORTS-1:0][GCL_AW-1:0] gcl_rd_addr;
  gcl_word_t [NUM_PORTS-1:0] gcl_rd_data;
  logic gcl_init_done;
  logic gcl_check;
  logic [NUM_PORTS-1:0] gcl_check_busy;
  logic gcl_refuse;
  port_mask_t gcl_refuse_ports;
  logic sync_req;
  logic [1:0] ver_busy;
  logic init_done;

  // table access
  logic tbl_req_valid;
  tbl_req_t tbl_req;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  tbl_rsp_t tbl_rsp;
  logic sync_all_done;
  logic [NUM_TBL_TGT-1:0] tgt_req_valid;
  logic [NUM_TBL_TGT-1:0] tgt_req_ready;
  logic [NUM_TBL_TGT-1:0] tgt_rsp_valid;
  tbl_rsp_t [NUM_TBL_TGT-1:0] tgt_rsp;
  logic [NUM_TBL_TGT-1:0] tgt_sync_done;
  // completed commands, for units that track what was staged
  /* verilator lint_off UNUSEDSIGNAL */
  logic tbl_done_valid;
  tbl_req_t tbl_done_req;
  tbl_rsp_t tbl_done_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // ingress side
  logic [NUM_PORTS-1:0] alloc_valid;
  cell_t [NUM_PORTS-1:0] alloc_cell;
  logic [NUM_PORTS-1:0] alloc_pop;
  logic [NUM_PORTS-1:0] cell_wr_valid;
  cell_wr_t [NUM_PORTS-1:0] cell_wr;
  logic [NUM_PORTS-1:0] cell_wr_ready;
  logic [NUM_PORTS-1:0] rx_free_valid;
  free_req_t [NUM_PORTS-1:0] rx_free;
  logic [NUM_PORTS-1:0] rx_free_ready;
  logic [NUM_PORTS-1:0] lkp_valid;
  lkp_req_t [NUM_PORTS-1:0] lkp;
  logic [NUM_PORTS-1:0] lkp_ready;
  logic [NUM_PORTS-1:0] cls_valid;
  class_t cls;
  logic [NUM_PORTS-1:0] rec_valid;
  frame_rec_t [NUM_PORTS-1:0] rec;
  logic [NUM_PORTS-1:0] rec_ready;
  logic [NUM_PORTS-1:0][1:0] rx_ver_busy;
  logic [NUM_PORTS-1:0] rx_frame_ev;
  len_t [NUM_PORTS-1:0] rx_bytes;
  logic [NUM_PORTS-1:0] rx_drop_valid;
  drop_reason_e [NUM_PORTS-1:0] rx_drop_reason;

  // decision
  logic enq_valid;
  enq_req_t enq;
  logic enq_ready;
  logic learn_valid;
  learn_req_t learn;
  logic gate_query_valid;
  gate_t gate_query_gate;
  time_t gate_query_time;
  gate_state_t gate_state;
  logic dec_drop_valid;
  drop_ev_t dec_drop;
  logic dec_pass_valid;
  port_t dec_pass_port;
  logic [1:0] dec_ver_busy;
  logic [NUM_PORTS-1:0] learn_fail;
  logic meter_advance;
  logic meter_req_valid;
  meter_req_t meter_req;
  meter_res_t meter_res;
  logic psfp_ev_valid;
  psfp_ev_t psfp_ev;
  logic latent_error;

  // queues and buffer
  logic q_free_valid;
  free_req_t q_free;
  logic q_free_ready;
  qhead_t [NUM_PORTS-1:0][NUM_TC-1:0] qhead;
  logic [NUM_PORTS-1:0] deq_valid;
  deq_req_t [NUM_PORTS-1:0] deq;
  logic [NUM_PORTS-1:0] deq_ready;
  logic [NUM_PORTS-1:0] deq_rsp_valid;
  deq_rsp_t [NUM_PORTS-1:0] deq_rsp;
  logic [NUM_CTX-1:0] done_valid;
  done_t [NUM_CTX-1:0] done;
  logic [NUM_CTX-1:0] done_ready;
  logic [NUM_PORTS-1:0] enq_ev;
  logic [NUM_PORTS-1:0] qdrop_valid;
  drop_reason_e [NUM_PORTS-1:0] qdrop_reason;
  tc_t [NUM_PORTS-1:0] qdrop_tc;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] backlog;
  logic [NUM_CTX-1:0] rd_valid;
  cell_t [NUM_CTX-1:0] rd_cell;
  logic [NUM_CTX-1:0] rd_urgent;
  logic [NUM_CTX-1:0] rd_ready;
  logic [NUM_CTX-1:0] rd_data_valid;
  cell_data_t rd_data;
  cell_t rd_next;
  cell_cnt_t free_count;
  logic buf_init_done;
  logic cls_init_done;
  logic stats_init_done;
  logic psfp_init_done;

  // egress
  logic [NUM_PORTS-1:0] tx_express_ev;
  logic [NUM_PORTS-1:0] tx_preempt_ev;
  len_t [NUM_PORTS-1:0][1:0] tx_bytes;
  tc_t [NUM_PORTS-1:0][1:0] tx_class;
  logic [NUM_PORTS-1:0][2:0] tx_discard;
  tc_t [NUM_PORTS-1:0][2:0] tx_discard_tc;

  // statistics access
  logic cnt_rd_en;
  logic [PORT_W+5:0] cnt_rd_addr;
  cnt_t cnt_rd_data;

  ct_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  ct_time u_time (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .ptp_time_i(ptp_time_i),
      .now_o     (now),
      .now_next_o(now_next),
      .step_o    (time_step),
      .valid_o   (time_valid)
  );

  assign init_done = buf_init_done && cls_init_done && stats_init_done && gcl_init_done
                   && psfp_init_done && time_valid;
  assign ver_busy  = dec_ver_busy | rx_ver_busy[0] | rx_ver_busy[1] | rx_ver_busy[2]
                   | rx_ver_busy[3] | rx_ver_busy[4] | rx_ver_busy[5] | rx_ver_busy[6]
                   | rx_ver_busy[7];

  ct_cfg u_cfg (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .now_i           (now),
      .now_next_i      (now_next),
      .time_step_i     (time_step),
      .init_done_i     (init_done),
      .ready_o         (ready_o),
      .port_cfg_o      (port_cfg),
      .port_cfg_bank_o (port_cfg_bank),
      .glob_cfg_o      (glob_cfg),
      .sched_cfg_bank_o(sched_cfg_bank),
      .sched_written_o (sched_written),
      .class_cfg_o     (class_cfg),
      .ver_o           (oper_ver),
      .flip_o          (commit_flip),
      .commit_pending_o(commit_pending),
      .commit_eff_o    (commit_eff),
      .commit_cancel_o (commit_cancel),
      .check_o         (gcl_check),
      .check_busy_i    (gcl_check_busy),
      .refuse_i        (gcl_refuse),
      .refuse_ports_i  (gcl_refuse_ports),
      .latent_error_i  (latent_error),
      .ver_busy_i      (ver_busy),
      .sync_req_o      (sync_req),
      .sync_done_i     (sync_all_done),
      .tbl_req_valid_o (tbl_req_valid),
      .tbl_req_o       (tbl_req),
      .tbl_req_ready_i (tbl_req_ready),
      .tbl_rsp_valid_i (tbl_rsp_valid),
      .tbl_rsp_i       (tbl_rsp),
      .free_count_i    (free_count),
      .cnt_rd_en_o     (cnt_rd_en),
      .cnt_rd_addr_o   (cnt_rd_addr),
      .cnt_rd_data_i   (cnt_rd_data)
  );

  ct_tbl_route u_tbl_route (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_valid_i    (tbl_req_valid),
      .req_i          (tbl_req),
      .req_ready_o    (tbl_req_ready),
      .rsp_valid_o    (tbl_rsp_valid),
      .rsp_o          (tbl_rsp),
      .sync_req_i     (sync_req),
      .sync_done_o    (sync_all_done),
      .tgt_req_valid_o(tgt_req_valid),
      .tgt_req_ready_i(tgt_req_ready),
      .tgt_rsp_valid_i(tgt_rsp_valid),
      .tgt_rsp_i      (tgt_rsp),
      .tgt_sync_done_i(tgt_sync_done),
      .done_valid_o   (tbl_done_valid),
      .done_req_o     (tbl_done_req),
      .done_rsp_o     (tbl_done_rsp)
  );

  ct_gcl_tables u_sched_tables (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .ver_i           (oper_ver),
      .req_valid_i     (tgt_req_valid[TGT_SCHED]),
      .req_i           (tbl_req),
      .req_ready_o     (tgt_req_ready[TGT_SCHED]),
      .rsp_valid_o     (tgt_rsp_valid[TGT_SCHED]),
      .rsp_o           (tgt_rsp[TGT_SCHED]),
      .sync_req_i      (sync_req),
      .sync_done_o     (tgt_sync_done[TGT_SCHED]),
      .rd_en_i         (gcl_rd_en),
      .rd_bank_i       (gcl_rd_bank),
      .rd_addr_i       (gcl_rd_addr),
      .rd_data_o       (gcl_rd_data),
      .check_i         (gcl_check),
      .cancel_i        (commit_cancel),
      .sched_cfg_bank_i(sched_cfg_bank),
      .sched_written_i (sched_written),
      .check_busy_o    (gcl_check_busy),
      .refuse_o        (gcl_refuse),
      .refuse_ports_o  (gcl_refuse_ports),
      .written_o       (gcl_tbl_written),
      .init_done_o     (gcl_init_done)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rx
    ct_rx_port #(
        .PORT(port)
    ) u_rx_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .ready_i        (ready_o),
        .rx_tdata_i     (rx_tdata_i[port]),
        .rx_tkeep_i     (rx_tkeep_i[port]),
        .rx_tlast_i     (rx_tlast_i[port]),
        .rx_tuser_i     (rx_tuser_i[port]),
        .rx_tvalid_i    (rx_tvalid_i[port]),
        .rx_tready_o    (rx_tready_o[port]),
        .now_i          (now),
        .ver_i          (oper_ver),
        .glob_cfg_i     (glob_cfg),
        .port_cfg_i     (port_cfg[port]),
        .alloc_valid_i  (alloc_valid[port]),
        .alloc_cell_i   (alloc_cell[port]),
        .alloc_pop_o    (alloc_pop[port]),
        .cell_wr_valid_o(cell_wr_valid[port]),
        .cell_wr_o      (cell_wr[port]),
        .cell_wr_ready_i(cell_wr_ready[port]),
        .free_valid_o   (rx_free_valid[port]),
        .free_o         (rx_free[port]),
        .free_ready_i   (rx_free_ready[port]),
        .lkp_valid_o    (lkp_valid[port]),
        .lkp_o          (lkp[port]),
        .lkp_ready_i    (lkp_ready[port]),
        .cls_valid_i    (cls_valid[port]),
        .cls_i          (cls),
        .rec_valid_o    (rec_valid[port]),
        .rec_o          (rec[port]),
        .rec_ready_i    (rec_ready[port]),
        .rx_frame_o     (rx_frame_ev[port]),
        .rx_bytes_o     (rx_bytes[port]),
        .drop_valid_o   (rx_drop_valid[port]),
        .drop_reason_o  (rx_drop_reason[port]),
        .ver_busy_o     (rx_ver_busy[port])
    );
  end

  ct_classify u_classify (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .now_i             (now),
      .ver_i             (oper_ver),
      .port_cfg_i        (port_cfg),
      .glob_cfg_i        (glob_cfg),
      .lkp_valid_i       (lkp_valid),
      .lkp_i             (lkp),
      .lkp_ready_o       (lkp_ready),
      .cls_valid_o       (cls_valid),
      .cls_o             (cls),
      .gate_query_valid_o(gate_query_valid),
      .gate_query_gate_o (gate_query_gate),
      .gate_query_time_o (gate_query_time),
      .gate_state_i      (gate_state),
      .learn_valid_i     (learn_valid),
      .learn_i           (learn),
      .learn_fail_o      (learn_fail),
      .tbl_req_valid_i   (tgt_req_valid[TGT_LOOKUP]),
      .tbl_req_i         (tbl_req),
      .tbl_req_ready_o   (tgt_req_ready[TGT_LOOKUP]),
      .tbl_rsp_valid_o   (tgt_rsp_valid[TGT_LOOKUP]),
      .tbl_rsp_o         (tgt_rsp[TGT_LOOKUP]),
      .sync_req_i        (sync_req),
      .sync_done_o       (tgt_sync_done[TGT_LOOKUP]),
      .init_done_o       (cls_init_done)
  );

  assign sched_ctx = '{
          now: now,
          ver: oper_ver,
          flip: commit_flip,
          commit_pending: commit_pending,
          commit_eff: commit_eff,
          time_step: time_step
      };

  ct_psfp u_psfp (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ctx_i            (sched_ctx),
      .query_valid_i    (gate_query_valid),
      .query_gate_i     (gate_query_gate),
      .query_time_i     (gate_query_time),
      .state_o          (gate_state),
      .meter_advance_i  (meter_advance),
      .meter_req_valid_i(meter_req_valid),
      .meter_req_i      (meter_req),
      .meter_res_o      (meter_res),
      .tbl_req_valid_i  (tgt_req_valid[TGT_PSFP]),
      .tbl_req_i        (tbl_req),
      .tbl_req_ready_o  (tgt_req_ready[TGT_PSFP]),
      .tbl_rsp_valid_o  (tgt_rsp_valid[TGT_PSFP]),
      .tbl_rsp_o        (tgt_rsp[TGT_PSFP]),
      .sync_req_i       (sync_req),
      .sync_done_o      (tgt_sync_done[TGT_PSFP]),
      .init_done_o      (psfp_init_done)
  );

  ct_decide u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .port_cfg_i       (port_cfg),
      .port_cfg_bank_i  (port_cfg_bank),
      .now_i            (now),
      .ver_i            (oper_ver),
      .flip_i           (commit_flip),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_ready_o      (rec_ready),
      .enq_valid_o      (enq_valid),
      .enq_o            (enq),
      .enq_ready_i      (enq_ready),
      .learn_valid_o    (learn_valid),
      .learn_o          (learn),
      .meter_advance_o  (meter_advance),
      .meter_req_valid_o(meter_req_valid),
      .meter_req_o      (meter_req),
      .meter_res_i      (meter_res),
      .psfp_ev_valid_o  (psfp_ev_valid),
      .psfp_ev_o        (psfp_ev),
      .tbl_req_valid_i  (tgt_req_valid[TGT_FRER]),
      .tbl_req_i        (tbl_req),
      .tbl_req_ready_o  (tgt_req_ready[TGT_FRER]),
      .tbl_rsp_valid_o  (tgt_rsp_valid[TGT_FRER]),
      .tbl_rsp_o        (tgt_rsp[TGT_FRER]),
      .sync_req_i       (sync_req),
      .sync_done_o      (tgt_sync_done[TGT_FRER]),
      .tbl_done_valid_i (tbl_done_valid),
      .tbl_done_req_i   (tbl_done_req),
      .tbl_done_rsp_i   (tbl_done_rsp),
      .latent_error_o   (latent_error),
      .drop_valid_o     (dec_drop_valid),
      .drop_o           (dec_drop),
      .pass_valid_o     (dec_pass_valid),
      .pass_port_o      (dec_pass_port),
      .ver_busy_o       (dec_ver_busy)
  );

  ct_buffer u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .alloc_valid_o  (alloc_valid),
      .alloc_cell_o   (alloc_cell),
      .alloc_pop_i    (alloc_pop),
      .wr_valid_i     (cell_wr_valid),
      .wr_i           (cell_wr),
      .wr_ready_o     (cell_wr_ready),
      .rx_free_valid_i(rx_free_valid),
      .rx_free_i      (rx_free),
      .rx_free_ready_o(rx_free_ready),
      .q_free_valid_i (q_free_valid),
      .q_free_i       (q_free),
      .q_free_ready_o (q_free_ready),
      .rd_valid_i     (rd_valid),
      .rd_cell_i      (rd_cell),
      .rd_urgent_i    (rd_urgent),
      .rd_ready_o     (rd_ready),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data),
      .rd_next_o      (rd_next),
      .free_count_o   (free_count),
      .init_done_o    (buf_init_done)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_max_sdu
    assign max_sdu[port] = class_cfg[port].max_sdu;
  end

  ct_queue_mgr u_queue_mgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .port_cfg_i    (port_cfg),
      .max_sdu_i     (max_sdu),
      .enq_valid_i   (enq_valid),
      .enq_i         (enq),
      .enq_ready_o   (enq_ready),
      .qhead_o       (qhead),
      .backlog_o     (backlog),
      .deq_valid_i   (deq_valid),
      .deq_i         (deq),
      .deq_ready_o   (deq_ready),
      .rsp_valid_o   (deq_rsp_valid),
      .rsp_o         (deq_rsp),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .done_ready_o  (done_ready),
      .free_valid_o  (q_free_valid),
      .free_o        (q_free),
      .free_ready_i  (q_free_ready),
      .enq_ev_o      (enq_ev),
      .qdrop_valid_o (qdrop_valid),
      .qdrop_reason_o(qdrop_reason),
      .qdrop_tc_o    (qdrop_tc)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_tx
    ct_tx_port #(
        .PORT(port)
    ) u_tx_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .ready_i         (ready_o),
        .now_i           (now),
        .time_step_i     (time_step),
        .port_cfg_i      (port_cfg[port]),
        .sched_cfg_i     ({sched_cfg_bank[1][port], sched_cfg_bank[0][port]}),
        .ver_i           (oper_ver),
        .flip_i          (commit_flip),
        .commit_pending_i(commit_pending),
        .commit_eff_i    (commit_eff),
        .commit_cancel_i (commit_cancel),
        .gcl_written_i   (sched_written[port] || gcl_tbl_written[port]),
        .gcl_rd_en_o     (gcl_rd_en[port]),
        .gcl_rd_bank_o   (gcl_rd_bank[port]),
        .gcl_rd_addr_o   (gcl_rd_addr[port]),
        .gcl_rd_data_i   (gcl_rd_data[port]),
        .gcl_check_busy_i(gcl_check_busy[port]),
        .cbs_cfg_i       (class_cfg[port].shaper),
        .backlog_i       (backlog[port]),
        .max_sdu_i       (max_sdu[port]),
        .qhead_i         (qhead[port]),
        .deq_valid_o     (deq_valid[port]),
        .deq_o           (deq[port]),
        .deq_ready_i     (deq_ready[port]),
        .rsp_valid_i     (deq_rsp_valid[port]),
        .rsp_i           (deq_rsp[port]),
        .rd_valid_o      (rd_valid[2*port+:2]),
        .rd_cell_o       (rd_cell[2*port+:2]),
        .rd_urgent_o     (rd_urgent[2*port+:2]),
        .rd_ready_i      (rd_ready[2*port+:2]),
        .rd_data_valid_i (rd_data_valid[2*port+:2]),
        .rd_data_i       (rd_data),
        .rd_next_i       (rd_next),
        .done_valid_o    (done_valid[2*port+:2]),
        .done_o          (done[2*port+:2]),
        .done_ready_i    (done_ready[2*port+:2]),
        .tx_e_tdata_o    (tx_e_tdata_o[port]),
        .tx_e_tkeep_o    (tx_e_tkeep_o[port]),
        .tx_e_tlast_o    (tx_e_tlast_o[port]),
        .tx_e_tvalid_o   (tx_e_tvalid_o[port]),
        .tx_e_tready_i   (tx_e_tready_i[port]),
        .tx_p_tdata_o    (tx_p_tdata_o[port]),
        .tx_p_tkeep_o    (tx_p_tkeep_o[port]),
        .tx_p_tlast_o    (tx_p_tlast_o[port]),
        .tx_p_tvalid_o   (tx_p_tvalid_o[port]),
        .tx_p_tready_i   (tx_p_tready_i[port]),
        .hold_o          (hold_o[port]),
        .tx_express_o    (tx_express_ev[port]),
        .tx_preempt_o    (tx_preempt_ev[port]),
        .tx_bytes_o      (tx_bytes[port]),
        .tx_class_o      (tx_class[port]),
        .discard_o       (tx_discard[port]),
        .discard_tc_o    (tx_discard_tc[port])
    );
  end

  ct_stats u_stats (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .rx_frame_i      (rx_frame_ev),
      .rx_bytes_i      (rx_bytes),
      .rx_drop_valid_i (rx_drop_valid),
      .rx_drop_reason_i(rx_drop_reason),
      .dec_drop_valid_i(dec_drop_valid),
      .dec_drop_i      (dec_drop),
      .dec_pass_valid_i(dec_pass_valid),
      .dec_pass_port_i (dec_pass_port),
      .enq_ev_i        (enq_ev),
      .qdrop_valid_i   (qdrop_valid),
      .qdrop_reason_i  (qdrop_reason),
      .qdrop_tc_i      (qdrop_tc),
      .discard_i       (tx_discard),
      .discard_tc_i    (tx_discard_tc),
      .tx_express_i    (tx_express_ev),
      .tx_preempt_i    (tx_preempt_ev),
      .tx_bytes_i      (tx_bytes),
      .tx_class_i      (tx_class),
      .learn_fail_i    (learn_fail),
      .psfp_ev_valid_i (psfp_ev_valid),
      .psfp_ev_i       (psfp_ev),
      .tbl_req_valid_i (tgt_req_valid[TGT_STATS]),
      .tbl_req_i       (tbl_req),
      .tbl_req_ready_o (tgt_req_ready[TGT_STATS]),
      .tbl_rsp_valid_o (tgt_rsp_valid[TGT_STATS]),
      .tbl_rsp_o       (tgt_rsp[TGT_STATS]),
      .sync_req_i      (sync_req),
      .sync_done_o     (tgt_sync_done[TGT_STATS]),
      .rd_en_i         (cnt_rd_en),
      .rd_addr_i       (cnt_rd_addr),
      .rd_data_o       (cnt_rd_data),
      .init_done_o     (stats_init_done)
  );

  `CT_ASSERT(a_rx_ready_follows_ready, rx_tready_o == {NUM_PORTS{ready_o}})
  `CT_ASSERT(a_no_tx_before_ready, !ready_o |-> ((tx_e_tvalid_o | tx_p_tvalid_o) == '0))

endmodule
