// copies on their way to a port, released at their cycle
typedef struct {
  int unsigned due;
  frame_c frame;
} copy_t;

copy_t in_flight[$];
bit synced = 1'b0;

always @(negedge clk) begin
  for (int i = in_flight.size() - 1; i >= 0; i--) begin
    if (in_flight[i].due <= cycle) begin
      send(in_flight[i].frame);
      in_flight.delete(i);
    end
  end
end

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

function automatic rcvy_cfg_t random_rcvy_cfg();
  rcvy_cfg_t cfg = '0;
  int hists[7] = '{1, 2, 4, 8, 16, 32, 40};
  cfg.match_alg = ($urandom_range(3) == 0);
  cfg.hist_len = 6'(hists[$urandom_range(6)]);
  cfg.take_no_seq = $urandom_range(1);
  cfg.reset_ticks = 16'($urandom_range(3));
  cfg.latent_en = $urandom_range(1);
  cfg.latent_paths = 4'($urandom_range(3));
  cfg.latent_diff = 16'($urandom_range(3));
  cfg.latent_period = 16'($urandom_range(3));
  cfg.latent_reset_period = 16'($urandom_range(5));
  return cfg;
endfunction

function automatic stream_cfg_t random_stream_cfg(int kind);
  stream_cfg_t cfg = '0;
  cfg.seq_rcvy_en = (kind <= 1);
  cfg.seq_gen_en = (kind == 2) || ((kind == 1) && $urandom_range(1));
  cfg.rtag_ports = 8'($urandom());
  if ($urandom_range(4) == 0) begin
    cfg.split_en = 1'b1;
    cfg.split_ports = 8'($urandom());
  end
  if ($urandom_range(5) == 0) begin
    cfg.max_sdu = 12'd110;
    cfg.oversize_block_en = $urandom_range(1);
  end
  cfg.gate_en = ($urandom_range(9) == 0);
  if ($urandom_range(4) == 0) begin
    cfg.meter_en = 1'b1;
    cfg.meter = meter_t'($urandom_range(7));
  end
  return cfg;
endfunction

// a talker frame sent on its paths with loss, duplication and reorder
task automatic talk(int stream, int unsigned seq, int paths, int loss_percent);
  int first = $urandom_range(NUM_PORTS - 1);
  bit has_rtag = ($urandom_range(29) != 0);
  for (int path = 0; path < paths; path++) begin
    int port = (first + path * 3) % NUM_PORTS;
    int copies = ($urandom_range(19) == 0) ? 2 : 1;
    if ($urandom_range(99) < loss_percent) continue;
    for (int copy = 0; copy < copies; copy++) begin
      frame_c f = make_frame(port, stream, has_rtag, seq);
      if (model.scfg[ver][stream].gate_en) f.rec.cls.gate_open = $urandom_range(1);
      if ($urandom_range(7) == 0) f.rec.length = len_t'($urandom_range(60, 200));
      in_flight.push_back('{due: cycle + $urandom_range(40), frame: f});
    end
  end
endtask

task automatic test_random();
  int streams[12];
  int kinds[12];
  int unsigned seqs[12];
  time_step = 400;
  ready_percent = 70;
  for (int m = 0; m < NUM_METERS; m++) model.meter_color[m] = $urandom_range(2);
  for (int v = 0; v < 2; v++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      model.pcfg[v][p].vlan_filter_en = ($urandom_range(3) == 0);
      for (int c = 0; c < NUM_TC; c++) model.pcfg[v][p].prio_map[c] = tc_t'($urandom());
    end
  end
  model.pcfg[1] = model.pcfg[0];

  for (int i = 0; i < 12; i++) begin
    streams[i] = (i == 0) ? 0 : (i == 1) ? NUM_STREAMS - 1 : $urandom_range(2, NUM_STREAMS - 2);
    kinds[i] = (i < 6) ? 0 : $urandom_range(3);
    seqs[i] = (i == 2) ? 65500 : $urandom_range(65535);
    configure(streams[i], random_stream_cfg(kinds[i]), random_rcvy_cfg());
  end
  commit();

  for (int phase = 0; phase < 4; phase++) begin
    for (int n = 0; n < 1500; n++) begin
      int i = $urandom_range(11);
      if ($urandom_range(9) == 0) begin
        frame_c f = make_frame($urandom_range(NUM_PORTS - 1), -1, $urandom_range(1), $urandom());
        send(f);
      end
      talk(streams[i], seqs[i], (kinds[i] == 0) ? 2 : 1, 10);
      if ($urandom_range(9) == 0) seqs[i] = seqs[i] + $urandom_range(1, 3);
      else seqs[i] = seqs[i] + 1;
      seqs[i] &= 32'hffff;
      wait_cycles($urandom_range(1, 6));
      if (n % 97 == 0) read_during_traffic(streams[$urandom_range(11)]);

      // a commit in the middle of traffic changes some streams and keeps the others
      if (n == 700) begin
        for (int k = 0; k < 4; k++) begin
          int j = $urandom_range(11);
          if ($urandom_range(1)) configure(streams[j], random_stream_cfg(kinds[j]), random_rcvy_cfg());
          else stream_write(streams[j], scfg_admin[streams[j]]);
        end
        flip_now();
      end
      if ((n > 700) && (outstanding[!ver] == 0) && !synced) begin
        sync_after_drain();
        synced = 1'b1;
      end
    end
    synced = 1'b0;
    while (in_flight.size() != 0) @(posedge clk);
    sync_after_drain();
  end
  drain();
  for (int i = 0; i < 12; i++) check_counters(streams[i]);
endtask

// counters read under traffic trail the reference by at most the operations in flight
task automatic read_during_traffic(int stream);
  tbl_rsp_t rsp;
  rcvy_cnt_t got;
  tbl_cmd(TBL_RCVY_CNT, TOP_READ, stream, '0, rsp);
  got = rcvy_cnt_t'(rsp.data[$bits(rcvy_cnt_t)-1:0]);
  if (rsp.status != TST_OK || !rsp.data[TBL_DATA_W-1]) fail("counter read under traffic failed");
  if (got.passed > cnt_t'(model.cnt[stream].passed) || got.passed + 3 < cnt_t'(model.cnt[stream].passed)) begin
    fail($sformatf("stream %0d passed %0d under traffic, reference %0d", stream, got.passed,
                   model.cnt[stream].passed));
  end
endtask

// entries read back in both views, and the commands the tables refuse
task automatic table_checks(int stream);
  tbl_rsp_t rsp;
  rcvy_cfg_t cfg = random_rcvy_cfg();
  for (int view = 0; view < 2; view++) begin
    @(negedge clk);
    tbl_req_valid <= 1'b1;
    tbl_req <= '{tbl: TBL_RCVY, op: TOP_READ, view: view[0], index: TBL_INDEX_W'(stream), data: '0};
    last_cmd <= '{tbl: TBL_RCVY, op: TOP_READ, view: view[0], index: TBL_INDEX_W'(stream), data: '0};
    do @(posedge clk); while (!tbl_req_ready);
    @(negedge clk);
    tbl_req_valid <= 1'b0;
    while (!tbl_rsp_valid) @(posedge clk);
    if (tbl_rsp.status != TST_OK || tbl_rsp.data[$bits(rcvy_cfg_t)-1:0] != model.rcfg[ver][stream]
        || !tbl_rsp.data[TBL_DATA_W-1]) begin
      fail($sformatf("TBL_RCVY read of view %0d differs", view));
    end
  end
  rcvy_write(stream, cfg);
  tbl_cmd(TBL_RCVY, TOP_READ, stream, '0, rsp);
  if (rsp.data[$bits(rcvy_cfg_t)-1:0] != cfg) fail("TBL_RCVY admin view differs after a write");
  tbl_cmd(TBL_RCVY_CNT, TOP_WRITE, stream, '0, rsp);
  if (rsp.status != TST_BAD_OP) fail("TBL_RCVY_CNT write not refused");
  tbl_cmd(TBL_RCVY_CNT, TOP_READ, NUM_STREAMS, '0, rsp);
  if (rsp.status != TST_BAD_INDEX) fail("TBL_RCVY_CNT index not checked");
  tbl_cmd(TBL_RCVY, TOP_INSERT, stream, '0, rsp);
  if (rsp.status != TST_BAD_OP) fail("TBL_RCVY insert not refused");
  tbl_cmd(TBL_RCVY, TOP_WRITE, NUM_STREAMS, '0, rsp);
  if (rsp.status != TST_BAD_INDEX) fail("TBL_RCVY index not checked");
  commit();
endtask

// two copies of one number from two ports in consecutive cycles
task automatic test_back_to_back();
  int stream = 5;
  ready_percent = 100;
  configure(stream, recovering_stream(), rcvy_cfg(0, 4, 0));
  configure(stream + 1, recovering_stream(), rcvy_cfg(1, 1, 0));
  commit();
  for (int round = 0; round < 4; round++) begin
    for (int alg = 0; alg < 2; alg++) begin
      frame_c a = make_frame(0, stream + alg, 1, 10 + round);
      frame_c b = make_frame(1, stream + alg, 1, 10 + round);
      @(negedge clk);
      send(a);
      send(b);
      drain();
    end
  end
  check_counters(stream);
  check_counters(stream + 1);
  table_checks(stream);
  if (back_to_back_issues < 8) fail($sformatf("only %0d back-to-back reads", back_to_back_issues));
  if (forward_hits < 8) fail("stage 3 result was not forwarded");
endtask

// a frame reads in the flip cycle, and a frame of the new version reads in the next one
task automatic test_reset_over_forward();
  int stream = 7;
  frame_c a;
  frame_c b;
  ready_percent = 100;
  configure(stream, recovering_stream(), rcvy_cfg(0, 4, 0));
  commit();
  send(make_frame(0, stream, 1, 20));
  drain();
  stream_write(stream, scfg_admin[stream]);
  a = make_frame(0, stream, 1, 21);
  b = make_frame(1, stream, 1, 21);
  outstanding[b.rec.ver]--;
  b.rec.ver = !ver;
  outstanding[b.rec.ver]++;
  @(negedge clk);
  send(a);
  @(negedge clk);
  send(b);
  flip_at_issue(a);
  sync_after_drain();
  drain();
  if (reset_forward_hits + back_to_back_issues == 0) fail("the two reads were not adjacent");
  check_counters(stream);
endtask

task automatic flip_at_issue(frame_c f);
  forever begin
    @(negedge clk);
    if (dut.s4_valid_q && (dut.s4_q.enq.head == f.rec.head) && dut.u_rcvy.issue_ok) break;
  end
  flip <= 1'b1;
  @(negedge clk);
  flip <= 1'b0;
  ver <= !ver;
endtask

// a sweep visit takes the pending reset right after a frame read in the flip cycle
task automatic test_latent_test_reset();
  int stream = 0;
  frame_c a;
  rcvy_cfg_t cfg = rcvy_cfg(0, 4, 0);
  ready_percent = 100;
  cfg.latent_en = 1'b1;
  cfg.latent_period = 16'd100;
  cfg.latent_reset_period = 16'd100;
  configure(stream, recovering_stream(), cfg);
  commit();
  send(make_frame(0, stream, 1, 100));
  drain();
  while (dut.u_rcvy.sweep_busy_q) @(posedge clk);
  stream_write(stream, scfg_admin[stream]);
  a = make_frame(0, stream, 1, 101);
  @(negedge clk);
  send(a);
  forever begin
    @(posedge clk);
    if (dut.s2_valid_q && (dut.s2_q.rec.head == a.rec.head) && dut.front_adv) break;
  end
  time_jump = time_t'(1 << RCVY_TICK_BIT);
  @(negedge clk);
  @(negedge clk);
  if (!(dut.s4_valid_q && dut.u_rcvy.issue_ok)) fail("frame not at the recovery read");
  flip <= 1'b1;
  @(negedge clk);
  flip <= 1'b0;
  ver <= !ver;
  repeat (4) @(posedge clk);
  if (sweep_reset_hits == 0) fail("the sweep did not take the pending reset");
  send(make_frame(0, stream, 1, 100));
  sync_after_drain();
  drain();
  check_counters(stream);
endtask

// copies straddling a flip, on a changed and an unchanged stream
task automatic test_commit_in_flight();
  int changed = 11;
  int kept = 12;
  frame_c late[2];
  ready_percent = 100;
  configure(changed, recovering_stream(), rcvy_cfg(0, 8, 0));
  configure(kept, recovering_stream(), rcvy_cfg(0, 8, 0));
  commit();
  for (int n = 0; n < 3; n++) begin
    send(make_frame(0, changed, 1, 40 + n));
    send(make_frame(2, kept, 1, 40 + n));
  end
  drain();
  stream_write(changed, scfg_admin[changed]);
  send(make_frame(0, changed, 1, 43));
  send(make_frame(2, kept, 1, 43));
  late[0] = make_frame(3, changed, 1, 43);
  late[1] = make_frame(4, kept, 1, 43);
  drain();
  flip_now();
  send(late[0]);
  send(late[1]);
  drain();
  send(make_frame(0, changed, 1, 43));
  send(make_frame(2, kept, 1, 43));
  send(make_frame(0, changed, 1, 44));
  send(make_frame(2, kept, 1, 44));
  sync_after_drain();
  drain();
  check_counters(changed);
  check_counters(kept);
endtask

// a copy 65,532 frames late is rogue; one frame later it passes again
task automatic test_late_copy();
  int stream = 13;
  ready_percent = 100;
  configure(stream, recovering_stream(), rcvy_cfg(0, 4, 0));
  commit();
  for (int n = 0; n <= 65532; n++) begin
    send(make_frame(n % 2, stream, 1, n));
    if (port_q[0].size() > 64) wait_cycles(64);
  end
  drain();
  send(make_frame(3, stream, 1, 0));
  drain();
  send(make_frame(0, stream, 1, 65533));
  send(make_frame(3, stream, 1, 0));
  drain();
  check_counters(stream);
endtask

// numbers roll over while the reset timer runs; a quiet stream is reset and takes any number
task automatic test_rollover();
  int stream = 14;
  time_step = 200;
  ready_percent = 100;
  configure(stream, recovering_stream(), rcvy_cfg(0, 8, 2));
  configure(stream + 1, recovering_stream(), rcvy_cfg(1, 1, 2));
  commit();
  for (int n = 65530; n < 65536 + 12; n++) begin
    send(make_frame(0, stream, 1, n & 32'hffff));
    send(make_frame(1, stream, 1, n & 32'hffff));
    send(make_frame(2, stream + 1, 1, n & 32'hffff));
    send(make_frame(3, stream + 1, 1, n & 32'hffff));
    wait_cycles(600);
  end
  if (model.cnt[stream].resets != 0) fail("reset while frames kept passing");
  send(make_frame(0, stream, 1, 65534));
  send(make_frame(2, stream + 1, 1, 65534));
  wait_cycles(3 * 2200);
  send(make_frame(0, stream, 1, 1));
  send(make_frame(0, stream, 1, 0));
  send(make_frame(0, stream, 1, 2));
  send(make_frame(2, stream + 1, 1, 1));
  send(make_frame(2, stream + 1, 1, 1));
  drain();
  if (model.cnt[stream].resets == 0) fail("quiet stream was not reset");
  check_counters(stream);
  check_counters(stream + 1);
endtask

// two paths keep the difference near zero; one path alone raises a latent error
task automatic test_latent();
  int stream = 20;
  rcvy_cfg_t cfg = rcvy_cfg(0, 16, 0);
  time_step = 200;
  ready_percent = 100;
  cfg.latent_en = 1'b1;
  cfg.latent_paths = 4'd2;
  cfg.latent_diff = 16'd3;
  cfg.latent_period = 16'd1;
  cfg.latent_reset_period = 16'd6;
  configure(stream, recovering_stream(), cfg);
  commit();
  for (int n = 0; n < 40; n++) begin
    send(make_frame(0, stream, 1, n));
    send(make_frame(5, stream, 1, n));
    wait_cycles(300);
  end
  if (model.latent_errors != 0) fail("latent error with both paths working");
  for (int n = 40; n < 80; n++) begin
    send(make_frame(0, stream, 1, n));
    wait_cycles(300);
  end
  drain();
  if (model.latent_errors == 0) fail("no latent error with one path down");
  check_counters(stream);
endtask

// the sweep keeps to block time: one round per tick and the reset timeout bounds
task automatic test_timer();
  int stream = 30;
  real pass_time;
  real tick_ns = real'(1 << RCVY_TICK_BIT);
  int reset_ticks = 3;
  time_step = 3;
  configure(stream, recovering_stream(), rcvy_cfg(0, 4, reset_ticks));
  commit();
  while (dut.u_rcvy.sweep_busy_q) @(posedge clk);
  rounds = 0;
  ticks = 0;
  send(make_frame(0, stream, 1, 7));
  drain();
  pass_time = real'(now);
  visit_time[stream].delete();
  while (model.cnt[stream].resets == 0 && ticks < reset_ticks + 3) @(posedge clk);
  if (model.cnt[stream].resets == 0) begin
    fail("no reset timeout");
  end else begin
    real waited = real'(now) - pass_time;
    if (waited < (reset_ticks - 1) * tick_ns - 16000.0 || waited > reset_ticks * tick_ns + 16000.0) begin
      fail($sformatf("reset %0.0f ns after the last frame", waited));
    end
  end
  while (dut.u_rcvy.sweep_busy_q || dut.u_rcvy.tick_pend_q) @(posedge clk);
  if (rounds != ticks) fail($sformatf("%0d rounds for %0d ticks", rounds, ticks));
  check_counters(stream);
endtask

// frames decided one at a time ahead of, behind and beyond the history
task automatic test_skip_ahead();
  int vector = 40;
  int match = 41;
  int unsigned first = 65533;
  int offsets[10] = '{0, 1, 3, 2, 2, 10, 4, 18, 11, 13};
  ready_percent = 100;
  configure(vector, recovering_stream(), rcvy_cfg(0, 8, 0));
  configure(match, recovering_stream(), rcvy_cfg(1, 8, 0));
  commit();

  for (int i = 0; i < 10; i++) begin
    send(make_frame(0, vector, 1, (first + offsets[i]) & 32'hffff));
    drain();
    send(make_frame(0, match, 1, (first + offsets[i]) & 32'hffff));
    drain();

    // a step of 2 after a step of 1 counts once, and 3 numbers go into lost
    if (i == 2) begin
      rcnt_c c = model.cnt[vector];
      if (c.passed != 3 || c.lost != 3 || c.out_of_order != 1) begin
        fail($sformatf("after n, n+1, n+3 passed %0d, lost %0d, out of order %0d", c.passed,
                       c.lost, c.out_of_order));
      end
      check_counters(vector);
    end
  end

  // out of order ahead by 2, 7 and 2 and behind by 1 and 6, rogue ahead by 8
  if (model.cnt[vector].out_of_order != 5 || model.cnt[vector].rogue != 1
      || model.cnt[vector].passed != 8) begin
    fail($sformatf("vector reference counted %0d out of order, %0d rogue, %0d passed",
                   model.cnt[vector].out_of_order, model.cnt[vector].rogue,
                   model.cnt[vector].passed));
  end
  if (model.cnt[match].out_of_order != 7) begin
    fail($sformatf("match reference counted %0d out of order", model.cnt[match].out_of_order));
  end
  check_counters(vector);
  check_counters(match);
endtask

task automatic run_test(string name);
  case (name)
    "random": test_random();
    "back_to_back": test_back_to_back();
    "reset_over_forward": test_reset_over_forward();
    "latent_test_reset": test_latent_test_reset();
    "commit_in_flight": test_commit_in_flight();
    "late_copy": test_late_copy();
    "rollover": test_rollover();
    "latent": test_latent();
    "timer": test_timer();
    "skip_ahead": test_skip_ahead();
    default: fail({"unknown test ", name});
  endcase
endtask
