// A shaped class whose gate is open for two fifths of the cycle sends one frame a cycle. The
// credit it still lacks when the gate closes stays frozen while the gate is closed, so the next
// frame starts that much after the opening instead of at it.
task automatic test_cbs_gate_frozen();
  localparam int unsigned PORTS[2] = '{0, 2};
  localparam int unsigned FRAMES = 10;
  localparam int unsigned TC = 6;
  localparam int unsigned BYTES = 500;
  localparam longint FRAME_BITS = 8 * (500 + 24);
  ct_gcl list;
  longint scale;
  longint port_bps;
  longint unsigned from_cycle;

  sched_start();
  cbs_checked_starts = 0;
  cbs_checked_credits = 0;
  cbs_held_starts = 0;
  cbs_frozen_starts = 0;
  foreach (PORTS[i]) begin
    scale = (sched.speed[PORTS[i]] == SPEED_10G) ? 1 : 10;
    port_bps = ct_wire::rate_mbps(sched.speed[PORTS[i]]) * 1_000_000;
    list = new(5_000 * scale, 0);
    list.add(GCL_SET_GATES, 8'hff, 2_000 * scale);
    list.add(GCL_SET_GATES, ~(8'h01 << TC), 3_000 * scale);
    gcl_write(PORTS[i], list);
    cbs_write(PORTS[i], 0, ct_cbs_shaper::settings(3'(TC), port_bps / 5, port_bps,
                                                   FRAME_BITS, FRAME_BITS));
  end
  sched_commit_at(block_now + 20_000);
  from_cycle = cycle_at(sched_effective_ns);
  foreach (PORTS[i]) cbs_read_back(PORTS[i]);

  // the first frames arrive just before an opening on both ports, so that the start of each
  // later frame drifts through the window without reaching its close
  wait_until_ns(sched_effective_ns + 45_000);

  for (int i = 0; i < FRAMES; i++) begin
    foreach (PORTS[p]) void'(sched_send(PORTS[p] ^ 1, PORTS[p], TC, BYTES + VLAN_TAG_BYTES));
  end
  sched_drain(1_000_000);

  foreach (PORTS[i]) begin
    sched_check_shaper(PORTS[i], 0, from_cycle);
    sched_check_rate(PORTS[i], 0, from_cycle, 1'b0);
  end
  $display("shaped frames: %0d credits and %0d starts checked, %0d after a closed gate, %0d held",
           cbs_checked_credits, cbs_checked_starts, cbs_frozen_starts, cbs_held_starts);
  if (cbs_frozen_starts < FRAMES) begin
    tb_error($sformatf("only %0d shaped starts followed a closed gate", cbs_frozen_starts));
  end
  sched_check_class_counters();
  sched_report();
endtask
