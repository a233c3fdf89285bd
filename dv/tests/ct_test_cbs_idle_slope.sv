// Two shaped classes with different idle slopes share the express stream of a 10G and a 1G
// port. Each is backlogged from the start, so every frame chosen on an idle stream is due when
// the replayed credit reaches zero, and each class sends at its idle slope.
task automatic test_cbs_idle_slope();
  localparam int unsigned PORTS[2] = '{0, 2};
  localparam int unsigned FAST_FRAMES = 16;
  localparam int unsigned SLOW_FRAMES = 10;
  localparam longint MAX_FRAME_BITS = 8 * (1522 + 24);
  longint port_bps;
  longint unsigned from_cycle;

  sched_start();
  cbs_checked_starts = 0;
  cbs_checked_credits = 0;
  cbs_held_starts = 0;
  foreach (PORTS[i]) begin
    port_bps = ct_wire::rate_mbps(sched.speed[PORTS[i]]) * 1_000_000;
    cbs_write(PORTS[i], 0, ct_cbs_shaper::settings(3'd6, port_bps * 3 / 10, port_bps,
                                                   MAX_FRAME_BITS, MAX_FRAME_BITS));
    cbs_write(PORTS[i], 1, ct_cbs_shaper::settings(3'd5, port_bps * 3 / 20, port_bps,
                                                   2 * MAX_FRAME_BITS, MAX_FRAME_BITS));
  end
  sched_commit_at(block_now + 20_000);
  from_cycle = cycle_at(sched_effective_ns);
  foreach (PORTS[i]) cbs_read_back(PORTS[i]);
  wait_until_ns(sched_effective_ns + 1_000);

  for (int i = 0; i < FAST_FRAMES; i++) begin
    foreach (PORTS[p]) begin
      void'(sched_send(PORTS[p] ^ 1, PORTS[p], 6, $urandom_range(800, 200)));
      if (i < SLOW_FRAMES) void'(sched_send(PORTS[p] ^ 1, PORTS[p], 5, $urandom_range(800, 200)));
    end
  end
  sched_drain(1_000_000);

  foreach (PORTS[i]) begin
    for (int shaper = 0; shaper < NUM_SHAPERS; shaper++) begin
      sched_check_shaper(PORTS[i], shaper, from_cycle);
      sched_check_rate(PORTS[i], shaper, from_cycle, 1'b1);
    end
  end
  $display("shaped frames: %0d credits and %0d starts checked, %0d held for their gate %s",
           cbs_checked_credits, cbs_checked_starts, cbs_held_starts, cbs_held_reason);
  if (cbs_checked_starts < FAST_FRAMES + SLOW_FRAMES) begin
    tb_error($sformatf("only %0d shaped starts were on an idle stream", cbs_checked_starts));
  end
  sched_check_class_counters();
  sched_report();
endtask
