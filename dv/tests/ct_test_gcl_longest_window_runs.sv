// Two 1G ports run sixteen 1 us entries. Class 3 is open in entries 12 to 15 and 0 to 3, one run
// of 8 us across the cycle wrap. Class 5 is open in entries 4 to 9 (6 us) and entry 11, class 0
// in every entry, and class 7 in the odd entries. Each round queues, ahead of the next run,
// frames that fit the longest run with room, exactly, or miss it by 8 ns or more. A frame is
// discarded exactly when it misses, and a fitting one starts at the opening of a run and ends
// before its close. Class 0, open everywhere, then gets 1,514-byte frames and loses none.
// Every class is express, so the MAC takes each frame at line rate from its first beat.
function automatic logic [NUM_TC-1:0] window_runs_gates(int entry);
  logic [NUM_TC-1:0] gates;
  gates = 8'h01;
  gates[3] = entry >= 12 || entry < 4;
  gates[5] = (entry >= 4 && entry < 10) || entry == 11;
  gates[7] = entry % 2 != 0;
  return gates;
endfunction

// Close of the open run of a class that covers offset into a cycle, from the list itself, or -1
// when the class is closed there. A run that reaches the cycle end goes on in the next cycle.
function automatic longint window_runs_close(int unsigned tc, longint offset);
  longint at;
  int entry;
  entry = int'(offset / 1_000);
  if (!window_runs_gates(entry % 16)[tc]) return -1;
  at = longint'(entry);
  while (window_runs_gates(int'(at % 16))[tc] && at < longint'(entry) + 32) at++;
  return at * 1_000;
endfunction

task automatic test_gcl_longest_window_runs();
  localparam longint ENTRY_NS = 1_000;
  localparam int unsigned ENTRIES = 16;
  localparam longint CYCLE_NS = ENTRIES * ENTRY_NS;
  localparam int unsigned PORTS[2] = '{2, 3};
  localparam int unsigned LONG_SOURCE = 0;
  localparam int unsigned PROBE_SOURCE = 1;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned LONG_FRAMES = 6;
  localparam longint RUN_NS[NUM_TC] = '{0, 0, 0, 8_000, 0, 6_000, 0, 0};
  // queued after a run of the class has closed, for the next one
  localparam longint QUEUE_AT[NUM_TC] = '{0, 0, 0, 4_100, 0, 12_100, 0, 0};
  localparam longint OPEN_AT[NUM_TC] = '{0, 0, 0, 12_000, 0, 20_000, 0, 0};
  // class, bytes, and the run it starts in (the next one or the one after), -1 for a discard
  localparam int unsigned PROBES = 8;
  localparam int unsigned PROBE_TC[PROBES] = '{3, 3, 3, 3, 5, 5, 5, 5};
  localparam int unsigned PROBE_BYTES[PROBES] = '{900, 1200, 974, 975, 722, 725, 724, 1400};
  localparam int PROBE_RUN[PROBES] = '{0, -1, 1, -1, 0, -1, 1, -1};
  ct_gcl list;
  int unsigned probe_id[NUM_PORTS][$];
  int unsigned long_frames[$];
  longint round_start;
  longint grid;
  int unsigned discarded[NUM_TC];
  int unsigned checked_closes;
  logic [APB_DW-1:0] value;

  sched_start();
  list = new(CYCLE_NS, 0);
  for (int i = 0; i < int'(ENTRIES); i++) list.add(GCL_SET_GATES, window_runs_gates(i), ENTRY_NS);
  foreach (PORTS[p]) gcl_write(PORTS[p], list);
  sched_commit_at(block_now + 20_000);
  grid = sched_effective_ns;

  // the outcome of each probe from the run lengths, which the model must share
  foreach (discarded[tc]) discarded[tc] = 0;
  for (int i = 0; i < int'(PROBES); i++) begin
    bit misses;
    misses = ct_wire::frame_ns(int'(PROBE_BYTES[i]), SPEED_1G) + longint'(GUARD_MARGIN_NS) >
        RUN_NS[PROBE_TC[i]];
    if (misses != (PROBE_RUN[i] < 0)) begin
      tb_error($sformatf("probe %0d: %0d bytes of class %0d planned %s", i, PROBE_BYTES[i],
                         PROBE_TC[i], misses ? "to fit" : "to miss"));
    end
    if (ct_window::never_fits(list, int'(PROBE_TC[i]), int'(PROBE_BYTES[i]), SPEED_1G) !=
        misses) begin
      tb_error($sformatf("model: %0d bytes of class %0d %s the longest run", PROBE_BYTES[i],
                         PROBE_TC[i], misses ? "fit" : "miss"));
    end
    if (misses) discarded[PROBE_TC[i]] += ROUNDS;
  end
  if (ct_window::never_fits(list, 0, 1518, SPEED_1G)) begin
    tb_error("model: class 0 open in every entry discards");
  end

  // a round takes two cycles, so the frame that waits for the next run has left before the
  // next round queues
  round_start = grid + ((block_now - grid) / CYCLE_NS + 1) * CYCLE_NS;
  for (int round = 0; round < int'(ROUNDS); round++) begin
    longint base;
    base = round_start + 2 * round * CYCLE_NS;
    for (int tc = 3; tc <= 5; tc += 2) begin
      wait_until_ns(base + QUEUE_AT[tc]);
      for (int i = 0; i < int'(PROBES); i++) begin
        if (PROBE_TC[i] != tc) continue;
        foreach (PORTS[p]) begin
          probe_id[PORTS[p]].push_back(sched_send(PROBE_SOURCE, PORTS[p], tc,
                                            PROBE_BYTES[i] + VLAN_TAG_BYTES));
        end
      end
    end
  end
  wait_until_ns(round_start + (2 * ROUNDS + 1) * CYCLE_NS);
  for (int i = 0; i < int'(LONG_FRAMES); i++) begin
    foreach (PORTS[p]) begin
      long_frames.push_back(sched_send(LONG_SOURCE, PORTS[p], 0, 1514 + VLAN_TAG_BYTES));
    end
  end
  sched_wait_started(long_frames, 300_000, "class 0 open in every entry");

  // every probe against its planned run, and the close of every sent frame against the list
  checked_closes = 0;
  foreach (PORTS[p]) begin
    int unsigned port;
    int unsigned next;
    port = PORTS[p];
    next = 0;
    for (int round = 0; round < int'(ROUNDS); round++) begin
      for (int i = 0; i < int'(PROBES); i++) begin
        int unsigned frame;
        longint base;
        string what;
        frame = probe_id[port][next];
        next++;
        base = round_start + 2 * round * CYCLE_NS;
        what = $sformatf("port %0d round %0d: %0d bytes of class %0d", port, round,
                         PROBE_BYTES[i], PROBE_TC[i]);
        if (PROBE_RUN[i] < 0) begin
          if (sched_seen.exists(frame)) tb_error({what, " was sent"});
          continue;
        end
        sched_expect_first(frame, base + OPEN_AT[PROBE_TC[i]] + PROBE_RUN[i] * CYCLE_NS,
                           what);
      end
    end
    for (int unsigned tc = 3; tc <= 5; tc += 2) begin
      foreach (sched_by_class[port][tc][i]) begin
        ct_tb_tx_event e;
        longint offset;
        longint close;
        e = sched_by_class[port][tc][i];
        offset = e.valid_ns - grid - floor_div(e.valid_ns - grid, CYCLE_NS) * CYCLE_NS;
        close = window_runs_close(tc, offset);
        if (close < 0) begin
          tb_error($sformatf("port %0d: frame %0d of class %0d started while its gate was closed",
                             port, e.id, tc));
          continue;
        end
        close += e.valid_ns - offset;
        checked_closes++;
        if (e.valid_ns + ct_wire::frame_ns(int'(e.length), SPEED_1G) > close ||
            e.last_ns > close) begin
          tb_error($sformatf("port %0d: frame %0d of class %0d (%0d bytes) from %0d to %0d runs past the close at %0d",
                             port, e.id, tc, e.length, e.valid_ns, e.last_ns, close));
        end
        if (ct_sched_model::close_time(sched.line[port], int'(tc), e.valid_ns) != close) begin
          tb_error($sformatf("model: close of class %0d at %0d is %0d, the list gives %0d", tc,
                             e.valid_ns, ct_sched_model::close_time(sched.line[port], int'(tc),
                                                                    e.valid_ns), close));
        end
      end
    end
  end
  $display("closes checked against the list: %0d", checked_closes);
  if (checked_closes != 2 * ROUNDS * 4) begin
    tb_error($sformatf("%0d closes checked, expected %0d", checked_closes, 2 * ROUNDS * 4));
  end

  sched_drain(400_000);
  foreach (PORTS[p]) begin
    u_apb.read_counter(PORTS[p], CNT_DROP_OVERRUN, value);
    if (value != discarded[3] + discarded[5]) begin
      tb_error($sformatf("port %0d: DROP_OVERRUN %0d, expected %0d", PORTS[p], value,
                         discarded[3] + discarded[5]));
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      u_apb.read_ok(REG_CLASS_CNT_BASE + 16'(PORTS[p]) * REG_CLASS_CNT_STRIDE +
                    16'(4 * (NUM_TC + tc)), value);
      if (value != discarded[tc]) begin
        tb_error($sformatf("port %0d: DROP_CLASS%0d %0d, expected %0d", PORTS[p], tc, value,
                           discarded[tc]));
      end
    end
  end
  foreach (long_frames[i]) begin
    if (!sched_seen.exists(long_frames[i])) tb_error($sformatf("class 0 frame %0d was lost",
                                                                long_frames[i]));
  end
  sched_check_class_counters();
  sched_report();
endtask
