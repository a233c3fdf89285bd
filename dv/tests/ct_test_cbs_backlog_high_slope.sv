// Port 1 feeds one shaped class of port 0 back to back at 10G with short frames and an idle
// slope close to the port rate. The credit a frame spends then comes back in less than the 8
// cycles of the choice, so the next frame is chosen while the window of the one before still
// runs. The mean spacing of the first beats from the second frame on must still be W * P / I,
// within the 16-cycle start bound at both ends over the intervals measured.
task automatic test_cbs_backlog_high_slope();
  localparam int unsigned PORT = 0;
  localparam int unsigned SOURCE = 1;
  localparam int unsigned SHAPER = 0;
  localparam int unsigned SETTLE_FRAMES = 1;
  localparam longint MAX_FRAME_BITS = 8 * (1518 + 24);
  localparam int unsigned CASES = 4;
  localparam longint IDLE_BPS[CASES] = '{64'd8_100_000_000, 64'd7_600_000_000,
                                         64'd7_700_000_000, 64'd8_000_000_000};
  localparam int unsigned COPY_BYTES[CASES] = '{67, 66, 61, 64};
  localparam longint WIRE_NS[CASES] = '{73, 72, 68, 71};
  localparam real QUOTED_NS[CASES] = '{90.12, 94.74, 88.31, 88.75};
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
  if (!$value$plusargs("frames=%d", frames)) frames = 80;
  tolerance = cbs_backlog_tolerance(frames, SETTLE_FRAMES);

  // 10G port with the identity priority map
  if (model.oper().port[PORT].speed != SPEED_10G || sched.speed[PORT] != SPEED_10G) begin
    tb_error($sformatf("port %0d is not a 10G port", PORT));
  end
  for (int pcp = 0; pcp < int'(NUM_TC); pcp++) begin
    if (model.oper().port[PORT].prio_map[pcp] != tc_t'(pcp)) begin
      tb_error($sformatf("port %0d maps PCP %0d to class %0d", PORT, pcp,
                         model.oper().port[PORT].prio_map[pcp]));
    end
  end
  port_bps = ct_wire::rate_mbps(sched.speed[PORT]) * 1_000_000;
  $display("shaper %0d on class %0d of port %0d", SHAPER, tc, PORT);

  for (int c = 0; c < int'(CASES); c++) begin
    longint charge_ns;
    real expected;

    cfg = ct_cbs_shaper::settings(3'(tc), IDLE_BPS[c], port_bps, MAX_FRAME_BITS, MAX_FRAME_BITS);
    charge_ns = ct_wire::frame_ns(int'(COPY_BYTES[c]), sched.speed[PORT]);
    expected = real'(charge_ns) * real'(longint'(cfg.idle_slope) + longint'(cfg.send_slope)) /
        real'(cfg.idle_slope);

    // register values and expected spacing against the figures worked by hand
    if (IDLE_BPS[c] == 64'd8_100_000_000 &&
        (cfg.idle_slope != 8_493_466 || cfg.send_slope != 1_992_294 || cfg.hi_credit != 9_993 ||
         cfg.lo_credit != 2_344)) begin
      tb_error($sformatf("8.1 Gb/s gives idle %0d send %0d high %0d low %0d", cfg.idle_slope,
                         cfg.send_slope, cfg.hi_credit, cfg.lo_credit));
    end
    if (charge_ns != WIRE_NS[c]) begin
      tb_error($sformatf("%0d bytes take %0d ns, expected %0d", COPY_BYTES[c], charge_ns,
                         WIRE_NS[c]));
    end
    if (expected < QUOTED_NS[c] - 0.005 || expected > QUOTED_NS[c] + 0.005) begin
      tb_error($sformatf("expected spacing %0.3f ns, worked as %0.2f", expected, QUOTED_NS[c]));
    end

    cbs_backlog_case(PORT, SOURCE, SHAPER, tc, cfg, COPY_BYTES[c], frames, SETTLE_FRAMES,
                     expected, tolerance);
  end

  $display("shaped frames: %0d credits and %0d starts checked", cbs_checked_credits,
           cbs_checked_starts);
  sched_check_class_counters();
  sched_report();
endtask
