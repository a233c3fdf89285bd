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

  function automatic rcvy_params_t rcvy_params(bit vector, int unsigned history);
    rcvy_params_t params;
    params = '{default: 0};
    params.vector = vector;
    params.history_length = history;
    params.reset_timeout_ns = 1_000_000;
    params.paths = 2;
    params.latent_difference = 2;
    return params;
  endfunction

  task automatic vector_recovery();
    ct_rcvy_state state;
    state = new(rcvy_params(1, 4));
    check(state.frame(1, 10, 0), "first frame taken by TakeAny");
    check(!state.frame(1, 10, 10), "duplicate discarded");
    check(state.frame(1, 12, 20), "gap of two passes");
    check(state.counts.out_of_order == 1, "gap counted out of order");
    check(state.frame(1, 11, 30), "late frame in the history passes");
    check(!state.frame(1, 11, 40), "late duplicate discarded");
    check(!state.frame(1, 8, 50), "difference -4 is rogue at history 4");
    check(state.counts.rogue == 1, "rogue counted");
    check(state.frame(1, 9, 60), "difference -3 is inside the history");
    check(!state.frame(1, 16, 70), "difference +4 is rogue at history 4");
    check(state.frame(1, 15, 80), "difference +3 passes");
    check(state.counts.passed == 5 && state.counts.discarded == 4,
          $sformatf("passed %0d discarded %0d", state.counts.passed, state.counts.discarded));

    // rollover: 65534, 65535, 0, 1 and a late 65535
    state = new(rcvy_params(1, 8));
    check(state.frame(1, 16'hfffe, 0), "rollover first");
    check(state.frame(1, 16'hffff, 1), "rollover 65535");
    check(state.frame(1, 16'h0000, 2), "rollover 0");
    check(!state.frame(1, 16'hffff, 3), "65535 again after the wrap");
    check(state.frame(1, 16'h0001, 4), "rollover 1");
    check(state.counts.out_of_order == 0, "no reorder across the wrap");

    // reset timeout then a wrapped number is taken by TakeAny
    check(!state.timed_out(4 + 999_999), "timeout not yet");
    check(state.timed_out(4 + 1_000_000), "timeout reached");
    state.timeout();
    check(state.frame(1, 16'hffff, 2_000_000), "after the timeout TakeAny takes 65535");
    check(state.counts.resets == 1, "reset counted");
  endtask

  task automatic match_recovery();
    ct_rcvy_state state;
    state = new(rcvy_params(0, 1));
    check(state.frame(1, 100, 0), "match first");
    check(!state.frame(1, 100, 1), "match duplicate");
    check(state.frame(1, 102, 2), "match gap");
    check(state.frame(1, 101, 3), "match older number passes");
    check(state.counts.out_of_order == 2, "match out of order twice");
    check(state.frame(1, 100, 4), "match only discards a difference of zero");
  endtask

  task automatic latent_error();
    ct_rcvy_state state;
    state = new(rcvy_params(1, 4));
    state.latent_reset();
    for (int i = 0; i < 10; i++) begin
      void'(state.frame(1, 16'(i), 10 * i));
      void'(state.frame(1, 16'(i), 10 * i + 5));
    end
    check(!state.latent_error(), "two healthy paths");
    for (int i = 10; i < 13; i++) void'(state.frame(1, 16'(i), 10 * i));
    check(state.latent_error(), "one path silent for three frames");
    state.latent_reset();
    check(!state.latent_error(), "latent reset takes a new base");
  endtask

  task automatic meter();
    ct_meter_state state;
    meter_params_t params;
    params = '{default: 0};
    params.cir = 8_000_000;
    params.cbs = 1000;
    params.eir = 8_000_000;
    params.ebs = 500;
    state = new(params);
    check(state.offer(0, 1000, 0) == COLOR_GREEN, "full committed bucket");
    check(state.offer(1000, 1, 0) == COLOR_GREEN, "one byte refilled in 1 us");
    check(state.offer(2000, 2, 0) == COLOR_YELLOW, "one byte short of green");
    check(state.offer(2000, 499, 0) == COLOR_RED, "one byte short of yellow");
    check(state.offer(2000, 498, 0) == COLOR_YELLOW, "exact excess");

    // color aware: a DEI frame never takes green
    params.color_aware = 1;
    state = new(params);
    check(state.offer(0, 100, 1) == COLOR_YELLOW, "aware DEI frame is yellow");
    check(state.offer(0, 100, 0) == COLOR_GREEN, "aware green frame");

    // coupling moves the committed overflow into the excess bucket
    params.color_aware = 0;
    params.eir = 0;
    params.coupling = 1;
    state = new(params);
    check(state.offer(0, 1000, 0) == COLOR_GREEN, "coupled: committed emptied");
    check(state.offer(0, 500, 0) == COLOR_YELLOW, "coupled: excess emptied");
    check(state.offer(1_500_000, 1000, 0) == COLOR_GREEN, "coupled: committed refilled");
    check(state.offer(1_500_000, 500, 0) == COLOR_YELLOW, "coupled: 500 bytes of overflow");
    params.coupling = 0;
    state = new(params);
    void'(state.offer(0, 1000, 0));
    void'(state.offer(0, 500, 0));
    check(state.offer(1_500_000, 1000, 0) == COLOR_GREEN, "uncoupled: committed refilled");
    check(state.offer(1_500_000, 500, 0) == COLOR_RED, "uncoupled: excess stays empty");

    // mark all red
    params.mark_all_red_en = 1;
    state = new(params);
    check(state.offer(0, 2000, 0) == COLOR_RED, "too long for both buckets");
    check(state.offer(0, 10, 0) == COLOR_RED, "every later frame red");
  endtask

  task automatic gate();
    ct_gate_timeline timeline;
    ct_gate_list first;
    ct_gate_list second;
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
    check(timeline.state_at(0).open, "open before any list");
    timeline.commit(first, 0, 0);
    check(timeline.state_at(999).open && timeline.state_at(999).ipv == 5, "first entry");
    check(!timeline.state_at(1000).open, "second entry from its first nanosecond");
    check(timeline.state_at(2000).open, "next cycle");

    // stretched: the cycle from 2000 runs on closed up to 4300
    timeline.commit(second, 4300, 0);
    check(!timeline.state_at(4100).open, "stretched cycle holds its last state");
    check(!timeline.state_at(4300).open && timeline.state_at(4600).open, "new list from 4300");
    check(timeline.edge_distance(4290) == 10, "edge distance");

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
  endtask

  initial begin
    failures = 0;
    checks = 0;
    vector_recovery();
    match_recovery();
    latent_error();
    meter();
    gate();
    if (failures == 0) $display("PASS ct_model_tsn_selftest: %0d checks", checks);
    else $display("FAIL ct_model_tsn_selftest: %0d of %0d checks", failures, checks);
    $finish;
  end

endmodule
