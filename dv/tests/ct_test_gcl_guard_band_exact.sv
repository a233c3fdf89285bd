// A short window of class 1 is sized so that one frame fits exactly by the start rule: the
// opening sits 1 ns after a block time value, so the base time of the check is 1 ns before it.
// That frame goes at the opening, one byte more waits for the long window later in the cycle.
task automatic test_gcl_guard_band_exact();
  localparam longint CYCLE_NS = 100_000;
  localparam longint SHORT_AT = 20_000;
  localparam longint LONG_AT = 50_000;
  localparam longint LONG_NS = 30_000;
  localparam longint FEED_AT = 85_000;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned TC = 1;
  ct_gcl list;
  int unsigned bytes[NUM_PORTS];
  int unsigned id[NUM_PORTS];
  longint short_ns[NUM_PORTS];
  longint start;
  longint cycle_start;
  longint unsigned opened;
  string why;

  sched_start();
  for (int port = 0; port < NUM_PORTS; port++) begin
    bytes[port] = $urandom_range(1400, 200);
    while (port < 2 && ct_wire::frame_ns(int'(bytes[port]) + 1, SPEED_10G) ==
           ct_wire::frame_ns(int'(bytes[port]), SPEED_10G))
    bytes[port]++;
    short_ns[port] = ct_wire::frame_ns(int'(bytes[port]), sched.speed[port]) +
        longint'(GUARD_MARGIN_NS) - 1;
    list = new(CYCLE_NS, 0);
    list.add(GCL_SET_GATES, '0, SHORT_AT);
    list.add(GCL_SET_GATES, 8'h02, short_ns[port]);
    list.add(GCL_SET_GATES, '0, LONG_AT - SHORT_AT - short_ns[port]);
    list.add(GCL_SET_GATES, 8'h02, LONG_NS);
    list.add(GCL_SET_GATES, '0, CYCLE_NS - LONG_AT - LONG_NS);
    gcl_write(port, list);
    $display("port %0d: %0d bytes in a window of %0d ns", port, bytes[port], short_ns[port]);
  end
  start = sched_phase_time(block_now + 30_000 + SHORT_AT) - SHORT_AT;
  sched_arm(start, 0);

  // before the flip every gate is open and the forwarding entries are not yet in force
  wait_until_ns(sched_effective_ns + 1_000);

  // even rounds send the exact fit, odd rounds one byte more
  for (int round = 0; round < ROUNDS; round++) begin
    cycle_start = sched_effective_ns + round * CYCLE_NS;
    for (int port = 0; port < NUM_PORTS; port++) begin
      id[port] = sched_send(port ^ 1, port, TC, bytes[port] + (round % 2) + VLAN_TAG_BYTES);
    end
    wait_until_ns(cycle_start + FEED_AT);
    sched_check_all_starts();

    // the model must agree that the first start cycle of the short window is an exact fit
    opened = cycle_at(cycle_start + SHORT_AT);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!sched.may_start(port, TC, int'(bytes[port]), block_time_of(opened),
                           block_time_of(opened - 1), 0, why) ||
          sched.may_start(port, TC, int'(bytes[port]) + 1, block_time_of(opened),
                          block_time_of(opened - 1), 0, why)) begin
        tb_error($sformatf("round %0d port %0d: the short window is not an exact fit (%s)", round,
                           port, why));
      end
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      sched_expect_first(id[port], cycle_start + ((round % 2 == 0) ? SHORT_AT : LONG_AT),
                         $sformatf("round %0d port %0d (%0d bytes)", round, port,
                                   bytes[port] + (round % 2)));
    end
    if (round == 0) sched_commit_done();
  end
  sched_drain(400_000);
  sched_report();
endtask
