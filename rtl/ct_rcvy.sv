`include "ct_assert.svh"

module ct_rcvy
  import ct_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input time_t                   now_i,
    input logic                    ver_i,
    input logic                    flip_i,
    input logic  [NUM_STREAMS-1:0] changed_i,

    input  logic      adv_i,
    output logic      op_ready_o,
    input  logic      op_valid_i,
    input  rcvy_req_t op_i,
    output logic      res_pass_o,
    output seq_t      res_seq_o,

    input  logic     tbl_req_valid_i,
    input  tbl_req_t tbl_req_i,
    output logic     tbl_req_ready_o,
    output logic     tbl_rsp_valid_o,
    output tbl_rsp_t tbl_rsp_o,
    input  logic     sync_req_i,
    output logic     sync_done_o,

    output logic latent_error_o
);

  localparam int unsigned CFG_W = $bits(rcvy_cfg_t);
  localparam int unsigned STATE_W = $bits(rcvy_state_t);
  localparam int unsigned CNT_WORD_W = $bits(rcvy_cnt_t);
  localparam int unsigned POP_W = $clog2(RCVY_HIST + 1);
  localparam int unsigned STARVE_CYCLES = 8;
  localparam int unsigned WAIT_W = $clog2(STARVE_CYCLES + 1);

  localparam rcvy_state_t STATE_RESET = '{take_any: 1'b1, default: '0};

  // per-stream flags, with a pending reset for each slot
  logic [1:0][NUM_STREAMS-1:0] pending_q;
  logic [1:0][NUM_STREAMS-1:0] pending_d;
  logic [NUM_STREAMS-1:0] cur_slot_q;
  logic [NUM_STREAMS-1:0] split_q;
  logic [NUM_STREAMS-1:0] fresh_q;

  // table access, which never starves because frames read at most every other cycle
  logic cfg_init_done;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_starve;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_busy_q;
  logic cmd_accept;
  logic cfg_cmd_valid;
  logic cfg_rsp_valid;
  tbl_rsp_t cfg_rsp;
  logic cnt_pend_q;
  stream_t cnt_index_q;
  logic cnt_go;
  logic cnt_data_q;
  logic cnt_fresh_q;
  logic [WAIT_W-1:0] cnt_wait_q;
  logic tbl_hold;
  logic bad_rsp_q;
  tbl_status_e bad_status_q;
  logic [TBL_INDEX_W-1:0] bad_index_q;

  // timer sweep
  logic tick_bit_q;
  logic tick_pend_q;
  logic sweep_busy_q;
  stream_t sweep_index_q;

  // read, compute and write stages
  logic issue_ok;
  logic sweep_issue;
  logic issue;
  rcvy_op_t r1_op;
  logic r2_valid_q;
  rcvy_op_t r2_op_q;
  logic r2_reset_q;
  logic r2_fresh_q;
  logic r2_new_q;
  logic r3_valid_q;
  logic r3_new_q;
  logic r3_slot_q;
  logic r3_sweep_q;
  stream_t r3_stream_q;
  rcvy_state_t r3_state_q;
  rcvy_ev_t r3_ev_q;
  rcvy_cnt_t r3_cnt_base_q;
  logic r3_wr;
  logic latent_q;

  // RAM ports
  logic state_en;
  logic [STREAM_W:0] state_addr;
  logic [STATE_W-1:0] state_rdata;
  logic cnt_en;
  stream_t cnt_addr;
  logic [CNT_WORD_W-1:0] cnt_rdata;
  logic [CFG_W-1:0] cfg_rdata;
  logic [STATE_W+CNT_WORD_W+CFG_W-1:0] r2_hold_q;

  rcvy_state_t r2_ram_state;
  rcvy_cnt_t r2_ram_cnt;
  rcvy_cfg_t r2_cfg;
  rcvy_state_t r2_base;
  rcvy_cnt_t r2_cnt_base;
  rcvy_state_t r2_state;
  rcvy_ev_t r2_ev;
  logic r2_pass;
  logic r2_latent;
  rcvy_cnt_t r3_cnt;
  logic signed [15:0] r3_lat;

  // a frame issues first, otherwise the sweep
  assign issue_ok = adv_i && !r3_wr && cfg_init_done && !tbl_hold;
  assign op_ready_o = issue_ok;
  assign sweep_issue = issue_ok && !op_valid_i && sweep_busy_q;
  assign issue = op_valid_i || sweep_issue;

  always_comb begin
    r1_op = '0;
    if (op_valid_i) begin
      r1_op.stream = op_i.stream;
      r1_op.bank = op_i.ver;
      r1_op.slot = cur_slot_q[op_i.stream] ^ (split_q[op_i.stream] && (op_i.ver != ver_i));
      r1_op.gen = op_i.gen;
      r1_op.has_rtag = op_i.has_rtag;
      r1_op.seq = op_i.seq;
    end else begin
      r1_op.sweep  = 1'b1;
      r1_op.stream = sweep_index_q;
      r1_op.bank   = ver_i;
      r1_op.slot   = cur_slot_q[sweep_index_q];
    end
  end

  // a flip orders after the read of its own cycle, so its set wins over the clear
  always_comb begin
    pending_d = pending_q;
    if (issue) begin
      pending_d[r1_op.slot][r1_op.stream] = 1'b0;
    end
    if (flip_i) begin
      pending_d[0] = pending_d[0] | (changed_i & cur_slot_q);
      pending_d[1] = pending_d[1] | (changed_i & ~cur_slot_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '1;
      cur_slot_q <= '0;
      split_q    <= '0;
      fresh_q    <= '1;
    end else begin
      pending_q <= pending_d;
      if (issue) begin
        fresh_q[r1_op.stream] <= 1'b0;
      end
      if (flip_i) begin
        split_q    <= changed_i;
        cur_slot_q <= cur_slot_q ^ changed_i;
      end
    end
  end

  // timer sweep, one round per tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_bit_q    <= 1'b0;
      tick_pend_q   <= 1'b0;
      sweep_busy_q  <= 1'b0;
      sweep_index_q <= '0;
    end else begin
      tick_bit_q <= now_i[RCVY_TICK_BIT];
      if (now_i[RCVY_TICK_BIT] != tick_bit_q) begin
        tick_pend_q <= 1'b1;
      end
      if (!sweep_busy_q && tick_pend_q && cfg_init_done) begin
        sweep_busy_q  <= 1'b1;
        sweep_index_q <= '0;
        tick_pend_q   <= (now_i[RCVY_TICK_BIT] != tick_bit_q);
      end else if (sweep_issue) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (sweep_index_q == stream_t'(NUM_STREAMS - 1)) begin
          sweep_busy_q <= 1'b0;
        end
      end
    end
  end

  // the three RAMs are read together in the issue cycle
  assign r3_wr = r3_valid_q && r3_new_q;
  assign state_en = issue || r3_wr;
  assign state_addr = r3_wr ? {r3_slot_q, r3_stream_q} : {r1_op.slot, r1_op.stream};
  assign cnt_en = issue || r3_wr || cnt_go;
  always_comb begin
    cnt_addr = r1_op.stream;
    if (r3_wr) begin
      cnt_addr = r3_stream_q;
    end else if (cnt_go) begin
      cnt_addr = cnt_index_q;
    end
  end

  ct_ram_sp #(
      .DEPTH(2 * NUM_STREAMS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (state_en),
      .we_i   (r3_wr),
      .addr_i (state_addr),
      .wdata_i({r3_state_q[STATE_W-1:16], r3_lat}),
      .rdata_o(state_rdata)
  );

  ct_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(CNT_WORD_W)
  ) u_cnt_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (cnt_en),
      .we_i   (r3_wr),
      .addr_i (cnt_addr),
      .wdata_i(r3_cnt),
      .rdata_o(cnt_rdata)
  );

  ct_lkp_bank_table #(
      .DEPTH     (NUM_STREAMS),
      .WIDTH     (CFG_W),
      .INIT_INDEX(0),
      .INIT_VALUE('0)
  ) u_cfg_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ver_i      (ver_i),
      .rd_en_i    (issue),
      .rd_bank_i  (r1_op.bank),
      .rd_addr_i  (r1_op.stream),
      .rd_data_o  (cfg_rdata),
      .cmd_valid_i(cfg_cmd_valid),
      .cmd_i      (tbl_req_i),
      .rsp_valid_o(cfg_rsp_valid),
      .rsp_o      (cfg_rsp),
      .sync_req_i (sync_req_i),
      .sync_done_o(sync_done_o),
      .init_done_o(cfg_init_done),
      .starve_o   (cfg_starve)
  );

  // stage 2 takes held read data, a forwarded result or the reset value
  always_ff @(posedge clk_i) begin
    if (r2_new_q) begin
      r2_hold_q <= {state_rdata, cnt_rdata, cfg_rdata};
    end
  end

  always_comb begin
    {r2_ram_state, r2_ram_cnt, r2_cfg} = r2_new_q ? {state_rdata, cnt_rdata, cfg_rdata} : r2_hold_q;

    if (r2_reset_q) begin
      r2_base = STATE_RESET;
    end else if (r3_valid_q && (r3_slot_q == r2_op_q.slot) && (r3_stream_q == r2_op_q.stream)) begin
      r2_base = r3_state_q;
      r2_base.lat_diff = r3_lat;
    end else begin
      r2_base = r2_ram_state;
    end

    if (r2_fresh_q) begin
      r2_cnt_base = '0;
    end else if (r3_valid_q && (r3_stream_q == r2_op_q.stream)) begin
      r2_cnt_base = r3_cnt;
    end else begin
      r2_cnt_base = r2_ram_cnt;
    end
  end

  ct_rcvy_step u_step (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (r2_valid_q),
      .op_i    (r2_op_q),
      .cfg_i   (r2_cfg),
      .state_i (r2_base),
      .state_o (r2_state),
      .ev_o    (r2_ev),
      .pass_o  (r2_pass),
      .latent_o(r2_latent)
  );

  assign res_pass_o = r2_pass;
  assign res_seq_o  = r2_cnt_base.gen_seq;

  // stage 3 counts and writes back
  function automatic cnt_t count(input cnt_t value, input logic event_seen);
    return value + cnt_t'(event_seen);
  endfunction

  always_comb begin
    logic signed [16:0] lat_sum;

    r3_cnt = r3_cnt_base_q;
    r3_cnt.passed = count(r3_cnt_base_q.passed, r3_ev_q.passed);
    r3_cnt.discarded = count(r3_cnt_base_q.discarded, r3_ev_q.discarded);
    r3_cnt.out_of_order = count(r3_cnt_base_q.out_of_order, r3_ev_q.out_of_order);
    r3_cnt.rogue = count(r3_cnt_base_q.rogue, r3_ev_q.rogue);
    r3_cnt.lost = r3_cnt_base_q.lost + cnt_t'(POP_W'($countones(r3_ev_q.lost)));
    r3_cnt.tagless = count(r3_cnt_base_q.tagless, r3_ev_q.tagless);
    r3_cnt.resets = count(r3_cnt_base_q.resets, r3_ev_q.resets);
    r3_cnt.latent_resets = count(r3_cnt_base_q.latent_resets, r3_ev_q.latent_resets);
    r3_cnt.gen_seq = r3_cnt_base_q.gen_seq + seq_t'(r3_ev_q.gen);

    lat_sum = 17'(r3_state_q.lat_diff) + 17'(r3_ev_q.lat_add);
    if (r3_ev_q.lat_clear) begin
      r3_lat = '0;
    end else if (lat_sum > 17'sd32767) begin
      r3_lat = 16'sh7fff;
    end else if (lat_sum < -17'sd32768) begin
      r3_lat = -16'sh8000;
    end else begin
      r3_lat = 16'(lat_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r2_new_q   <= 1'b0;
      r3_valid_q <= 1'b0;
      r3_new_q   <= 1'b0;
      latent_q   <= 1'b0;
    end else begin
      r2_new_q <= issue;
      r3_new_q <= adv_i && r2_valid_q;
      latent_q <= adv_i && r2_valid_q && r2_latent;
      if (adv_i) begin
        r2_valid_q <= issue;
        r3_valid_q <= r2_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      r2_op_q    <= r1_op;
      r2_reset_q <= pending_q[r1_op.slot][r1_op.stream];
      r2_fresh_q <= fresh_q[r1_op.stream];
    end
    if (adv_i && r2_valid_q) begin
      r3_slot_q     <= r2_op_q.slot;
      r3_sweep_q    <= r2_op_q.sweep;
      r3_stream_q   <= r2_op_q.stream;
      r3_state_q    <= r2_state;
      r3_ev_q       <= r2_ev;
      r3_cnt_base_q <= r2_cnt_base;
    end
  end

  assign latent_error_o = latent_q;

  // TBL_RCVY goes to the banked table, TBL_RCVY_CNT reads the counters
  assign tbl_req_ready_o = cfg_init_done && !cmd_busy_q;
  assign cmd_accept = tbl_req_valid_i && tbl_req_ready_o;
  assign cfg_cmd_valid = cmd_accept && (tbl_req_i.tbl == TBL_RCVY);

  // a read waits for a cycle without a pipeline access, and holds new operations once starved
  assign cnt_go = cnt_pend_q && !issue && !r3_wr;
  assign tbl_hold = (cnt_wait_q == WAIT_W'(STARVE_CYCLES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_busy_q   <= 1'b0;
      cnt_pend_q   <= 1'b0;
      cnt_index_q  <= '0;
      cnt_data_q   <= 1'b0;
      cnt_fresh_q  <= 1'b0;
      cnt_wait_q   <= '0;
      bad_rsp_q    <= 1'b0;
      bad_status_q <= TST_OK;
      bad_index_q  <= '0;
    end else begin
      bad_rsp_q  <= 1'b0;
      cnt_data_q <= cnt_go;
      if (cmd_accept) begin
        cmd_busy_q  <= 1'b1;
        bad_index_q <= tbl_req_i.index;
        cnt_index_q <= stream_t'(tbl_req_i.index);
        if (tbl_req_i.tbl != TBL_RCVY) begin
          if (tbl_req_i.op != TOP_READ) begin
            bad_rsp_q    <= 1'b1;
            bad_status_q <= TST_BAD_OP;
          end else if (32'(tbl_req_i.index) >= NUM_STREAMS) begin
            bad_rsp_q    <= 1'b1;
            bad_status_q <= TST_BAD_INDEX;
          end else begin
            cnt_pend_q <= 1'b1;
          end
        end
      end else if (tbl_rsp_valid_o) begin
        cmd_busy_q <= 1'b0;
      end
      if (cnt_go) begin
        cnt_pend_q  <= 1'b0;
        cnt_fresh_q <= fresh_q[cnt_index_q];
      end
      if (cnt_pend_q && !cnt_go) begin
        cnt_wait_q <= tbl_hold ? cnt_wait_q : cnt_wait_q + 1'b1;
      end else begin
        cnt_wait_q <= '0;
      end
    end
  end

  always_comb begin
    tbl_rsp_valid_o = cfg_rsp_valid || cnt_data_q || bad_rsp_q;
    tbl_rsp_o = cfg_rsp;
    if (cnt_data_q) begin
      tbl_rsp_o = '0;
      tbl_rsp_o.status = TST_OK;
      tbl_rsp_o.index = TBL_INDEX_W'(cnt_index_q);
      tbl_rsp_o.data[CNT_WORD_W-1:0] = cnt_fresh_q ? '0 : cnt_rdata;
      tbl_rsp_o.data[TBL_DATA_W-1] = 1'b1;
    end else if (bad_rsp_q) begin
      tbl_rsp_o = '0;
      tbl_rsp_o.status = bad_status_q;
      tbl_rsp_o.index = bad_index_q;
    end
  end

  `CT_ASSERT(a_issue_when_ready, op_valid_i |-> op_ready_o)
  `CT_ASSERT(a_no_read_while_write, !(issue && r3_wr))
  `CT_ASSERT(a_one_cnt_access, $onehot0({issue, r3_wr, cnt_go}))
  `CT_ASSERT(a_one_rsp_source, $onehot0({cfg_rsp_valid, cnt_data_q, bad_rsp_q}))
  `CT_ASSERT(a_rsp_when_busy, tbl_rsp_valid_o |-> cmd_busy_q)
  `CT_ASSERT(a_hold_stage_2, (!adv_i && r2_valid_q) |=> (r2_valid_q && $stable(r2_op_q)))
  `CT_ASSERT_KNOWN(a_issue_known, issue)
  `CT_COVER(
      c_forward_state,
      r2_valid_q && r3_valid_q && (r3_stream_q == r2_op_q.stream) && (r3_slot_q == r2_op_q.slot) && !r2_reset_q)
  `CT_COVER(
      c_reset_over_forward,
      r2_valid_q && r3_valid_q && (r3_stream_q == r2_op_q.stream) && (r3_slot_q == r2_op_q.slot) && r2_reset_q)
  `CT_COVER(
      c_sweep_meets_frame,
      r2_valid_q && r3_valid_q && (r3_stream_q == r2_op_q.stream) && (r2_op_q.sweep != r3_sweep_q))
  `CT_COVER(c_counter_read_starved, tbl_hold)
  `CT_COVER(c_tick_during_round, sweep_busy_q && tick_pend_q)

endmodule
