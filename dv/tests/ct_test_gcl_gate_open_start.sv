// random lists on every port, each window opening one class that is kept backlogged, so the
// first frame of each window is due at its opening and the last one is cut by the guard band
task automatic test_gcl_gate_open_start();
  localparam longint START_NS = 30_000;
  localparam longint MIN_SEGMENT_NS = 200;
  localparam longint QUEUED_CYCLES = 200;
  localparam longint WINDOW_MARGIN_NS = 80;
  localparam int unsigned MAX_BYTES = 1500;
  localparam real BACKLOG = 1.3;
  int unsigned list_cycles;
  ct_gcl list[NUM_PORTS];
  sched_window_t windows[NUM_PORTS][$];
  int unsigned max_bytes[NUM_PORTS][NUM_TC];
  int unsigned injected[NUM_PORTS][NUM_TC][$];
  int unsigned history[NUM_PORTS][NUM_TC][$];
  int unsigned head_index[NUM_PORTS][NUM_TC];
  longint longest_cycle;
  int unsigned event_index[NUM_PORTS][NUM_TC];
  longint next_fill[NUM_PORTS];
  int unsigned fills[NUM_PORTS];
  int unsigned evaluated[NUM_PORTS];
  longint start_ns;
  bit more;

  if (!$value$plusargs("cycles=%d", list_cycles)) list_cycles = 4;
  sched_start();

  // one list per port: a closed fill phase, then windows of distinct classes
  for (int port = 0; port < NUM_PORTS; port++) begin
    longint scale;
    longint offset;
    longint longest;
    int unsigned order[NUM_TC];
    int unsigned count;
    scale = (port < 2) ? 1 : 10;
    for (int tc = 0; tc < NUM_TC; tc++) order[tc] = tc;
    order.shuffle();
    count = $urandom_range(5, 2);
    longest = 0;
    for (int i = 0; i < count; i++) begin
      sched_window_t w;
      w.port = port;
      w.tc = order[i];
      w.open_ns = 0;
      w.close_ns = scale * longint'($urandom_range(6000, 2000));
      if (w.close_ns > longest) longest = w.close_ns;
      windows[port].push_back(w);
    end
    list[port] = new(0, 0);
    offset = longest * 3 / 2 + scale * 2000;
    list[port].add(GCL_SET_GATES, '0, offset);
    foreach (windows[port][i]) begin
      longint length;
      longint split;
      longint bytes;
      length = windows[port][i].close_ns;
      windows[port][i].open_ns = offset;
      windows[port][i].close_ns = offset + length;

      // a window in two entries is still one window, since the class stays open
      if ($urandom_range(99) < 30) begin
        split = MIN_SEGMENT_NS + longint'($urandom_range(32'(length - 2 * MIN_SEGMENT_NS)));
        list[port].add(GCL_SET_GATES, NUM_TC'(1) << windows[port][i].tc, split);
        list[port].add(GCL_SET_GATES, NUM_TC'(1) << windows[port][i].tc, length - split);
      end else begin
        list[port].add(GCL_SET_GATES, NUM_TC'(1) << windows[port][i].tc, length);
      end
      offset += length;
      if ($urandom_range(1) != 0) begin
        length = scale * longint'($urandom_range(1000, 200));
        list[port].add(GCL_SET_GATES, '0, length);
        offset += length;
      end

      // the longest frame that fits the window from its opening, with room to spare
      length = windows[port][i].close_ns - windows[port][i].open_ns;
      bytes = (length - WINDOW_MARGIN_NS) * ct_wire::rate_mbps(sched.speed[port]) / 8000 -
          longint'(WIRE_EXTRA_BYTES);
      max_bytes[port][windows[port][i].tc] = (bytes > 64'(MAX_BYTES)) ? MAX_BYTES : int'(bytes);
    end
    list[port].cycle_ns = offset;
    gcl_write(port, list[port]);
    $display("port %0d list %s", port, list[port].describe());
  end

  start_ns = block_now + START_NS;
  sched_commit_at(start_ns);
  for (int port = 0; port < NUM_PORTS; port++) begin
    next_fill[port] = sched_effective_ns + 100;
    fills[port] = 0;
    evaluated[port] = 0;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      event_index[port][tc] = 0;
      head_index[port][tc]  = 0;
    end
  end

  // each port is fed by its neighbour at the same speed, at the start of every cycle
  do begin
    more = 1'b0;
    wait_cycles(64);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (fills[port] < list_cycles) more = 1'b1;
      if (fills[port] >= list_cycles || block_now < next_fill[port]) continue;
      foreach (windows[port][i]) begin
        int unsigned tc;
        longint backlog_ns;
        tc = windows[port][i].tc;
        while (injected[port][tc].size() != 0 && sched_seen.exists(injected[port][tc][0]))
        void'(injected[port][tc].pop_front());
        backlog_ns = 0;
        foreach (injected[port][tc][j]) begin
          backlog_ns += ct_wire::frame_ns(int'(sched_length[injected[port][tc][j]]),
                                          sched.speed[port]);
        end
        while (backlog_ns < longint'(BACKLOG * real'(windows[port][i].close_ns -
                                                       windows[port][i].open_ns))) begin
          int unsigned bytes;
          int unsigned id;
          bytes = $urandom_range(max_bytes[port][tc], 60);
          id = sched_send(port ^ 1, port, tc, bytes + VLAN_TAG_BYTES);
          injected[port][tc].push_back(id);
          history[port][tc].push_back(id);
          backlog_ns += ct_wire::frame_ns(int'(bytes), sched.speed[port]);
        end
      end
      fills[port]++;
      next_fill[port] += list[port].cycle_ns;
    end
    sched_check_all_starts();

    // windows that have closed: the first frame queued before the opening is due 2 cycles in
    for (int port = 0; port < NUM_PORTS; port++) begin
      forever begin
        sched_window_t w;
        longint cycle_start;
        longint unsigned opened;
        int unsigned count;
        int unsigned tc;
        bit queued;
        count = windows[port].size();
        w = windows[port][evaluated[port] % count];
        cycle_start = sched_effective_ns +
            longint'(64'(evaluated[port]) / 64'(count)) * list[port].cycle_ns;
        if (cycle_start + w.close_ns + 1000 > block_now) break;
        evaluated[port]++;
        tc = w.tc;
        opened = cycle_at(cycle_start + w.open_ns);

        // frames of one class leave in order, so the head at the opening is the first one
        // not yet started
        while (head_index[port][tc] < history[port][tc].size() &&
               sched_seen.exists(history[port][tc][head_index[port][tc]]) &&
               sched_seen[history[port][tc][head_index[port][tc]]].valid_cycle < opened)
        head_index[port][tc]++;
        queued = head_index[port][tc] < history[port][tc].size() &&
            sent_last_cycle.exists(history[port][tc][head_index[port][tc]]) &&
            sent_last_cycle[history[port][tc][head_index[port][tc]]] + QUEUED_CYCLES <= opened;
        if (!queued) continue;
        while (event_index[port][tc] < sched_by_class[port][tc].size() &&
               sched_by_class[port][tc][event_index[port][tc]].valid_cycle < opened)
        event_index[port][tc]++;
        if (event_index[port][tc] >= sched_by_class[port][tc].size()) begin
          tb_error($sformatf("port %0d class %0d: nothing started in the window at %0d", port, tc,
                             cycle_start + w.open_ns));
          continue;
        end
        sched_expect_first(sched_by_class[port][tc][event_index[port][tc]].id,
                           cycle_start + w.open_ns, $sformatf("port %0d class %0d", port, tc));
      end
    end
  end while (more);

  longest_cycle = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (list[port].cycle_ns > longest_cycle) longest_cycle = list[port].cycle_ns;
  end
  sched_drain(4 * longest_cycle * 8 / 25);
  sched_report();
endtask
