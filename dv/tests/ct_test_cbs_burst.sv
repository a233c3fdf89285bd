// Unshaped class 0 sends long frames back to back under a shaped class 6. While a class 0 frame
// is on the wire the class 6 credit rises to its high limit, so after it class 6 sends a burst
// back to back until its credit is spent. No class 6 frame may be chosen without credit, and no
// class 0 frame may be chosen while class 6 has credit.
task automatic test_cbs_burst();
  localparam int unsigned PORTS[2] = '{0, 2};
  localparam int unsigned LOW_FRAMES = 12;
  localparam int unsigned SHAPED_FRAMES = 30;
  localparam int unsigned TC = 6;
  localparam longint LOW_BITS = 8 * (1500 + 24);
  longint port_bps;
  longint unsigned from_cycle;

  sched_start();
  cbs_checked_starts = 0;
  cbs_checked_credits = 0;
  cbs_held_starts = 0;
  foreach (PORTS[i]) begin
    port_bps = ct_wire::rate_mbps(sched.speed[PORTS[i]]) * 1_000_000;
    cbs_write(PORTS[i], 1, ct_cbs_shaper::settings(3'(TC), port_bps / 4, port_bps, LOW_BITS,
                                                   8 * (300 + 24)));
  end
  sched_commit_at(block_now + 20_000);
  from_cycle = cycle_at(sched_effective_ns);
  foreach (PORTS[i]) cbs_read_back(PORTS[i]);
  wait_until_ns(sched_effective_ns + 1_000);

  // class 0 first, so that its first frame is chosen ahead of the shaped backlog
  foreach (PORTS[p]) begin
    for (int i = 0; i < LOW_FRAMES; i++) void'(sched_send(PORTS[p] ^ 1, PORTS[p], 0, 1504));
  end
  wait_cycles(1_000);
  foreach (PORTS[p]) begin
    for (int i = 0; i < SHAPED_FRAMES; i++) begin
      void'(sched_send((PORTS[p] < 2) ? PORTS[p] ^ 1 : 0, PORTS[p], TC, $urandom_range(300, 64)));
    end
  end
  sched_drain(1_000_000);

  foreach (PORTS[i]) begin
    sched_check_shaper(PORTS[i], 1, from_cycle);
    sched_check_rate(PORTS[i], 1, from_cycle, 1'b1);
  end
  $display("shaped frames: %0d credits and %0d starts checked, %0d held for their gate %s",
           cbs_checked_credits, cbs_checked_starts, cbs_held_starts, cbs_held_reason);
  sched_check_class_counters();
  sched_report();
endtask
