module ct_model_sched_selftest;
  import ct_pkg::*;
  import ct_model_pkg::*;

  localparam int unsigned PORT_FAST = 0;
  localparam int unsigned PORT_SLOW = 2;
  localparam longint EFFECTIVE = 10_000;

  // some outputs of the model calls are not needed by every check
  /* verilator lint_off UNUSEDSIGNAL */

  ct_sched_model sched;
  int failures;
  int checks;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic void check_gates(int port, longint t, logic [NUM_TC-1:0] expected);
    gate_segment_t s;
    s = sched.segment(port, t);
    check(s.gates == expected && !s.uncertain, $sformatf(
          "port %0d gates at %0d: %02x, expected %02x", port, t, s.gates, expected));
  endfunction

  function automatic longint close_at(int port, int tc, longint t);
    return ct_sched_model::close_time(sched.line[port], tc, t);
  endfunction

  function automatic bit start_ok(int port, int tc, int length, longint t);
    string why;
    return sched.may_start(port, tc, length, t, t, 0, why);
  endfunction

  // three entries in a 1 us cycle, the middle one holding the preemptable stream
  function automatic ct_gcl first_list(longint extension);
    ct_gcl list;
    list = new(1000, extension);
    list.add(GCL_SET_AND_RELEASE, 8'h01, 300);
    list.add(GCL_SET_AND_HOLD, 8'h80, 200);
    list.add(GCL_SET_AND_RELEASE, 8'hff, 500);
    return list;
  endfunction

  function automatic ct_gcl second_list();
    ct_gcl list;
    list = new(2000, 0);
    list.add(GCL_SET_AND_HOLD, 8'h40, 700);
    list.add(GCL_SET_GATES, 8'h3f, 1300);
    return list;
  endfunction

  task automatic basic_list();
    bit stretched;
    ct_gcl list;
    sched = new();
    check_gates(PORT_FAST, 5_000, 8'hff);
    check(sched.commit(PORT_FAST, first_list(0), EFFECTIVE, 1_000, stretched), "no doubt");
    check(!stretched, "first list replaces no list");
    check_gates(PORT_FAST, EFFECTIVE - 1, 8'hff);
    check_gates(PORT_FAST, EFFECTIVE, 8'h01);
    check_gates(PORT_FAST, EFFECTIVE + 299, 8'h01);
    check_gates(PORT_FAST, EFFECTIVE + 300, 8'h80);
    check_gates(PORT_FAST, EFFECTIVE + 499, 8'h80);
    check_gates(PORT_FAST, EFFECTIVE + 500, 8'hff);
    check_gates(PORT_FAST, EFFECTIVE + 999, 8'hff);
    check_gates(PORT_FAST, EFFECTIVE + 1000, 8'h01);
    check_gates(PORT_FAST, EFFECTIVE + 7350, 8'h80);
    check_gates(PORT_SLOW, EFFECTIVE + 300, 8'hff);
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 299) == 0, "hold before the hold entry");
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 300) == 1, "hold in the hold entry");
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 500) == 0, "release");
    check(sched.open_since(PORT_FAST, 7, EFFECTIVE + 2350, 5000) == EFFECTIVE + 2300,
          "class 7 opening");
    check(sched.open_since(PORT_FAST, 7, EFFECTIVE + 2100, 5000) == SCHED_NEVER_NS,
          "class 7 closed");
    check(sched.open_since(PORT_FAST, 7, EFFECTIVE - 10, 5000) == -1, "open before the list");

    // hold rises by the hold advance and falls by the release advance
    sched.hold_adv_ns[PORT_FAST] = 100;
    sched.rel_adv_ns[PORT_FAST]  = 40;
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 199) == 0, "hold not yet advanced");
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 200) == 1, "advanced hold");
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 459) == 1, "release not yet advanced");
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 460) == 0, "advanced release");

    // with the release advance the larger one, a hold shorter than the difference never shows
    sched.hold_adv_ns[PORT_FAST] = 10;
    sched.rel_adv_ns[PORT_FAST]  = 250;
    for (longint t = EFFECTIVE; t < EFFECTIVE + 1000; t += 10) begin
      check(sched.hold_expected(PORT_FAST, t) == 0, $sformatf("short hold at %0d", t));
    end

    // set-gate-states keeps the hold of the previous segment, and a list starts released
    sched = new();
    list = new(1000, 0);
    list.add(GCL_SET_GATES, 8'h0f, 400);
    list.add(GCL_SET_AND_HOLD, 8'hf0, 300);
    list.add(GCL_SET_GATES, 8'h0f, 300);
    void'(sched.commit(PORT_FAST, list, EFFECTIVE, 1_000, stretched));
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 100) == 0, "first segment released");
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 800) == 1, "hold kept by set-gate-states");
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 1100) == 1, "hold carried into the next cycle");

    // entries past the cycle end form no segment, and the last entry runs to the cycle end
    list = new(500, 0);
    list.add(GCL_SET_GATES, 8'h01, 100);
    list.add(GCL_SET_GATES, 8'h02, 600);
    list.add(GCL_SET_GATES, 8'h04, 100);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE, 1_000, stretched));
    check_gates(PORT_SLOW, EFFECTIVE + 499, 8'h02);
    check_gates(PORT_SLOW, EFFECTIVE + 500, 8'h01);
    list = new(500, 0);
    list.add(GCL_SET_GATES, 8'h01, 100);
    list.add(GCL_SET_GATES, 8'h02, 0);
    list.add(GCL_SET_GATES, 8'h04, 100);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE + 100_000, 1_000, stretched));
    check_gates(PORT_SLOW, EFFECTIVE + 100_100, 8'h04);
    check_gates(PORT_SLOW, EFFECTIVE + 100_499, 8'h04);
  endtask

  // The new list lands 150 ns after an old boundary. A 200 ns extension stretches the previous
  // cycle and a 100 ns extension cuts the cycle in progress. The stretch is decided at the start
  // of the seventh segment before the previous cycle, here 2,500 ns before it.
  task automatic stretch_and_cut();
    bit stretched;
    longint change;
    change = EFFECTIVE + 5_150;
    sched  = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    check(sched.commit(PORT_FAST, second_list(), change, 11_000, stretched), "stretch");
    check(stretched, "stretched");
    check_gates(PORT_FAST, EFFECTIVE + 4_999, 8'hff);
    check_gates(PORT_FAST, EFFECTIVE + 5_000, 8'hff);
    check_gates(PORT_FAST, change - 1, 8'hff);
    check_gates(PORT_FAST, change, 8'h40);
    check_gates(PORT_FAST, change + 700, 8'h3f);
    check_gates(PORT_FAST, change + 2_000, 8'h40);
    check(sched.hold_expected(PORT_FAST, change) == 1, "hold from the first new entry");
    check(sched.hold_expected(PORT_FAST, change + 800) == 1, "hold kept in the new list");

    sched = new();
    void'(sched.commit(PORT_FAST, first_list(100), EFFECTIVE, 1_000, stretched));
    check(sched.commit(PORT_FAST, second_list(), change, 11_000, stretched), "cut");
    check(!stretched, "cut, not stretched");
    check_gates(PORT_FAST, EFFECTIVE + 5_000, 8'h01);
    check_gates(PORT_FAST, change - 1, 8'h01);
    check_gates(PORT_FAST, change, 8'h40);

    // known after the decision point of the previous cycle: cut although the extension allows
    sched = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    check(sched.commit(PORT_FAST, second_list(), change, EFFECTIVE + 3_000, stretched),
          "late arm");
    check(!stretched, "late arm cuts");
    check_gates(PORT_FAST, EFFECTIVE + 5_000, 8'h01);

    sched = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    check(!sched.commit(PORT_FAST, second_list(), change, EFFECTIVE + 1_450, stretched),
          "known at the decision point is in doubt");

    // four 4,000 ns entries in a 10,000 ns cycle: entry 2 reaches the nominal end, so it is
    // stretched to the effective time and entry 3 never forms a segment
    sched = new();
    begin
      ct_gcl list;
      list = new(10_000, 3_000);
      list.add(GCL_SET_GATES, 8'h01, 4_000);
      list.add(GCL_SET_GATES, 8'h02, 4_000);
      list.add(GCL_SET_AND_HOLD, 8'h04, 4_000);
      list.add(GCL_SET_AND_RELEASE, 8'h08, 4_000);
      void'(sched.commit(PORT_FAST, list, EFFECTIVE, 1_000, stretched));
    end
    sched.flipped();
    check(sched.commit(PORT_FAST, second_list(), EFFECTIVE + 23_000, 1_500, stretched),
          "stretch past the nominal end");
    check(stretched, "stretched by 3,000 ns");
    check_gates(PORT_FAST, EFFECTIVE + 9_999, 8'h04);
    check_gates(PORT_FAST, EFFECTIVE + 10_000, 8'h01);
    check_gates(PORT_FAST, EFFECTIVE + 18_000, 8'h04);
    check_gates(PORT_FAST, EFFECTIVE + 22_999, 8'h04);
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 22_000) == 1, "no release from entry 3");
    check_gates(PORT_FAST, EFFECTIVE + 23_000, 8'h40);

    sched = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    check(sched.commit(PORT_FAST, second_list(), change, EFFECTIVE + 1_300, stretched),
          "known just before the decision point");
    check(stretched, "stretched when known in time");

    // a list check that may end anywhere from 700 ns before the known time
    sched = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    check(!sched.commit(PORT_FAST, second_list(), change, EFFECTIVE + 2_000, stretched, 700),
          "early knowledge reaches the decision point");
    sched = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    check(sched.commit(PORT_FAST, second_list(), change, EFFECTIVE + 2_500, stretched, 700),
          "early knowledge after the decision point");
    check(!stretched, "cut when known late");
  endtask

  task automatic guard_band();
    ct_gcl list;
    bit stretched;
    string why;
    sched = new();

    // DR-1: a class open in every 5 us entry has no close
    list  = new(100_000, 0);
    for (int i = 0; i < 20; i++) list.add(GCL_SET_GATES, (i % 2 != 0) ? 8'h03 : 8'h01, 5_000);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE, 1_000, stretched));
    check(start_ok(PORT_SLOW, 0, 1514, EFFECTIVE + 2_000), "long frame in a long open run");
    check(start_ok(PORT_SLOW, 0, 2000, EFFECTIVE + 2_000), "oversized frame early in the run");
    check(start_ok(PORT_SLOW, 0, 2000, EFFECTIVE + 99_000), "oversized frame at the cycle end");
    check(close_at(PORT_SLOW, 0, EFFECTIVE + 9_000) == EFFECTIVE + 9_000 + CLOSE_LIMIT_NS,
          "no close saturates");
    check(!start_ok(PORT_SLOW, 1, 64, EFFECTIVE + 2_000), "class 1 closed");

    // class 1 open for 5 us: 16 ns margin plus 8 ns a byte for the frame and 24 more bytes
    check(start_ok(PORT_SLOW, 1, 599, EFFECTIVE + 5_000), "exact fit");
    check(!start_ok(PORT_SLOW, 1, 600, EFFECTIVE + 5_000), "one byte over");
    check(start_ok(PORT_SLOW, 1, 20, EFFECTIVE + 9_000), "short frame padded");
    check(start_ok(PORT_SLOW, 1, 20, EFFECTIVE + 9_312), "padded frame fits");
    check(!start_ok(PORT_SLOW, 1, 20, EFFECTIVE + 9_313), "padded frame over");
    check(ct_wire::frame_ns(100, SPEED_10G) == 100, "10G wire time");
    check(ct_wire::frame_ns(101, SPEED_10G) == 100, "10G wire time rounds up");
    check(ct_wire::frame_ns(102, SPEED_10G) == 101, "10G wire time rounds up once");

    // a pending commit closes class 0 at its effective time once known
    list = new(10_000, 0);
    list.add(GCL_SET_GATES, 8'h80, 10_000);
    void'(sched.commit(PORT_SLOW, list, 200_000, 196_000, stretched));
    check(sched.may_start(PORT_SLOW, 0, 1400, 195_000, 195_000, 0, why), "commit not yet known");
    check(!sched.may_start(PORT_SLOW, 0, 1400, 196_500, 196_500, 0, why),
          "pending commit closes class 0");
    check(sched.may_start(PORT_SLOW, 0, 1400, 196_500, 196_500, 1_000, why),
          "either view within the slack");
    check(!sched.may_start(PORT_SLOW, 7, 64, 199_900, 199_900, 0, why), "class 7 not yet open");
    check(sched.may_start(PORT_SLOW, 7, 1400, 200_100, 200_100, 0, why), "class 7 in the new list");
    check(close_at(PORT_SLOW, 0, 196_500) == 200_000, "effective time closes class 0");
    check(close_at(PORT_SLOW, 7, 200_100) == 200_100 + CLOSE_LIMIT_NS,
          "class 7 open in the whole new list");

    // a list check may end 1.5 us before the commit is known, and the joined run then counts
    sched = new();
    list = new(10_000, 0);
    list.add(GCL_SET_GATES, 8'h02, 5_000);
    list.add(GCL_SET_GATES, 8'h01, 5_000);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE, 1_000, stretched));
    sched.flipped();
    list = new(10_000, 0);
    list.add(GCL_SET_GATES, 8'h02, 5_000);
    list.add(GCL_SET_GATES, 8'h01, 5_000);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE + 34_000, EFFECTIVE + 33_000, stretched, 1_500));
    check(sched.may_start(PORT_SLOW, 1, 500, EFFECTIVE + 31_800, EFFECTIVE + 31_800, 0, why),
          "joined run inside the check");
    check(!sched.may_start(PORT_SLOW, 1, 500, EFFECTIVE + 31_000, EFFECTIVE + 31_000, 0, why),
          "old run before the check");

    // a frame longer than the longest window never starts, even where the close allows it
    sched = new();
    list = new(10_000, 0);
    list.add(GCL_SET_GATES, 8'h01, 5_000);
    list.add(GCL_SET_GATES, 8'h02, 5_000);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE, 1_000, stretched));
    sched.flipped();
    list = new(10_000, 0);
    list.add(GCL_SET_GATES, 8'h02, 3_000);
    list.add(GCL_SET_GATES, 8'h01, 7_000);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE + 40_000, EFFECTIVE + 20_000, stretched));
    check(close_at(PORT_SLOW, 1, EFFECTIVE + 35_000) == EFFECTIVE + 43_000, "joined run of 8 us");
    check(start_ok(PORT_SLOW, 1, 500, EFFECTIVE + 35_000), "500 bytes fit the old 5 us window");
    check(!start_ok(PORT_SLOW, 1, 600, EFFECTIVE + 35_000),
          "600 bytes fit the joined run but not the old longest window");
    check(start_ok(PORT_SLOW, 0, 800, EFFECTIVE + 63_000), "800 bytes fit the new 7 us window");
  endtask

  // Runs of 128 ns segments, across the cycle wrap and across a commit into the new list's
  // first segments. Every close is taken from the lists by hand.
  task automatic exact_close();
    ct_gcl list;
    ct_gcl next;
    bit stretched;
    longint cycle_start;
    sched = new();

    // class 2 open in entries 20 to 31 and 0 to 9 of 32, class 0 everywhere, class 5 alternating
    list = new(32 * 128, 0);
    for (int i = 0; i < 32; i++) begin
      list.add(GCL_SET_GATES, {2'b00, i[0], 2'b00, (i >= 20 || i < 10) ? 1'b1 : 1'b0, 2'b01}, 128);
    end
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE, 1_000, stretched));
    sched.flipped();
    cycle_start = EFFECTIVE + 3 * 4096;
    check(close_at(PORT_SLOW, 2, cycle_start + 20 * 128) == cycle_start + 4096 + 10 * 128,
          "run of 22 segments across the wrap");
    check(close_at(PORT_SLOW, 2, cycle_start + 4096 + 9 * 128 + 127) == cycle_start + 4096 + 1280,
          "last segment of the run");
    check(close_at(PORT_SLOW, 2, cycle_start + 10 * 128) == -1, "closed between runs");
    check(close_at(PORT_SLOW, 5, cycle_start + 128) == cycle_start + 256, "single segment");
    check(close_at(PORT_SLOW, 0, cycle_start) == cycle_start + CLOSE_LIMIT_NS, "open everywhere");
    check(ct_wire::frame_ns(300, SPEED_1G) + 16 == 2_608, "wire time of 300 bytes");
    check(start_ok(PORT_SLOW, 2, 300, cycle_start + 4096 + 10 * 128 - 2_608),
          "frame that ends at the close");
    check(!start_ok(PORT_SLOW, 2, 300, cycle_start + 4096 + 10 * 128 - 2_607),
          "frame 1 ns too late");

    // a new list that keeps class 2 open for three segments and opens class 5 at once
    next = new(2_000, 0);
    next.add(GCL_SET_GATES, 8'h25, 128);
    next.add(GCL_SET_GATES, 8'h05, 128);
    next.add(GCL_SET_GATES, 8'h05, 256);
    next.add(GCL_SET_GATES, 8'h01, 1_488);
    void'(sched.commit(PORT_SLOW, next, cycle_start + 4096 + 2 * 128, cycle_start, stretched));
    check(close_at(PORT_SLOW, 2, cycle_start + 4096 - 300) == cycle_start + 4096 + 256 + 512,
          "run joined into the new list");
    check(close_at(PORT_SLOW, 0, cycle_start + 4096 + 100) == cycle_start + 4096 + 100 +
          CLOSE_LIMIT_NS, "class open on both sides of the effective time");
    check(close_at(PORT_SLOW, 5, cycle_start + 4096 + 128 + 10) == cycle_start + 4096 + 256 + 128,
          "class 5 open across the effective time for one new segment");
    check(close_at(PORT_SLOW, 7, cycle_start + 4096) == -1, "class 7 closed");
    check(close_at(PORT_SLOW, 5, cycle_start + 4096 + 10) == -1,
          "class 5 closed in the entry before");

    // a run longer than the limit that closes still saturates
    list = new(400_000, 0);
    list.add(GCL_SET_GATES, 8'h01, 300_000);
    list.add(GCL_SET_GATES, 8'h02, 100_000);
    void'(sched.commit(PORT_FAST, list, EFFECTIVE, 1_000, stretched));
    check(close_at(PORT_FAST, 0, EFFECTIVE + 10_000) == EFFECTIVE + 10_000 + CLOSE_LIMIT_NS,
          "long run saturates");
    check(close_at(PORT_FAST, 0, EFFECTIVE + 40_000) == EFFECTIVE + 300_000,
          "long run within the limit");
  endtask

  // A forward step seen in the hold entry, then a backward one seen in the last entry. Each holds
  // the state of the cycle before for 4,096 ns and resumes in phase at the entry in force.
  task automatic time_step();
    bit stretched;
    gate_segment_t s;
    longint step;
    longint resume;
    sched = new();
    void'(sched.commit(PORT_FAST, first_list(0), EFFECTIVE, 1_000, stretched));
    sched.flipped();
    step = EFFECTIVE + 900_250;
    resume = step + GCL_RESUME_NS;
    sched.time_step(100, step, EFFECTIVE + 50_350, EFFECTIVE + 50_347);
    check(sched.epoch_at(99) == 0 && sched.epoch_at(100) == 1, "epoch of the step cycle");
    check_gates(PORT_FAST, step, 8'h80);
    check_gates(PORT_FAST, resume - 1, 8'h80);
    check(sched.hold_expected(PORT_FAST, step + 500) == 1, "hold kept");
    s = sched.segment(PORT_FAST, resume);
    check(s.start_ns == resume && s.end_ns == EFFECTIVE + 904_500 && s.gates == 8'h80,
          $sformatf("resumed inside the hold entry: %0d to %0d", s.start_ns, s.end_ns));
    check(s.hold, "hold entry after the resume");
    check_gates(PORT_FAST, EFFECTIVE + 904_500, 8'hff);
    check_gates(PORT_FAST, EFFECTIVE + 905_000, 8'h01);
    check(sched.hold_expected(PORT_FAST, EFFECTIVE + 904_600) == 0, "released after the resume");
    check_gates(PORT_SLOW, step + 100, 8'hff);
    check(sched.segment(PORT_FAST, EFFECTIVE + 50_100, 0).gates == 8'h01, "first epoch kept");

    // back to before the forward step, held open in what is the first entry
    step = EFFECTIVE + 20_120;
    resume = step + GCL_RESUME_NS;
    sched.time_step(200, step, EFFECTIVE + 905_600, EFFECTIVE + 905_597);
    check(sched.epoch_at(150) == 1 && sched.epoch_at(250) == 2, "epoch of the second step");
    check_gates(PORT_FAST, step + 10, 8'hff);
    check(sched.hold_expected(PORT_FAST, step + 10) == 0, "released state held");
    check_gates(PORT_FAST, resume, 8'h01);
    check_gates(PORT_FAST, EFFECTIVE + 24_300, 8'h80);
    check(sched.segment(PORT_FAST, EFFECTIVE + 904_600, 1).gates == 8'hff, "second epoch kept");

    // a commit pending across a step is not predicted
    void'(sched.commit(PORT_FAST, second_list(), EFFECTIVE + 40_000, EFFECTIVE + 21_000,
                       stretched));
    sched.time_step(300, EFFECTIVE + 30_000, EFFECTIVE + 30_000, EFFECTIVE + 30_000);
    s = sched.segment(PORT_FAST, EFFECTIVE + 31_000);
    check(s.uncertain, "step with a commit pending");
  endtask

  // A cut commit cancelled puts the old list back. A stretched cycle cancelled past its normal
  // end holds its last state and resumes the old list in phase.
  task automatic cancel();
    bit stretched;
    longint change;
    change = EFFECTIVE + 5_150;
    sched = new();
    void'(sched.commit(PORT_FAST, first_list(0), EFFECTIVE, 1_000, stretched));
    sched.flipped();
    void'(sched.commit(PORT_FAST, second_list(), change, 1_000, stretched));
    check_gates(PORT_FAST, change, 8'h40);
    sched.cancel(change - 600, change - 603, change - 606);
    check_gates(PORT_FAST, change, 8'h01);
    check_gates(PORT_FAST, change + 200, 8'h80);
    check_gates(PORT_FAST, change + 900, 8'h01);
    check(sched.hold_expected(PORT_FAST, change + 200) == 1, "old hold entry");

    sched = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    sched.flipped();
    void'(sched.commit(PORT_FAST, second_list(), change, 1_000, stretched));
    check(stretched, "stretched before the cancel");
    sched.cancel(change - 300, change - 303, change - 306);
    check_gates(PORT_FAST, change - 100, 8'h01);

    sched = new();
    void'(sched.commit(PORT_FAST, first_list(200), EFFECTIVE, 1_000, stretched));
    sched.flipped();
    void'(sched.commit(PORT_FAST, second_list(), change, 1_000, stretched));
    sched.cancel(change - 50, change - 53, change - 56);
    check_gates(PORT_FAST, change, 8'hff);
    check_gates(PORT_FAST, change - 50 + GCL_RESUME_NS - 1, 8'hff);
    check_gates(PORT_FAST, change - 50 + GCL_RESUME_NS, 8'h01);
    check_gates(PORT_FAST, EFFECTIVE + 9_400, 8'h80);
  endtask

  // longest open run of a class in one cycle, across the cycle wrap
  task automatic longest_window();
    ct_gcl list;
    list = new(100_000, 0);
    list.add(GCL_SET_GATES, 8'h21, 5_000);
    list.add(GCL_SET_GATES, 8'h01, 0);
    list.add(GCL_SET_GATES, 8'h03, 5_000);
    list.add(GCL_SET_GATES, 8'h01, 5_000);
    list.add(GCL_SET_GATES, 8'h01, 5_000);
    list.add(GCL_SET_GATES, 8'h01, 5_000);
    list.add(GCL_SET_GATES, 8'h20, 70_000);
    check(ct_window::longest_ns(list, 0) == 25_000, "five segments, empty entry skipped");
    check(ct_window::longest_ns(list, 1) == 5_000, "one segment");
    check(ct_window::longest_ns(list, 5) == 80_000, "run across the cycle wrap");
    check(ct_window::longest_ns(list, 7) == 0, "class never opened");
    check(!ct_window::never_fits(list, 7, 1518, SPEED_1G), "a class never opened keeps frames");
    check(!ct_window::never_fits(list, 1, 599, SPEED_1G), "599 bytes fit 5 us at 1G");
    check(ct_window::never_fits(list, 1, 600, SPEED_1G), "600 bytes fit no 5 us window at 1G");
    check(!ct_window::never_fits(list, 0, 1518, SPEED_1G), "1,518 bytes fit 25 us");
    check(ct_window::never_fits(list, 0, 1518, SPEED_100M), "1,518 bytes at 100M miss 25 us");

    // the last entry runs to the cycle end, and an entry past the end forms no segment
    list = new(10_000, 0);
    list.add(GCL_SET_GATES, 8'h02, 4_000);
    list.add(GCL_SET_GATES, 8'h01, 2_000);
    list.add(GCL_SET_GATES, 8'h02, 8_000);
    list.add(GCL_SET_GATES, 8'h01, 3_000);
    check(ct_window::longest_ns(list, 0) == 2_000, "entry cut at the cycle end");
    check(ct_window::longest_ns(list, 1) == 8_000, "cut entry joins the next cycle");

    // eight 1 us entries of a 16 us cycle, four on each side of the wrap
    list = new(16_000, 0);
    for (int i = 0; i < 16; i++) begin
      list.add(GCL_SET_GATES, {i[0], 3'b000, (i < 4 || i >= 12) ? 1'b1 : 1'b0, 3'b001}, 1_000);
    end
    check(ct_window::longest_ns(list, 3) == 8_000, "eight segments across the wrap");
    check(ct_window::longest_ns(list, 7) == 1_000, "alternating class");
    check(!ct_window::never_fits(list, 3, 900, SPEED_1G), "900 bytes fit eight segments");
    check(!ct_window::never_fits(list, 3, 974, SPEED_1G), "974 bytes fit exactly");
    check(ct_window::never_fits(list, 3, 975, SPEED_1G), "975 bytes miss by 8 ns");
    check(ct_window::never_fits(list, 3, 1200, SPEED_1G), "1,200 bytes fit no run");

    // a class open in every segment never discards
    check(ct_window::longest_ns(list, 0) == SCHED_NEVER_NS, "open in every segment");
    check(!ct_window::never_fits(list, 0, 1518, SPEED_100M), "nothing discarded when always open");
    list = new(3_000, 0);
    list.add(GCL_SET_GATES, 8'h01, 3_000);
    check(ct_window::longest_ns(list, 0) == SCHED_NEVER_NS, "one segment open");
    list = new(0, 0);
    list.add(GCL_SET_GATES, 8'h00, 3_000);
    check(ct_window::longest_ns(list, 0) == 0 && !ct_window::never_fits(list, 0, 1518, SPEED_1G),
          "no list in force");
  endtask

  // segments of at least 128 ns and at most twelve empty entries in a row
  task automatic list_check();
    ct_gcl list;
    list = new(1_000, 0);
    list.add(GCL_SET_GATES, 8'h01, 128);
    list.add(GCL_SET_GATES, 8'h02, 872);
    check(!ct_window::refused(list), "128 ns segment accepted");
    list.entry[0].interval = 127;
    check(ct_window::refused(list), "127 ns segment refused");

    // the last entry is cut at the cycle end, and an entry past it forms no segment
    list = new(1_000, 0);
    list.add(GCL_SET_GATES, 8'h01, 900);
    list.add(GCL_SET_GATES, 8'h02, 5_000);
    check(ct_window::refused(list), "last segment cut to 100 ns");
    list = new(1_000, 0);
    list.add(GCL_SET_GATES, 8'h01, 872);
    list.add(GCL_SET_GATES, 8'h02, 128);
    list.add(GCL_SET_GATES, 8'h04, 500);
    check(!ct_window::refused(list), "entry past the cycle end");
    list = new(100, 0);
    list.add(GCL_SET_GATES, 8'h01, 100);
    check(ct_window::refused(list), "cycle shorter than a segment");
    list = new(0, 0);
    list.add(GCL_SET_GATES, 8'h01, 1);
    check(!ct_window::refused(list), "a list that does not run");

    list = new(2_000, 0);
    list.add(GCL_SET_GATES, 8'h01, 1_000);
    for (int i = 0; i < 12; i++) list.add(GCL_SET_GATES, 8'h02, 0);
    list.add(GCL_SET_GATES, 8'h04, 1_000);
    check(!ct_window::refused(list), "twelve empty entries in a row");
    list.entry.insert(1, list.entry[1]);
    check(ct_window::refused(list), "thirteen empty entries in a row");
  endtask

  // hold and release advances reach across more than four 128 ns segments
  task automatic hold_short_segments();
    ct_gcl list;
    bit stretched;
    longint cycle_start;
    sched = new();
    list = new(16 * 128, 0);
    list.add(GCL_SET_AND_RELEASE, 8'h01, 128);
    for (int i = 0; i < 6; i++) list.add(GCL_SET_GATES, 8'h02, 128);
    list.add(GCL_SET_AND_HOLD, 8'h80, 128);
    for (int i = 0; i < 6; i++) list.add(GCL_SET_GATES, 8'h81, 128);
    list.add(GCL_SET_AND_RELEASE, 8'h01, 256);
    void'(sched.commit(PORT_SLOW, list, EFFECTIVE, 1_000, stretched));
    sched.flipped();
    cycle_start = EFFECTIVE + 2 * 16 * 128;
    sched.hold_adv_ns[PORT_SLOW] = 600;
    sched.rel_adv_ns[PORT_SLOW] = 520;

    // hold entry at 896, release entry at 1,792
    check(sched.hold_expected(PORT_SLOW, cycle_start + 295) == 0, "hold not yet advanced");
    check(sched.hold_expected(PORT_SLOW, cycle_start + 296) == 1, "hold 600 ns ahead");
    check(sched.hold_expected(PORT_SLOW, cycle_start + 1_191) == 1, "held by the hold advance");
    check(sched.hold_expected(PORT_SLOW, cycle_start + 1_271) == 1, "held by both advances");
    check(sched.hold_expected(PORT_SLOW, cycle_start + 1_272) == 0, "released 520 ns ahead");

    // with the release advance the larger one, both must see the hold
    sched.hold_adv_ns[PORT_SLOW] = 200;
    sched.rel_adv_ns[PORT_SLOW] = 600;
    check(sched.hold_expected(PORT_SLOW, cycle_start + 695) == 0, "hold waits for the later one");
    check(sched.hold_expected(PORT_SLOW, cycle_start + 696) == 1, "hold 200 ns ahead");
    check(sched.hold_expected(PORT_SLOW, cycle_start + 1_191) == 1, "hold kept");
    check(sched.hold_expected(PORT_SLOW, cycle_start + 1_192) == 0, "released 600 ns ahead");
  endtask

  // steps a shaper over the 25 ns pattern of eight cycles until its credit is zero or more
  function automatic longint ns_to_credit(ct_cbs_shaper shaper, bit open, longint limit_ns);
    longint t;
    int step;
    t = 0;
    step = 0;
    while (shaper.credit < 0 && t < limit_ns) begin
      longint delta;
      delta = (step % 8 == 7) ? 4 : 3;
      shaper.advance(delta, 1'b1, open);
      t += delta;
      step++;
    end
    return t;
  endfunction

  task automatic shaper();
    cbs_cfg_t c;
    ct_cbs_shaper cbs;
    longint t;
    longint expected;
    c = ct_cbs_shaper::settings(3'd6, 100_000_000, 1_000_000_000, 12_304, 12_304);
    check(c.idle_slope == 104_858 && c.send_slope == 1_048_576 - 104_858,
          $sformatf("slopes %0d %0d", c.idle_slope, c.send_slope));
    check(c.hi_credit == 1231 && c.lo_credit == 11_074,
          $sformatf("limits %0d %0d", c.hi_credit, c.lo_credit));

    // one frame of 8,192 ns: held for its wire time, then regained at the idle slope
    cbs = new(c);
    cbs.select(8192, 3, 1'b1);
    check(cbs.credit == -longint'(c.send_slope) * 8192, "charged at the selection");
    check(cbs.window_ns == 8189, "the selection cycle is the first part of the window");
    t = ns_to_credit(cbs, 1'b1, 1_000_000);
    expected = 8189 + (longint'(c.send_slope) * 8192 + longint'(c.idle_slope) - 1) /
        longint'(c.idle_slope);
    check(t >= expected && t < expected + 4, $sformatf("recovered after %0d ns, expected %0d", t,
                                                       expected));

    // a frame chosen while the window runs is appended to it, up to the limit of the window
    cbs = new(c);
    cbs.select(8192, 3, 1'b1);
    cbs.advance(3, 1'b1, 1'b1);
    cbs.select(100, 3, 1'b1);
    check(cbs.window_ns == 8189 - 3 + 97, "a second window follows the first");
    cbs.select(100, 3, 1'b0);
    check(cbs.window_ns == 8189 - 3 + 97 + 100, "a window chosen while closed follows whole");
    cbs.window_ns = CBS_WINDOW_MAX_NS - 50;
    cbs.select(100, 3, 1'b1);
    check(cbs.window_ns == CBS_WINDOW_MAX_NS, "the window saturates");

    // a closed gate freezes the credit, and the credit never passes the high limit
    cbs = new(c);
    cbs.select(8192, 3, 1'b0);
    for (int i = 0; i < 10_000; i++) cbs.advance(3, 1'b1, 1'b0);
    check(cbs.credit == -longint'(c.send_slope) * 8192 + 0, "frozen while closed");
    cbs = new(c);
    for (int i = 0; i < 100_000; i++) cbs.advance(3, 1'b1, 1'b1);
    check(cbs.credit == longint'(c.hi_credit) <<< CBS_FRAC_W, "held at the high credit");

    // an empty queue keeps no positive credit and regains only up to zero
    cbs.advance(3, 1'b0, 1'b1);
    check(cbs.credit == 0, "positive credit dropped with an empty queue");
    cbs.select(100, 3, 1'b1);
    for (int i = 0; i < 100_000; i++) cbs.advance(3, 1'b0, 1'b1);
    check(cbs.credit == 0, "negative credit regained up to zero");

    // a frame chosen ahead of its gate keeps its window until the opening
    cbs = new(c);
    cbs.select(8192, 3, 1'b0);
    for (int i = 0; i < 100; i++) cbs.advance(3, 1'b1, 1'b0);
    check(cbs.window_ns == 8192 && cbs.credit == -longint'(c.send_slope) * 8192,
          "window and credit stopped while closed");
    cbs.advance(4, 1'b1, 1'b1);
    check(cbs.window_ns == 8188 && cbs.credit == -longint'(c.send_slope) * 8192,
          "window runs from the opening");
    cbs.window_ns = 1;
    cbs.advance(4, 1'b1, 1'b1);
    check(cbs.window_ns == 0 && cbs.credit == -longint'(c.send_slope) * 8192 +
          3 * longint'(c.idle_slope), "idle time after the window");

    // new slopes keep the credit, a restart clears it
    expected = cbs.credit;
    cbs.retune(ct_cbs_shaper::settings(3'd6, 200_000_000, 1_000_000_000, 12_304, 12_304));
    check(cbs.credit == expected && cbs.idle == 209_715, "retune keeps the credit");
    cbs.advance(3, 1'b1, 1'b1);
    check(cbs.credit == expected + 3 * 209_715, "new idle slope applies");
    cbs.restart(c);
    check(cbs.credit == 0 && cbs.window_ns == 0 && cbs.idle == 104_858, "restart");

    // the low limit and a time step
    cbs = new(c);
    for (int i = 0; i < 4; i++) cbs.select(12_304, 3, 1'b1);
    check(cbs.credit == -(longint'(c.lo_credit) <<< CBS_FRAC_W), "held at the low credit");
    expected = cbs.credit;
    cbs.window_ns = 0;
    cbs.advance(1000, 1'b1, 1'b1);
    check(cbs.credit == expected, "a time step counts no time");
    cbs.select(12_304, 1000, 1'b1);
    check(cbs.window_ns == 12_304, "a selection in the cycle of a time step keeps the whole window");
  endtask

  // Backlogged class on a 10G port, chosen 8 cycles after its credit is zero or more and never
  // within 7 cycles of its last choice. The mean spacing of the choices must be W * P / I.
  task automatic shaper_backlog_rate();
    localparam longint PORT_BPS = 64'd10_000_000_000;
    localparam longint MAX_FRAME_BITS = 8 * (1518 + 24);
    localparam int unsigned FRAMES = 2_000;
    localparam real TOLERANCE_NS = 0.05;
    longint idle_bps[5] = '{64'd7_200_000_000, 64'd4_000_000_000, 64'd5_100_000_000,
                            64'd5_000_000_000, 64'd8_100_000_000};
    int frame_bytes[5] = '{61, 76, 67, 110, 67};
    real quoted_ns[5] = '{94.44, 200.00, 143.14, 216.00, 90.12};
    foreach (idle_bps[i]) begin
      cbs_cfg_t c;
      ct_cbs_shaper cbs;
      longint charge_ns;
      longint now_ns;
      longint first_ns;
      longint last_ns;
      longint unsigned eligible;
      longint unsigned last_select;
      int unsigned chosen;
      real expected;
      real mean;
      c = ct_cbs_shaper::settings(3'd5, idle_bps[i], PORT_BPS, MAX_FRAME_BITS, MAX_FRAME_BITS);
      cbs = new(c);
      charge_ns = ct_wire::frame_ns(frame_bytes[i], SPEED_10G);
      expected = real'(charge_ns) * 10_485_760.0 / real'(c.idle_slope);
      check(expected > quoted_ns[i] - 0.005 && expected < quoted_ns[i] + 0.005,
            $sformatf("%0d bytes at I = %0d: W * P / I = %0.3f ns", frame_bytes[i], c.idle_slope,
                      expected));
      now_ns = 0;
      eligible = 0;
      last_select = 0;
      chosen = 0;
      first_ns = 0;
      last_ns = 0;
      for (longint unsigned k = 1; chosen < FRAMES; k++) begin
        longint delta;
        delta = (k % 8 == 0) ? 4 : 3;
        now_ns += delta;
        if (eligible != 0 && k >= eligible + 8 && (chosen == 0 || k >= last_select + 7)) begin
          cbs.select(charge_ns, delta, 1'b1);
          if (chosen == 0) first_ns = now_ns;
          last_ns = now_ns;
          last_select = k;
          eligible = 0;
          chosen++;
          continue;
        end
        cbs.advance(delta, 1'b1, 1'b1);
        if (eligible == 0 && cbs.credit >= 0) eligible = k;
      end
      mean = real'(last_ns - first_ns) / real'(FRAMES - 1);
      check(mean > expected - TOLERANCE_NS && mean < expected + TOLERANCE_NS,
            $sformatf("backlogged %0d bytes at I = %0d: one choice every %0.3f ns, expected %0.3f",
                      frame_bytes[i], c.idle_slope, mean, expected));
    end
  endtask

  initial begin
    failures = 0;
    checks = 0;
    basic_list();
    stretch_and_cut();
    guard_band();
    time_step();
    exact_close();
    longest_window();
    list_check();
    hold_short_segments();
    cancel();
    shaper();
    shaper_backlog_rate();
    if (failures == 0) $display("PASS sched model (%0d checks)", checks);
    else $display("FAIL sched model: %0d of %0d checks", failures, checks);
    $finish;
  end

endmodule
