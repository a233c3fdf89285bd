module ct_model_tsn_selftest;
  import ct_pkg::*;
  import ct_model_pkg::*;

  int failures;
  int checks;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic rcvy_entry_t rcvy_params(bit match, logic [5:0] history);
    rcvy_entry_t params;
    params = '0;
    params.match_alg = match;
    params.hist_len = history;
    params.reset_ticks = 3;
    params.latent_paths = 2;
    params.latent_diff = 2;
    params.latent_period = 1;
    params.latent_reset_period = 100;
    return params;
  endfunction

  task automatic vector_recovery();
    ct_rcvy_counts counts;
    ct_rcvy_state state;
    rcvy_entry_t params;
    bit doubt;
    params = rcvy_params(0, 4);
    counts = new();
    state = new(counts);
    check(state.frame(params, 1, 10, -1, doubt), "first frame taken by TakeAny");
    check(!state.frame(params, 1, 10, -1, doubt), "duplicate discarded");
    check(state.frame(params, 1, 12, -1, doubt), "gap of two passes");
    check(counts.lost == 2 && counts.out_of_order == 1,
          "a gap of two is out of order, and bits 2 and 3 leave the history unseen");
    check(state.frame(params, 1, 11, -1, doubt), "late frame in the history passes");
    check(!state.frame(params, 1, 11, -1, doubt), "late duplicate discarded");
    check(!state.frame(params, 1, 8, -1, doubt), "difference -4 is rogue at history 4");
    check(state.frame(params, 1, 9, -1, doubt), "difference -3 is inside the history");
    check(!state.frame(params, 1, 16, -1, doubt), "difference +4 is rogue at history 4");
    check(state.frame(params, 1, 15, -1, doubt), "difference +3 passes");
    check(counts.passed == 5 && counts.discarded == 4 && counts.rogue == 2 &&
          counts.out_of_order == 4 && counts.lost == 2,
          $sformatf("passed %0d discarded %0d rogue %0d out of order %0d lost %0d", counts.passed,
                    counts.discarded, counts.rogue, counts.out_of_order, counts.lost));
    check(state.history == 32'b1001, "history after a shift of three");
    check(!state.frame(params, 1, 16'h0000, -1, doubt) && counts.tagless == 0,
          "far number is rogue");
    check(!state.frame(params, 0, 0, -1, doubt) && counts.tagless == 1, "tagless discarded");
    params.take_no_seq = 1;
    check(state.frame(params, 0, 0, -1, doubt) && counts.tagless == 2, "tagless taken");

    // a number two ahead of the last is out of order even though it passes
    params = '0;
    params.hist_len = 8;
    counts = new();
    state = new(counts);
    check(state.frame(params, 1, 200, -1, doubt), "n");
    check(state.frame(params, 1, 201, -1, doubt), "n + 1");
    check(state.frame(params, 1, 203, -1, doubt), "n + 3");
    check(counts.passed == 3 && counts.lost == 3 && counts.out_of_order == 1,
          $sformatf("n, n + 1, n + 3: passed %0d lost %0d out of order %0d", counts.passed,
                    counts.lost, counts.out_of_order));
    check(state.frame(params, 1, 210, -1, doubt) && counts.out_of_order == 2 && counts.lost == 8,
          "H - 1 ahead is out of order, with the clear bits 1 and 4 to 7 lost");
    check(state.frame(params, 1, 209, -1, doubt) && counts.out_of_order == 3, "one behind");
    check(!state.frame(params, 1, 209, -1, doubt) && counts.out_of_order == 3,
          "duplicate of one behind");
    check(state.frame(params, 1, 211, -1, doubt) && counts.out_of_order == 3 && counts.lost == 8,
          "one ahead is in order");

    // rollover
    params = rcvy_params(0, 8);
    counts = new();
    state = new(counts);
    check(state.frame(params, 1, 16'hfffe, -1, doubt), "rollover first");
    check(state.frame(params, 1, 16'hffff, -1, doubt), "rollover 65535");
    check(state.frame(params, 1, 16'h0000, -1, doubt), "rollover 0");
    check(!state.frame(params, 1, 16'hffff, -1, doubt), "65535 again after the wrap");
    check(state.frame(params, 1, 16'h0001, -1, doubt) && !doubt, "rollover 1");
    check(counts.out_of_order == 0 && counts.lost == 3,
          "numbers before the first frame leave the history as lost, none across the wrap");

    // the third visit after the last pass resets, and a wrapped number is then taken
    void'(state.visit(params, 1));
    void'(state.visit(params, 2));
    check(!state.take_any, "two visits keep the state");
    void'(state.visit(params, 3));
    check(state.take_any && counts.resets_lo == 1 && counts.resets_hi == 1, "timeout reset");
    check(state.frame(params, 1, 16'hffff, -1, doubt), "after the timeout TakeAny takes 65535");

    // a pass that may precede the visit of its tick leaves the timer uncertain by one
    void'(state.frame(params, 1, 16'h0000, 4, doubt));
    void'(state.visit(params, 4));
    check(state.reset_lo == 2 && state.reset_hi == 3, "timer range");
    void'(state.visit(params, 5));
    void'(state.visit(params, 6));
    check(state.reset_doubt && !state.take_any && counts.resets_hi == 2 && counts.resets_lo == 1,
          "reset in doubt");
    void'(state.visit(params, 7));
    check(state.take_any && counts.resets_lo == 2 && counts.resets_hi == 2, "reset certain");
  endtask

  task automatic match_recovery();
    ct_rcvy_counts counts;
    ct_rcvy_state state;
    rcvy_entry_t params;
    bit doubt;
    params = rcvy_params(1, 1);
    counts = new();
    state = new(counts);
    check(state.frame(params, 1, 100, -1, doubt) && !doubt, "match first");
    check(!state.frame(params, 1, 100, -1, doubt), "match duplicate");
    check(state.frame(params, 1, 102, -1, doubt), "match gap");
    check(state.frame(params, 1, 101, -1, doubt), "match older number passes");
    check(state.frame(params, 1, 100, -1, doubt), "match only discards a difference of zero");
    check(counts.out_of_order == 3, "match out of order three times");
  endtask

  task automatic latent_error();
    ct_rcvy_counts counts;
    ct_rcvy_state state;
    rcvy_entry_t params;
    bit doubt;
    params = rcvy_params(0, 4);
    params.latent_en = 1;
    counts = new();
    state = new(counts);
    check(state.visit(params, 1) == ALARM_NO && counts.latent_resets_lo == 1,
          "first visit tests and resets");
    for (int i = 0; i < 10; i++) begin
      void'(state.frame(params, 1, 16'(i), -1, doubt));
      void'(state.frame(params, 1, 16'(i), -1, doubt));
    end
    check(state.visit(params, 2) == ALARM_NO, "two healthy paths");
    for (int i = 10; i < 13; i++) void'(state.frame(params, 1, 16'(i), -1, doubt));
    check(state.visit(params, 3) == ALARM_YES, "one path silent for three frames");

    // a frame that may come after the test leaves its outcome open
    params.latent_reset_period = 1;
    counts = new();
    state = new(counts);
    void'(state.visit(params, 1));
    void'(state.frame(params, 1, 16'd1, -1, doubt));
    void'(state.frame(params, 1, 16'd2, -1, doubt));
    void'(state.frame(params, 1, 16'd3, 2, doubt));
    check(!doubt, "no reset timeout in doubt");
    check(state.visit(params, 2) == ALARM_MAYBE, "a frame on either side of the test");
    check(state.diff_lo == 0 && state.diff_hi == 1, "difference after a reset in doubt");
  endtask

  function automatic meter_param_t meter_params(logic [23:0] cir, logic [19:0] cbs, logic [23:0] eir,
                                                logic [19:0] ebs);
    meter_param_t params;
    params = '0;
    params.cir = cir;
    params.cbs = cbs;
    params.eir = eir;
    params.ebs = ebs;
    return params;
  endfunction

  function automatic color_e offer(ct_meter_state state, meter_param_t params, longint at, int length,
                                   bit dei = 0);
    meter_result_t r;
    r = state.offer(params, at, at, length, dei);
    check(r.certain, $sformatf("meter result at %0d ns certain", at));
    return r.color;
  endfunction

  // rates of 1,024 units are one byte every 1,024 ns
  task automatic meter();
    ct_meter_state state;
    meter_param_t params;
    meter_result_t r;
    params = meter_params(1024, 1000, 1024, 500);
    state = new();
    check(offer(state, params, 0, 1000) == COLOR_GREEN, "full committed bucket");
    check(offer(state, params, 1024, 1) == COLOR_GREEN, "one byte refilled in 1,024 ns");
    check(offer(state, params, 2048, 2) == COLOR_YELLOW, "one byte short of green");
    check(offer(state, params, 2048, 499) == COLOR_RED, "one byte short of yellow");
    check(offer(state, params, 2048, 498) == COLOR_YELLOW, "exact excess");
    r = state.offer(params, 2048, 4096, 2, 0);
    check(!r.certain, "green only if metered late");

    params.color_aware = 1;
    state = new();
    check(offer(state, params, 0, 100, 1) == COLOR_YELLOW, "aware DEI frame is yellow");
    check(offer(state, params, 0, 100, 0) == COLOR_GREEN, "aware green frame");
    params.color_aware = 0;
    state = new();
    check(offer(state, params, 0, 100, 1) == COLOR_GREEN, "blind DEI frame is green");

    params = meter_params(1024, 1000, 0, 500);
    params.coupling = 1;
    state = new();
    check(offer(state, params, 0, 1000) == COLOR_GREEN, "coupled: committed emptied");
    check(offer(state, params, 0, 500) == COLOR_YELLOW, "coupled: excess emptied");
    check(offer(state, params, 1_500_000, 1000) == COLOR_GREEN, "coupled: committed refilled");
    check(offer(state, params, 1_500_000, 465) == COLOR_RED, "coupled: 464.8 bytes of overflow");
    check(offer(state, params, 1_500_000, 464) == COLOR_YELLOW, "coupled: 464 bytes fit");
    params.coupling = 0;
    state = new();
    void'(offer(state, params, 0, 1000));
    void'(offer(state, params, 0, 500));
    check(offer(state, params, 1_500_000, 1000) == COLOR_GREEN, "uncoupled: committed refilled");
    check(offer(state, params, 1_500_000, 1) == COLOR_RED, "uncoupled: excess stays empty");

    params = meter_params(0, 100, 0, 0);
    params.mark_red_en = 1;
    state = new();
    check(offer(state, params, 0, 101) == COLOR_RED, "too long for both buckets");
    check(offer(state, params, 0, 10) == COLOR_RED, "every later frame red");
    check(offer(state, params, 64'h1_0000_0000, 10) == COLOR_RED, "even with full buckets");
  endtask


  // the whole model through its register and frame interface
  ct_model model;
  ct_scoreboard sb;
  longint now;

  function automatic void wr(logic [15:0] addr, logic [31:0] data);
    check(model.apb_write(addr, data, 4'hF, now, 0), $sformatf("write 0x%04x", addr));
  endfunction

  function automatic void rd(logic [15:0] addr, logic [31:0] data);
    check(model.apb_read(addr, now, data, 0), $sformatf("read 0x%04x = 0x%08x", addr, data));
  endfunction

  function automatic void table_cmd(tbl_id_e tbl, tbl_op_e op, int index, tbl_data_t data,
                                    tbl_status_e status);
    for (int i = 0; i < TBL_WORDS; i++) wr(REG_TBL_DATA + 16'(4 * i), data[32*i+:32]);
    wr(REG_TBL_INDEX, 32'(index));
    wr(REG_TBL_CMD, {1'b1, 23'd0, 1'b0, 3'(op), 4'(tbl)});
    rd(REG_TBL_STATUS, {16'(index), 12'd0, status, 1'b0});
  endfunction

  function automatic void commit();
    logic [63:0] at;
    at = 64'(now + 2 * COMMIT_LEAD_NS);
    wr(REG_COMMIT_TIME_LO, at[31:0]);
    wr(REG_COMMIT_TIME_HI, at[63:32]);
    wr(REG_COMMIT_CYCLE, 0);
    wr(REG_COMMIT_CTRL, 1);
    now = longint'(at) + 1000;
    model.advance_time(now);
    rd(REG_COMMIT_STATUS, 32'h0000_0004);
    now += 1000;
    model.advance_time(now);
  endfunction

  function automatic byte_q_t rtag_frame(mac_t da, seq_t seq, int length);
    byte_q_t body;
    body = ct_frame::payload(length - 14, int'(seq));
    return ct_frame::add_rtag(ct_frame::eth(da, 48'h02_00_00_00_00_aa, 16'h88b5, body), seq);
  endfunction

  function automatic ct_prediction frame(int port, byte_q_t f, longint gap_ns = 2_000);
    ct_prediction p;
    p = sb.rx_frame(port, f, 0, now, now + 100);
    now += gap_ns;
    model.advance_time(now);
    return p;
  endfunction

  task automatic integration();
    localparam mac_t Da = 48'h02_00_00_00_00_d0;
    stream_cfg_t scfg;
    sid_entry_t sid;
    rcvy_entry_t params;
    tbl_data_t data;
    fdb_entry_t fdb;
    ct_prediction p;
    model = new();
    sb = new(model);
    now = 1_000;
    model.advance_time(now);

    // a recovering stream to port 3 whose R-TAG is kept there
    scfg = '0;
    scfg.seq_rcvy_en = 1;
    scfg.rtag_ports = 8'h08;
    data = '0;
    data[$bits(stream_cfg_t)-1:0] = scfg;
    table_cmd(TBL_STREAM, TOP_WRITE, 7, data, TST_OK);
    params = '0;
    params.hist_len = 4;
    params.latent_paths = 2;
    data = '0;
    data[$bits(rcvy_entry_t)-1:0] = params;
    table_cmd(TBL_RCVY, TOP_WRITE, 7, data, TST_OK);
    sid = '0;
    sid.stream = 7;
    sid.key.method = SID_METHOD_DEST;
    sid.key.mac = Da;
    sid.key.vid = 1;
    data = '0;
    data[$bits(sid_entry_t)-1:0] = sid;
    for (int i = 0; i < TBL_WORDS; i++) wr(REG_TBL_DATA + 16'(4 * i), data[32*i+:32]);
    wr(REG_TBL_INDEX, 0);
    wr(REG_TBL_CMD, {1'b1, 23'd0, 1'b0, 3'(TOP_INSERT), 4'(TBL_SID)});
    void'(model.apb_read(REG_TBL_STATUS, now, {16'd0, 12'd0, TST_OK, 1'b0}, 0));
    fdb = '{is_static: 1, ports: 8'h08, vid: 1, mac: Da};
    data = '0;
    data[$bits(fdb_entry_t)-1:0] = fdb;
    for (int i = 0; i < TBL_WORDS; i++) wr(REG_TBL_DATA + 16'(4 * i), data[32*i+:32]);
    wr(REG_TBL_CMD, {1'b1, 23'd0, 1'b0, 3'(TOP_INSERT), 4'(TBL_FDB)});
    void'(model.apb_read(REG_TBL_STATUS, now, {16'd0, 12'd0, TST_OK, 1'b0}, 0));
    commit();

    // copies of 5 on ports 0 and 1, then 6 on port 1 only
    p = frame(0, rtag_frame(Da, 5, 80));
    check(!p.dropped() && p.copies.size() == 1 && p.copies[0].out_port == 3 && p.copies[0].rtag,
          "first copy passes to port 3 with its R-TAG");
    p = frame(1, rtag_frame(Da, 5, 80));
    check(p.reason == DROP_SEQ_DISCARD, "second copy discarded");
    p = frame(1, rtag_frame(Da, 6, 80));
    check(!p.dropped(), "next number passes");
    check(model.cnt_lo[1][CNT_DROP_SEQ_DISCARD] == 1, "discard counted on port 1");

    // counters through the table, and a changed stream starting over after a commit
    data = '0;
    table_cmd(TBL_RCVY_CNT, TOP_READ, 7, data, TST_OK);
    rd(REG_TBL_DATA, 2);
    rd(REG_TBL_DATA + 4, 1);
    table_cmd(TBL_STREAM, TOP_WRITE, 7, {397'd0, scfg}, TST_OK);
    commit();
    p = frame(0, rtag_frame(Da, 1000, 80));
    check(!p.dropped(), "changed stream takes any number after the commit");
    p = frame(0, rtag_frame(Da, 3000, 80));
    check(p.reason == DROP_SEQ_DISCARD, "rogue number after that");
    check(model.error_count() == 0, "no model error");
  endtask

  task automatic gate();
    ct_stream_gate_timeline timeline;
    ct_gate_list first;
    ct_gate_list second;
    int doubts;
    first = new();
    first.cycle_ns = 2000;
    first.extension_ns = 500;
    first.entries.push_back('{open: 1, ipv_valid: 1, ipv: 5, interval_ns: 1000});
    first.entries.push_back('{open: 0, ipv_valid: 0, ipv: 0, interval_ns: 1000});
    second = new();
    second.cycle_ns = 1000;
    second.extension_ns = 0;
    second.entries.push_back('{open: 0, ipv_valid: 0, ipv: 0, interval_ns: 300});
    second.entries.push_back('{open: 1, ipv_valid: 0, ipv: 0, interval_ns: 700});

    timeline = new();
    check(!timeline.state_at(0).open, "closed before any list");
    timeline.commit(first, 0, 0);
    check(timeline.state_at(999).open && timeline.state_at(999).ipv == 5, "first entry");
    check(!timeline.state_at(1000).open, "second entry from its first nanosecond");
    check(timeline.state_at(2000).open, "next cycle");

    // stretched: the cycle from 2000 runs on closed up to 4300
    timeline.commit(second, 4300, 0);
    check(!timeline.state_at(4100).open, "stretched cycle holds its last state");
    check(!timeline.state_at(4300).open && timeline.state_at(4600).open, "new list from 4300");

    // armed after the decision point: the old cycle is cut instead
    timeline = new();
    timeline.commit(first, 0, 0);
    timeline.commit(second, 4300, 3000);
    check(timeline.state_at(4100).open, "cut cycle runs its first entry");
    check(!timeline.state_at(4300).open, "cut at the effective time");

    // beyond the extension: cut
    timeline = new();
    timeline.commit(first, 0, 0);
    timeline.commit(second, 4800, 0);
    check(timeline.state_at(4100).open && timeline.state_at(4700).open, "cut, not stretched");

    // a forward step holds the state of the cycle before for 16 us, then the list resumes on its
    // own boundaries
    timeline = new();
    timeline.commit(first, 0, 0);
    timeline.time_step(1, 51_500, 10_300);
    ct_stream_gate_timeline::lookup_epoch = 1;
    check(timeline.state_at(51_600).open && timeline.state_at(67_499).open, "held open");
    check(timeline.state_at(51_600).ipv == 5, "held internal priority");
    check(!timeline.state_at(67_500).open, "resumed in the closed entry");
    check(timeline.state_at(68_000).open, "resumed on the old boundaries");
    ct_stream_gate_timeline::lookup_epoch = 0;
    check(timeline.state_at(10_200).open, "before the step");
    doubts = ct_stream_gate_timeline::doubts;
    check(!timeline.state_at(9_500).open, "own state before the step");
    check(ct_stream_gate_timeline::doubts == doubts + 1, "a lookup across the step is in doubt");

    // back again, held closed, and a second step before the resume keeps that state
    timeline.time_step(2, 20_500, 67_900);
    ct_stream_gate_timeline::lookup_epoch = 2;
    check(!timeline.state_at(20_600).open && !timeline.state_at(36_499).open, "held closed");
    check(timeline.state_at(36_500).open && !timeline.state_at(37_000).open, "resumed after back");
    timeline.time_step(3, 30_000, 25_000);
    ct_stream_gate_timeline::lookup_epoch = 3;
    check(!timeline.state_at(45_999).open, "first held state kept");
    check(timeline.state_at(46_000).open, "resumed from the second step");
    ct_stream_gate_timeline::lookup_epoch = 1;
    check(timeline.state_at(51_600).open, "earlier epoch kept");

    // a backward step before the start of the list continues its boundaries below it
    timeline = new();
    timeline.commit(first, 100_000, 0);
    timeline.time_step(4, 60_000, 100_500);
    ct_stream_gate_timeline::lookup_epoch = 4;
    check(timeline.state_at(76_000).open && !timeline.state_at(77_100).open, "below the start");
    ct_stream_gate_timeline::lookup_epoch = -1;
  endtask

  initial begin
    failures = 0;
    checks = 0;
    vector_recovery();
    match_recovery();
    latent_error();
    meter();
    gate();
    integration();
    if (failures == 0) $display("PASS ct_model_tsn_selftest: %0d checks", checks);
    else $display("FAIL ct_model_tsn_selftest: %0d of %0d checks", failures, checks);
    $finish;
  end

endmodule
