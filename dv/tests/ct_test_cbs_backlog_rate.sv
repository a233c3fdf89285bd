// Port 1 feeds one shaped class of port 0 back to back at 10G, faster than its idle slope, so the
// class stays backlogged, and its first beats must come on average every W * P / I ns. The first
// 8 frames are left out while the backlog builds. Each first beat lies within 16 cycles of the
// start its credit gives, so the mean over N intervals may be off by 32 cycles (100 ns) over N,
// 0.26 ns for the default 400 frames. That is well below the 3.125 ns of a shaper that is a cycle
// out on every frame and the 0.55 ns of one that lets a second window replace the first.
task automatic test_cbs_backlog_rate();
  localparam int unsigned PORT = 0;
  localparam int unsigned SOURCE = 1;
  localparam int unsigned SHAPER = 0;
  localparam int unsigned SETTLE_FRAMES = 8;
  localparam real CYCLE_NS = 3.125;
  localparam longint PORT_SLOPE = 10_485_760;
  localparam longint MAX_FRAME_BITS = 8 * (1518 + 24);
  localparam int unsigned CASES = 4;
  localparam longint IDLE_BPS[CASES] = '{64'd7_200_000_000, 64'd4_000_000_000,
                                         64'd5_100_000_000, 64'd5_000_000_000};
  localparam int unsigned COPY_BYTES[CASES] = '{61, 76, 67, 110};
  cbs_cfg_t cfg;
  longint port_bps;
  longint unsigned from_cycle;
  int unsigned tc;
  int unsigned frames;
  int unsigned intervals;
  real tolerance;
  int unsigned id[$];

  sched_start();
  cbs_checked_starts = 0;
  cbs_checked_credits = 0;
  cbs_held_starts = 0;
  tc = $urandom_range(7, 1);
  if (!$value$plusargs("frames=%d", frames)) frames = 400;
  intervals = (frames > SETTLE_FRAMES + 1) ? frames - SETTLE_FRAMES - 1 : 1;
  tolerance = 2.0 * real'(CBS_START_SLACK) * CYCLE_NS / real'(intervals);
  $display("%0d frames, mean within %0.3f ns", frames, tolerance);
  if (tolerance >= CYCLE_NS) begin
    tb_error($sformatf("%0d frames allow %0.3f ns, which misses a cycle a frame", frames,
                       tolerance));
  end
  port_bps = ct_wire::rate_mbps(sched.speed[PORT]) * 1_000_000;
  $display("shaper %0d on class %0d of port %0d", SHAPER, tc, PORT);

  for (int c = 0; c < int'(CASES); c++) begin
    longint charge_ns;
    longint first_ns;
    longint last_ns;
    real expected;
    real mean;
    bit complete;

    cfg = ct_cbs_shaper::settings(3'(tc), IDLE_BPS[c], port_bps, MAX_FRAME_BITS, MAX_FRAME_BITS);
    cbs_write(PORT, SHAPER, cfg);
    sched_commit_at(block_now + 20_000);
    from_cycle = cycle_at(sched_effective_ns);
    cbs_read_back(PORT);
    wait_until_ns(sched_effective_ns + 1_000);

    id.delete();
    for (int i = 0; i < int'(frames); i++) begin
      id.push_back(sched_send(SOURCE, PORT, tc, COPY_BYTES[c] + VLAN_TAG_BYTES));
    end
    sched_drain(1_000_000);

    // mean spacing of the first beats against the rule
    complete = 1'b1;
    foreach (id[i]) begin
      if (!sched_seen.exists(id[i])) begin
        tb_error($sformatf("frame %0d of %0d bytes never started", id[i], COPY_BYTES[c]));
        complete = 1'b0;
      end else if (sched_seen[id[i]].stream != 1'b0) begin
        tb_error($sformatf("frame %0d left on the preemptable stream", id[i]));
      end
    end
    if (!complete) continue;
    charge_ns = ct_wire::frame_ns(int'(COPY_BYTES[c]), sched.speed[PORT]);
    expected = real'(charge_ns) * real'(PORT_SLOPE) / real'(cfg.idle_slope);
    first_ns = block_time_of(sched_seen[id[SETTLE_FRAMES]].valid_cycle);
    last_ns = block_time_of(sched_seen[id[frames-1]].valid_cycle);
    mean = real'(last_ns - first_ns) / real'(intervals);
    $display("idle slope %0d, %0d bytes (W = %0d ns): %0d first beats every %0.3f ns, %s %0.3f",
             cfg.idle_slope, COPY_BYTES[c], charge_ns, frames - SETTLE_FRAMES, mean, "expected",
             expected);
    if (mean < expected - tolerance || mean > expected + tolerance) begin
      tb_error($sformatf("idle slope %0d, %0d bytes: first beats every %0.3f ns, expected %0.3f",
                         cfg.idle_slope, COPY_BYTES[c], mean, expected));
    end

    sched_check_shaper(PORT, SHAPER, from_cycle);
    sched_check_rate(PORT, SHAPER, from_cycle, 1'b1);
  end

  $display("shaped frames: %0d credits and %0d starts checked", cbs_checked_credits,
           cbs_checked_starts);
  sched_check_class_counters();
  sched_report();
endtask
