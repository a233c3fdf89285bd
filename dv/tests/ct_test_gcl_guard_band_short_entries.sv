// Every 1G port runs sixteen 2 us entries. Class 0 is open in all of them, so it has no close
// and a 1,514-byte frame (12.3 us) spans seven entries, while class 7 opens in every other
// entry. Class 0 is preemptable, so a class 7 frame queued before its opening starts there
// while a class 0 frame is on the wire.
task automatic test_gcl_guard_band_short_entries();
  localparam longint ENTRY_NS = 2_000;
  localparam int unsigned ENTRIES = 16;
  localparam longint CYCLE_NS = ENTRIES * ENTRY_NS;
  localparam int unsigned FIRST_PORT = 2;
  localparam int unsigned FRAMES = 20;
  localparam int unsigned BYTES = 1514;
  localparam int unsigned MIXED_FRAMES = 10;
  localparam int unsigned EXPRESS_BYTES = 200;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned LONG_SOURCE = 0;
  localparam int unsigned EXPRESS_SOURCE = 1;
  localparam longint EXPRESS_LEAD_NS = 1_950;
  ct_gcl list;
  int unsigned line_rate[$];
  int unsigned mixed[$];
  int unsigned express[NUM_PORTS][$];
  longint opening[$];
  longint first_ns[NUM_PORTS];
  longint last_ns[NUM_PORTS];
  int unsigned count[NUM_PORTS];
  longint budget;
  longint cycle_start;

  sched_start();
  list = new(CYCLE_NS, 0);
  for (int i = 0; i < ENTRIES; i++) begin
    list.add(GCL_SET_GATES, (i % 2 != 0) ? 8'h81 : 8'h01, ENTRY_NS);
  end
  for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
    u_apb.port_write(port, REG_PORT_PREEMPT, 32'h01);
    gcl_write(port, list);
  end
  sched_commit_at(block_now + 20_000);
  if (ct_window::never_fits(list, 0, BYTES, SPEED_1G)) begin
    tb_error("the model discards class 0 frames of a class open in every entry");
  end

  // class 0 alone, back to back
  for (int i = 0; i < FRAMES; i++) begin
    for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
      line_rate.push_back(sched_send(LONG_SOURCE, port, 0, BYTES + VLAN_TAG_BYTES));
    end
  end
  sched_wait_started(line_rate, 300_000, "class 0 alone");
  budget = (longint'(FRAMES) - 1) * (ct_wire::frame_ns(BYTES, SPEED_1G) + 64);
  for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
    count[port] = 0;
    foreach (sched_by_class[port][0][i]) begin
      if (count[port] == 0) first_ns[port] = sched_by_class[port][0][i].valid_ns;
      last_ns[port] = sched_by_class[port][0][i].valid_ns;
      count[port]++;
    end
    if (count[port] != FRAMES) begin
      tb_error($sformatf("port %0d: %0d frames of class 0 started, expected %0d", port,
                         count[port], FRAMES));
    end else if (last_ns[port] - first_ns[port] > budget) begin
      tb_error($sformatf("port %0d: %0d frames took %0d ns from first to last start, line rate %0d",
                         port, FRAMES, last_ns[port] - first_ns[port], budget));
    end
  end

  // class 0 backlogged again, class 7 queued in each closed entry for the next opening
  for (int i = 0; i < MIXED_FRAMES; i++) begin
    for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
      mixed.push_back(sched_send(LONG_SOURCE, port, 0, BYTES + VLAN_TAG_BYTES));
    end
  end
  cycle_start = sched_effective_ns +
      ((block_now - sched_effective_ns) / CYCLE_NS + 1) * CYCLE_NS;
  for (int round = 0; round < int'(ROUNDS); round++) begin
    for (int k = 0; k < int'(ENTRIES) / 2; k++) begin
      longint open_ns;
      open_ns = cycle_start + round * CYCLE_NS + (2 * k + 1) * ENTRY_NS;
      wait_until_ns(open_ns - EXPRESS_LEAD_NS);
      opening.push_back(open_ns);
      for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
        express[port].push_back(sched_send(EXPRESS_SOURCE, port, 7,
                                           EXPRESS_BYTES + VLAN_TAG_BYTES));
      end
    end
  end
  wait_until_ns(cycle_start + ROUNDS * CYCLE_NS + ENTRY_NS);
  sched_check_all_starts();
  for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
    foreach (express[port][i]) begin
      sched_expect_first(express[port][i], opening[i], $sformatf("port %0d class 7 opening %0d",
                                                                 port, i));
    end
  end
  sched_wait_started(mixed, 300_000, "class 0 beside class 7");

  sched_drain(400_000);
  for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
    sched_expect_discards(port, 0, 0, "class 0 open in every entry");
  end
  sched_check_class_counters();
  sched_report();
endtask
