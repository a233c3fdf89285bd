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
  localparam longint PORT_SLOPE = 10_485_760;
  localparam longint MAX_FRAME_BITS = 8 * (1518 + 24);
  localparam int unsigned CASES = 4;
  localparam longint IDLE_BPS[CASES] = '{64'd7_200_000_000, 64'd4_000_000_000,
                                         64'd5_100_000_000, 64'd5_000_000_000};
  localparam int unsigned COPY_BYTES[CASES] = '{61, 76, 67, 110};
  cbs_cfg_t cfg;
  longint port_bps;
  int unsigned tc;
  int unsigned frames;
  real tolerance;

  sched_start();
  cbs_checked_starts = 0;
  cbs_checked_credits = 0;
  cbs_held_starts = 0;
  tc = $urandom_range(7, 1);
  if (!$value$plusargs("frames=%d", frames)) frames = 400;
  tolerance = cbs_backlog_tolerance(frames, SETTLE_FRAMES);
  port_bps  = ct_wire::rate_mbps(sched.speed[PORT]) * 1_000_000;
  $display("shaper %0d on class %0d of port %0d", SHAPER, tc, PORT);

  for (int c = 0; c < int'(CASES); c++) begin
    real expected;
    cfg = ct_cbs_shaper::settings(3'(tc), IDLE_BPS[c], port_bps, MAX_FRAME_BITS, MAX_FRAME_BITS);
    expected = real'(ct_wire::frame_ns(int'(COPY_BYTES[c]), sched.speed[PORT])) *
        real'(PORT_SLOPE) / real'(cfg.idle_slope);
    cbs_backlog_case(PORT, SOURCE, SHAPER, tc, cfg, COPY_BYTES[c], frames, SETTLE_FRAMES, expected,
                     tolerance);
  end

  $display("shaped frames: %0d credits and %0d starts checked", cbs_checked_credits,
           cbs_checked_starts);
  sched_check_class_counters();
  sched_report();
endtask
