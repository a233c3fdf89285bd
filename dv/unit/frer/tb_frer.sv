module tb_frer;
  import ct_pkg::*;

  `include "tb_frer_model.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = !clk;

  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  port_cfg_t [1:0][NUM_PORTS-1:0] port_cfg_bank;
  time_t now = '0;
  logic ver = 1'b0;
  logic flip = 1'b0;
  logic [NUM_PORTS-1:0] rec_valid;
  frame_rec_t [NUM_PORTS-1:0] rec;
  logic [NUM_PORTS-1:0] rec_ready;
  logic enq_valid;
  enq_req_t enq;
  logic enq_ready;
  logic learn_valid;
  learn_req_t learn;
  logic meter_advance;
  logic meter_req_valid;
  meter_req_t meter_req;
  meter_res_t meter_res;
  logic psfp_ev_valid;
  psfp_ev_t psfp_ev;
  logic tbl_req_valid = 1'b0;
  tbl_req_t tbl_req = '0;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  tbl_rsp_t tbl_rsp;
  logic sync_req = 1'b0;
  logic sync_done;
  logic tbl_done_valid;
  tbl_req_t tbl_done_req;
  tbl_rsp_t tbl_done_rsp;
  logic latent_error;
  logic drop_valid;
  drop_ev_t drop;
  logic pass_valid;
  port_t pass_port;
  logic [1:0] ver_busy;

  ct_decide dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .port_cfg_i       (port_cfg),
      .port_cfg_bank_i  (port_cfg_bank),
      .now_i            (now),
      .ver_i            (ver),
      .flip_i           (flip),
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
      .tbl_req_valid_i  (tbl_req_valid),
      .tbl_req_i        (tbl_req),
      .tbl_req_ready_o  (tbl_req_ready),
      .tbl_rsp_valid_o  (tbl_rsp_valid),
      .tbl_rsp_o        (tbl_rsp),
      .sync_req_i       (sync_req),
      .sync_done_o      (sync_done),
      .tbl_done_valid_i (tbl_done_valid),
      .tbl_done_req_i   (tbl_done_req),
      .tbl_done_rsp_i   (tbl_done_rsp),
      .latent_error_o   (latent_error),
      .drop_valid_o     (drop_valid),
      .drop_o           (drop),
      .pass_valid_o     (pass_valid),
      .pass_port_o      (pass_port),
      .ver_busy_o       (ver_busy)
  );

  model_c model;
  stream_cfg_t scfg_admin[NUM_STREAMS];
  frame_c port_q[NUM_PORTS][$];
  frame_c s1_fifo[$];
  frame_c out_fifo[$];
  frame_c op_fifo[$];
  frame_c psfp_fifo[$];
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned next_id = 0;
  int unsigned outstanding[2];
  int unsigned frames_out = 0;
  int unsigned latent_seen = 0;
  int unsigned ready_percent = 100;
  int unsigned time_step = 3;
  time_t time_jump = '0;
  string test_name;

  // what the pipeline did, for the directed tests
  int unsigned forward_hits = 0;
  int unsigned reset_forward_hits = 0;
  int unsigned sweep_reset_hits = 0;
  int unsigned sweep_meets_frame = 0;
  int unsigned last_issue_cycle[NUM_STREAMS];
  int unsigned back_to_back_issues = 0;
  int unsigned visits = 0;
  int unsigned rounds = 0;
  int unsigned ticks = 0;
  int expected_visit = -1;
  real visit_time[NUM_STREAMS][$];

  task automatic fail(string text);
    errors++;
    $display("ERROR %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // lockstep meter of three stages with a fixed color per meter
  logic [METER_LAT-1:0] meter_pipe_valid;
  meter_t meter_pipe[METER_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meter_pipe_valid <= '0;
    end else if (meter_advance) begin
      meter_pipe_valid <= {meter_pipe_valid[METER_LAT-2:0], meter_req_valid};
      meter_pipe[0] <= meter_req.meter;
      for (int i = 1; i < METER_LAT; i++) meter_pipe[i] <= meter_pipe[i-1];
    end
  end

  always_comb begin
    meter_res = '0;
    if (meter_pipe_valid[METER_LAT-1]) begin
      meter_res.drop = (model.meter_color[meter_pipe[METER_LAT-1]] == 2);
      meter_res.yellow = (model.meter_color[meter_pipe[METER_LAT-1]] == 1);
    end
  end

  // completed commands as the table router reports them, plus stream table writes
  tbl_req_t last_cmd = '0;
  logic stream_done = 1'b0;
  stream_t stream_done_index = '0;

  always_comb begin
    tbl_done_valid = tbl_rsp_valid || stream_done;
    tbl_done_req = last_cmd;
    tbl_done_rsp = tbl_rsp;
    if (stream_done) begin
      tbl_done_req = '{tbl: TBL_STREAM, op: TOP_WRITE, view: 1'b0, index: TBL_INDEX_W'(stream_done_index),
                       data: '0};
      tbl_done_rsp = '{status: TST_OK, index: TBL_INDEX_W'(stream_done_index), data: '0};
    end
  end

  // drive inputs away from the sampling edge
  always @(negedge clk) begin
    now <= now + time_t'(time_step) + time_jump;
    time_jump = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rec_valid[p] <= rst_n && (port_q[p].size() != 0);
      rec[p] <= (port_q[p].size() != 0) ? port_q[p][0].rec : '0;
    end
    enq_ready <= ($urandom_range(99) < ready_percent);
    port_cfg_bank[0] <= {model.pcfg[0][7], model.pcfg[0][6], model.pcfg[0][5], model.pcfg[0][4],
                         model.pcfg[0][3], model.pcfg[0][2], model.pcfg[0][1], model.pcfg[0][0]};
    port_cfg_bank[1] <= {model.pcfg[1][7], model.pcfg[1][6], model.pcfg[1][5], model.pcfg[1][4],
                         model.pcfg[1][3], model.pcfg[1][2], model.pcfg[1][1], model.pcfg[1][0]};
    port_cfg <= {model.pcfg[ver][7], model.pcfg[ver][6], model.pcfg[ver][5], model.pcfg[ver][4],
                 model.pcfg[ver][3], model.pcfg[ver][2], model.pcfg[ver][1], model.pcfg[ver][0]};
  end

  // monitor, in pipeline order within a cycle: leaving stage 1, recovery reads, output, flip
  always @(posedge clk) begin
    frame_c f;
    rcvy_op_t op;
    string error;
    if (rst_n) begin
      cycle++;

      if (dut.front_adv && dut.s1_valid_q) begin
        f = s1_fifo.pop_front();
        model.decide_front(f, model.ver);
        out_fifo.push_back(f);
        if (f.psfp) psfp_fifo.push_back(f);
        if (f.op) op_fifo.push_back(f);
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rec_ready[p]) begin
          if (!rec_valid[p] || (port_q[p].size() == 0)) fail("grant without a frame");
          else s1_fifo.push_back(port_q[p].pop_front());
        end
      end

      if (dut.u_rcvy.issue) begin
        op = dut.u_rcvy.r1_op;
        if (op.sweep) begin
          visits++;
          if ((expected_visit >= 0) && (int'(op.stream) != expected_visit)) begin
            fail($sformatf("sweep visited %0d, expected %0d", op.stream, expected_visit));
          end
          expected_visit = (op.stream == stream_t'(NUM_STREAMS - 1)) ? -1 : int'(op.stream) + 1;
          if (op.stream == '0) rounds++;
          visit_time[op.stream].push_back($realtime);
          model.visit(op.stream);
        end else begin
          if (op_fifo.size() == 0) begin
            fail("recovery read without a frame");
          end else begin
            f = op_fifo.pop_front();
            if (f.rec.cls.stream != op.stream) fail("recovery read of the wrong stream");
            if (last_issue_cycle[op.stream] + 1 == cycle) back_to_back_issues++;
            last_issue_cycle[op.stream] = cycle;
            model.frame_op(f, error);
            if (error != "") fail(error);
          end
        end
      end

      if (dut.u_rcvy.r2_valid_q && dut.u_rcvy.r3_valid_q
          && (dut.u_rcvy.r3_stream_q == dut.u_rcvy.r2_op_q.stream)
          && (dut.u_rcvy.r3_slot_q == dut.u_rcvy.r2_op_q.slot)) begin
        if (dut.u_rcvy.r2_reset_q) reset_forward_hits++;
        else forward_hits++;
        if (dut.u_rcvy.r2_op_q.sweep || dut.u_rcvy.r3_sweep_q) sweep_meets_frame++;
      end
      if (dut.u_rcvy.r2_valid_q && dut.u_rcvy.r2_new_q && dut.u_rcvy.r2_op_q.sweep
          && dut.u_rcvy.r2_reset_q) begin
        sweep_reset_hits++;
      end
      if (dut.u_rcvy.now_i[RCVY_TICK_BIT] != dut.u_rcvy.tick_bit_q) ticks++;

      if (psfp_ev_valid) begin
        if (psfp_fifo.size() == 0) begin
          fail("unexpected stream filter event");
        end else begin
          f = psfp_fifo.pop_front();
          if (psfp_ev.stream != f.rec.cls.stream || psfp_ev.sdu_fail != f.sdu_fail
              || psfp_ev.gate_fail != f.gate_fail || psfp_ev.meter_red != f.meter_red) begin
            fail($sformatf("stream filter event of frame %0d differs", f.id));
          end
        end
      end

      if (enq_valid && enq_ready) check_out();
      if (latent_error) latent_seen++;

      if (flip) model.flip(scfg_admin);
    end
  end

  task automatic check_out();
    frame_c f;
    drop_reason_e reason;
    port_mask_t dest;
    pcp_t queue_pcp;
    port_mask_t rtag_out;
    if (out_fifo.size() == 0) begin
      fail("unexpected enqueue");
      return;
    end
    f = out_fifo.pop_front();
    frames_out++;
    outstanding[f.rec.ver]--;
    reason = f.reason;
    if ((reason == DROP_NONE) && (f.dest == '0)) reason = DROP_NO_DEST;
    dest = (reason == DROP_NONE) ? f.dest : '0;
    queue_pcp = f.rec.cls.ipv_valid ? f.rec.cls.ipv : f.rec.cls.pcp;
    rtag_out = f.rec.cls.stream_valid ? f.rec.cls.scfg.rtag_ports : (f.rec.rtag_in ? '1 : '0);
    if (enq.head != f.rec.head || enq.src_port != f.rec.port) begin
      fail($sformatf("frame %0d left out of order", f.id));
      return;
    end
    if (enq.dest != dest) fail($sformatf("frame %0d dest %h, expected %h", f.id, enq.dest, dest));
    if (reason == DROP_NONE) begin
      if (!pass_valid || drop_valid) fail($sformatf("frame %0d should pass", f.id));
    end else if (!drop_valid || (drop.reason != reason)) begin
      fail($sformatf("frame %0d reason %s, expected %s", f.id, drop_valid ? drop.reason.name() : "none",
                     reason.name()));
    end
    if (enq.info.seq != f.seq) fail($sformatf("frame %0d seq %0d, expected %0d", f.id, enq.info.seq, f.seq));
    if (enq.info.dei != f.dei) fail($sformatf("frame %0d dei differs", f.id));
    if (enq.info.rtag_out != rtag_out) fail($sformatf("frame %0d rtag ports differ", f.id));
    if (enq.info.stream_valid != f.rec.cls.stream_valid || enq.info.ver != f.rec.ver) begin
      fail($sformatf("frame %0d info differs", f.id));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (enq.tc[p] != model.pcfg[f.rec.ver][p].prio_map[queue_pcp]) fail("class differs");
    end
    if (learn_valid != ((reason == DROP_NONE) && f.learn)) fail($sformatf("frame %0d learn differs", f.id));
  endtask

  // stimulus

  function automatic frame_c make_frame(int port, int stream, bit has_rtag, int unsigned seq);
    frame_c f = new();
    f.id = next_id++;
    f.rec = '0;
    f.rec.port = port_t'(port);
    f.rec.ver = ver;
    f.rec.head = cell_t'(f.id);
    f.rec.tail = cell_t'(f.id + 1);
    f.rec.cells = 2;
    f.rec.length = len_t'($urandom_range(60, 120));
    f.rec.tagged_in = $urandom_range(1);
    f.rec.rtag_in = has_rtag;
    f.rec.rtag_seq = has_rtag ? seq_t'(seq) : '0;
    f.rec.sa = {8'h02, 40'($urandom())};
    f.rec.cls.vlan.member = 8'hff;
    f.rec.cls.vlan.untagged = 8'($urandom());
    f.rec.cls.da_hit = $urandom_range(1);
    f.rec.cls.da_ports = port_mask_t'(1) << $urandom_range(NUM_PORTS - 1);
    f.rec.cls.pcp = pcp_t'($urandom());
    f.rec.cls.ipv_valid = ($urandom_range(3) == 0);
    f.rec.cls.ipv = pcp_t'($urandom());
    f.rec.cls.dei = ($urandom_range(7) == 0);
    f.rec.cls.vid = vid_t'($urandom_range(1, 100));
    f.rec.cls.gate_open = 1'b1;
    if (stream >= 0) begin
      f.rec.cls.stream_valid = 1'b1;
      f.rec.cls.stream = stream_t'(stream);
      f.rec.cls.scfg = model.scfg[ver][stream];
    end
    outstanding[ver]++;
    return f;
  endfunction

  task automatic send(frame_c f);
    port_q[f.rec.port].push_back(f);
  endtask

  task automatic tbl_cmd(tbl_id_e tbl, tbl_op_e op, int unsigned index, tbl_data_t data,
                         output tbl_rsp_t rsp);
    @(negedge clk);
    tbl_req_valid <= 1'b1;
    tbl_req <= '{tbl: tbl, op: op, view: 1'b0, index: TBL_INDEX_W'(index), data: data};
    last_cmd <= '{tbl: tbl, op: op, view: 1'b0, index: TBL_INDEX_W'(index), data: data};
    do @(posedge clk); while (!tbl_req_ready);
    @(negedge clk);
    tbl_req_valid <= 1'b0;
    while (!tbl_rsp_valid) @(posedge clk);
    rsp = tbl_rsp;
  endtask

  task automatic rcvy_write(int stream, rcvy_cfg_t cfg);
    tbl_rsp_t rsp;
    tbl_cmd(TBL_RCVY, TOP_WRITE, stream, tbl_data_t'(cfg), rsp);
    if (rsp.status != TST_OK) fail("TBL_RCVY write refused");
    model.rcfg_admin[stream] = cfg;
    model.changed[stream] = 1'b1;
  endtask

  task automatic stream_write(int stream, stream_cfg_t cfg);
    @(negedge clk);
    stream_done <= 1'b1;
    stream_done_index <= stream_t'(stream);
    @(negedge clk);
    stream_done <= 1'b0;
    scfg_admin[stream] = cfg;
    model.changed[stream] = 1'b1;
  endtask

  task automatic flip_now();
    @(negedge clk);
    flip <= 1'b1;
    @(negedge clk);
    flip <= 1'b0;
    ver <= !ver;
  endtask

  // the version in force before the last flip drains, then the admin view is synced
  task automatic sync_after_drain();
    while (outstanding[!ver] != 0) @(posedge clk);
    @(negedge clk);
    sync_req <= 1'b1;
    @(negedge clk);
    sync_req <= 1'b0;
    while (!sync_done) @(posedge clk);
  endtask

  // a commit that applies whatever was staged, with a stream config set for both views
  task automatic commit();
    flip_now();
    sync_after_drain();
  endtask

  task automatic drain();
    int unsigned idle = 0;
    while (idle < 20) begin
      @(posedge clk);
      idle = ((out_fifo.size() == 0) && (s1_fifo.size() == 0) && (op_fifo.size() == 0)
              && (port_q[0].size() + port_q[1].size() + port_q[2].size() + port_q[3].size()
                  + port_q[4].size() + port_q[5].size() + port_q[6].size() + port_q[7].size() == 0))
             ? idle + 1 : 0;
    end
  endtask

  task automatic check_counters(int stream);
    tbl_rsp_t rsp;
    rcvy_cnt_t got;
    rcnt_c c = model.cnt[stream];
    tbl_cmd(TBL_RCVY_CNT, TOP_READ, stream, '0, rsp);
    got = rcvy_cnt_t'(rsp.data[$bits(rcvy_cnt_t)-1:0]);
    if (rsp.status != TST_OK) fail("counter read failed");
    if (got.passed != cnt_t'(c.passed) || got.discarded != cnt_t'(c.discarded)
        || got.out_of_order != cnt_t'(c.out_of_order) || got.rogue != cnt_t'(c.rogue)
        || got.lost != cnt_t'(c.lost) || got.tagless != cnt_t'(c.tagless)
        || got.resets != cnt_t'(c.resets) || got.latent_resets != cnt_t'(c.latent_resets)
        || got.gen_seq != seq_t'(c.gen_seq)) begin
      fail($sformatf({"stream %0d counters %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d, ",
                      "expected %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d"}, stream, got.passed,
                     got.discarded, got.out_of_order, got.rogue, got.lost, got.tagless, got.resets,
                     got.latent_resets, got.gen_seq, c.passed, c.discarded, c.out_of_order, c.rogue,
                     c.lost, c.tagless, c.resets, c.latent_resets, c.gen_seq));
    end
  endtask

  function automatic rcvy_cfg_t rcvy_cfg(bit match, int hist, int reset_ticks);
    rcvy_cfg_t cfg = '0;
    cfg.match_alg = match;
    cfg.hist_len = 6'(hist);
    cfg.reset_ticks = 16'(reset_ticks);
    return cfg;
  endfunction

  function automatic stream_cfg_t recovering_stream();
    stream_cfg_t cfg = '0;
    cfg.seq_rcvy_en = 1'b1;
    cfg.rtag_ports = 8'h0f;
    return cfg;
  endfunction

  // both views get the configuration through a commit
  task automatic configure(int stream, stream_cfg_t scfg, rcvy_cfg_t rcfg);
    stream_write(stream, scfg);
    rcvy_write(stream, rcfg);
  endtask

  `include "tb_frer_tests.svh"

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    model = new();
    for (int v = 0; v < 2; v++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        model.pcfg[v][p] = '0;
        model.pcfg[v][p].speed = (p < 2) ? SPEED_10G : SPEED_1G;
        model.pcfg[v][p].learn_en = 1'b1;
        for (int c = 0; c < NUM_TC; c++) model.pcfg[v][p].prio_map[c] = tc_t'(c);
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) scfg_admin[s] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!dut.u_rcvy.cfg_init_done) @(posedge clk);
    repeat (5) @(posedge clk);

    run_test(test_name);
    drain();
    repeat (20) @(posedge clk);
    if (latent_seen != model.latent_errors) begin
      fail($sformatf("latent errors %0d, expected %0d", latent_seen, model.latent_errors));
    end
    if (out_fifo.size() != 0 || psfp_fifo.size() != 0) fail("frames left in the pipeline");
    $display("frames %0d, visits %0d, rounds %0d, forwards %0d, reset forwards %0d, sweep resets %0d",
             frames_out, visits, rounds, forward_hits, reset_forward_hits, sweep_reset_hits);
    if (errors == 0) $display("PASS frer %s seed %0d", test_name, seed);
    else $display("FAIL frer %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

  initial begin
    #2ms;
    $display("ERROR watchdog");
    $fatal(1, "watchdog");
  end

endmodule
