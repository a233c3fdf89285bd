module tb_cbs;
  import ct_pkg::*;

  localparam int unsigned CLK_HALF_NS = 2;
  localparam int unsigned LAG = 7;
  localparam int unsigned BLOCK = 6;
  localparam int unsigned HISTORY = 64;
  localparam longint ONE_BIT = longint'(1) << CBS_FRAC_W;
  localparam longint WINDOW_MAX = 524_287;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  time_t now = '0;
  speed_e speed = SPEED_1G;
  cbs_cfg_t [NUM_SHAPERS-1:0] cfg = '0;
  logic [NUM_TC-1:0] gate = '1;
  logic [NUM_TC-1:0] backlog = '0;
  logic sel_valid = 1'b0;
  tc_t sel_tc = '0;
  len_t sel_len = '0;
  logic [NUM_TC-1:0] eligible;
  logic [NUM_SHAPERS-1:0][CBS_CREDIT_W-1:0] credit;

  always #(CLK_HALF_NS) clk = !clk;

  ct_cbs dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .now_i      (now),
      .speed_i    (speed),
      .cfg_i      (cfg),
      .gate_i     (gate),
      .backlog_i  (backlog),
      .sel_valid_i(sel_valid),
      .sel_tc_i   (sel_tc),
      .sel_len_i  (sel_len),
      .eligible_o (eligible),
      .credit_o   (credit)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint picoseconds = 0;

  // reference state of the credit rules, kept per cycle for the lagged compare
  longint model_credit[NUM_SHAPERS];
  longint model_window[NUM_SHAPERS];
  bit model_was_on[NUM_SHAPERS];
  int model_tc[NUM_SHAPERS];
  longint credit_log[NUM_SHAPERS][HISTORY];
  longint sel_log[NUM_TC];
  longint last_now = 0;
  longint quiet_until = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR %0d @%0t cycle %0d: %s", errors, $time, cycle, msg);
  endfunction

  function automatic longint rate_units(speed_e s);
    case (s)
      SPEED_10G: return 10 * ONE_BIT;
      SPEED_2G5: return 5 * ONE_BIT / 2;
      SPEED_1G: return ONE_BIT;
      default: return (ONE_BIT + 5) / 10;
    endcase
  endfunction

  // wire time as the guard band counts it, in ns, rounded up
  function automatic longint wire_time(int length, speed_e s);
    longint bytes;
    longint mbps;
    bytes = ((length < 60) ? 60 : length) + 24;
    case (s)
      SPEED_10G: mbps = 10_000;
      SPEED_2G5: mbps = 2_500;
      SPEED_1G: mbps = 1_000;
      default: mbps = 100;
    endcase
    return (bytes * 8_000 + mbps - 1) / mbps;
  endfunction

  function automatic bit shaper_on(int s);
    if (!cfg[s].enable) return 0;
    if (s == 1 && cfg[0].enable && cfg[0].tc == cfg[1].tc) return 0;
    return 1;
  endfunction

  function automatic longint max_of(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min_of(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // one cycle of the credit rules on the inputs presented in it
  function automatic void model_step(longint advance);
    for (int s = 0; s < NUM_SHAPERS; s++) begin
      longint high;
      longint low;
      longint sent;
      longint idle;
      int tc;
      tc   = int'(cfg[s].tc);
      high = longint'(cfg[s].hi_credit) * ONE_BIT;
      low  = -longint'(cfg[s].lo_credit) * ONE_BIT;
      if (!shaper_on(s)) begin
        model_credit[s] = 0;
        model_window[s] = 0;
        model_was_on[s] = 0;
        continue;
      end
      // the cycle of a restart only clears, or charges a selection from zero
      if (!model_was_on[s] || model_tc[s] != tc) begin
        model_was_on[s] = 1;
        model_tc[s] = tc;
        model_credit[s] = 0;
        model_window[s] = 0;
        if (!(sel_valid && int'(sel_tc) == tc)) continue;
      end
      if (sel_valid && int'(sel_tc) == tc) begin
        model_credit[s] = max_of(
            model_credit[s] - longint'(cfg[s].send_slope) * wire_time(int'(sel_len), speed), low);
        // the new window follows the one still running, and the advance of the selection
        // cycle is already part of them
        model_window[s] = min_of(model_window[s] + wire_time(int'(sel_len), speed) -
                                 (gate[tc] ? advance : 0), WINDOW_MAX);
        continue;
      end
      // a closed gate stops the window and the idle time alike
      sent = gate[tc] ? min_of(model_window[s], advance) : 0;
      model_window[s] -= sent;
      idle = gate[tc] ? advance - sent : 0;
      if (backlog[tc]) begin
        model_credit[s] = min_of(model_credit[s] + longint'(cfg[s].idle_slope) * idle, high);
      end else if (model_credit[s] < 0) begin
        model_credit[s] = min_of(model_credit[s] + longint'(cfg[s].idle_slope) * idle, 0);
      end else if (model_window[s] == 0) begin
        model_credit[s] = 0;
      end
    end
  endfunction

  function automatic void model_restart();
    for (int s = 0; s < NUM_SHAPERS; s++) begin
      model_credit[s] = 0;
      model_window[s] = 0;
    end
  endfunction

  // the design runs the same rules LAG cycles behind and blocks a class for BLOCK cycles after
  // it was selected
  function automatic void compare();
    longint past;
    if (cycle < quiet_until || cycle < LAG) return;
    past = cycle - LAG;
    for (int s = 0; s < NUM_SHAPERS; s++) begin
      longint seen;
      seen = longint'($signed(credit[s]));
      if (seen != credit_log[s][past%HISTORY]) begin
        fail($sformatf("shaper %0d credit %0d, expected %0d", s, seen,
                       credit_log[s][past%HISTORY]));
      end
      checks++;
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      bit expect_ok;
      expect_ok = 1;
      for (int s = 0; s < NUM_SHAPERS; s++) begin
        if (shaper_on(s) && int'(cfg[s].tc) == tc) begin
          expect_ok = (credit_log[s][past%HISTORY] >= 0) && (cycle - sel_log[tc] > BLOCK);
        end
      end
      if (eligible[tc] != expect_ok) begin
        fail($sformatf("class %0d eligible %0d, expected %0d", tc, eligible[tc], expect_ok));
      end
    end
  endfunction

  // one clock: inputs are set after the falling edge and sampled at the next rising edge
  task automatic step();
    longint advance;
    advance = longint'(now) - last_now;
    if (advance < 0 || advance > 31) advance = 0;
    model_step(advance);
    for (int s = 0; s < NUM_SHAPERS; s++) credit_log[s][cycle%HISTORY] = model_credit[s];
    if (sel_valid) sel_log[int'(sel_tc)] = cycle;
    last_now = longint'(now);
    @(negedge clk);
    cycle++;
    compare();
  endtask

  task automatic tick_time();
    picoseconds += 3125;
    now = time_t'(picoseconds / 1000);
  endtask

  function automatic cbs_cfg_t shaper(int tc, longint idle_units, speed_e s, int hi_bits,
                                      int lo_bits);
    cbs_cfg_t c;
    c.enable     = 1'b1;
    c.tc         = tc_t'(tc);
    c.idle_slope = CBS_SLOPE_W'(idle_units);
    c.send_slope = CBS_SLOPE_W'(rate_units(s) - idle_units);
    c.hi_credit  = CBS_LIMIT_W'(hi_bits);
    c.lo_credit  = CBS_LIMIT_W'(lo_bits);
    return c;
  endfunction

  // Both shapers are switched off first, so that the design restarts them even when their
  // enable and class do not change.
  task automatic reconfigure(cbs_cfg_t [NUM_SHAPERS-1:0] next);
    cbs_cfg_t [NUM_SHAPERS-1:0] off;
    off = cfg;
    for (int s = 0; s < NUM_SHAPERS; s++) off[s].enable = 1'b0;
    cfg = off;
    repeat (LAG + 2) begin
      tick_time();
      step();
    end
    for (int s = 0; s < NUM_SHAPERS; s++) begin
      off[s] = next[s];
      off[s].enable = 1'b0;
    end
    cfg = off;
    repeat (LAG + 2) begin
      tick_time();
      step();
    end
    cfg = next;
  endtask

  // a backlogged class taken whenever it may go: the selections come every W * P / I ns
  // the class is backlogged with its gate open and taken whenever it is eligible, until
  // max_count selections or max_cycles cycles, with the times of the first and last selection
  task automatic take_backlog(int tc, int length, int max_count, longint max_cycles,
                              output longint first, output longint last, output int count);
    longint stop;
    stop = cycle + max_cycles;
    gate = '1;
    backlog = '0;
    backlog[tc] = 1'b1;
    count = 0;
    first = 0;
    last = 0;
    while (count < max_count && cycle < stop) begin
      sel_valid = eligible[tc];
      sel_tc = tc_t'(tc);
      sel_len = len_t'(length);
      if (sel_valid) begin
        if (count == 0) first = picoseconds;
        last = picoseconds;
        count++;
      end
      tick_time();
      step();
    end
    sel_valid = 1'b0;
    backlog = '0;
  endtask

  task automatic test_rate(int tc, longint idle_units, int length);
    longint first;
    longint last;
    int count;
    real period;
    real expected;
    cbs_cfg_t [NUM_SHAPERS-1:0] next;
    next = '0;
    next[0] = shaper(tc, idle_units, speed, 100_000, 100_000);
    reconfigure(next);
    take_backlog(tc, length, 40_000, 40_000, first, last, count);
    period = real'(last - first) / 1000.0 / real'(count - 1);
    expected = real'(wire_time(length, speed)) * real'(rate_units(speed)) / real'(idle_units);
    if (count < 5) fail($sformatf("rate: only %0d selections", count));
    else if (period < expected * 0.99 || period > expected * 1.01 + 25.0) begin
      fail($sformatf("rate: period %0.1f ns, expected %0.1f ns", period, expected));
    end
    $display("rate class %0d speed %0d: %0d frames, period %0.1f ns, credit model %0.1f ns", tc,
             speed, count, period, expected);
    repeat (2 * LAG) begin
      tick_time();
      step();
    end
  endtask

  // A backlogged class taken whenever it may go, with limits per Annex L for 1,518-byte frames
  // that never bind here. Over many frames the selections must come every W * P / I ns to within
  // a sixteenth of a clock cycle per frame, compared as exact integers in picoseconds times slope
  // units.
  task automatic test_period(int tc, longint idle_units, int length, int frames);
    longint frame_ns;
    longint port_units;
    longint first;
    longint last;
    longint error;
    longint allowed;
    int count;
    cbs_cfg_t [NUM_SHAPERS-1:0] next;
    frame_ns = wire_time(length, speed);
    port_units = rate_units(speed);
    next = '0;
    next[0] = shaper(tc, idle_units, speed,
                     int'((12_336 * idle_units + port_units - 1) / port_units),
                     int'((12_336 * (port_units - idle_units) + port_units - 1) / port_units));
    reconfigure(next);
    take_backlog(tc, length, frames + 1,
                 2 * longint'(frames) * (frame_ns * port_units * 1000 / (idle_units * 3125) + 1)
                 + 1000, first, last, count);

    error = (last - first) * idle_units - longint'(count - 1) * frame_ns * port_units * 1000;
    allowed = longint'(count - 1) * idle_units * 3125 / 16;
    if (count <= frames) begin
      fail($sformatf("period: only %0d of %0d frames selected", count, frames + 1));
    end else if (error > allowed || error < -allowed) begin
      fail($sformatf("period: %0d frames of %0d ns at I %0d took %0.3f ns each, rule %0.3f ns",
                     count - 1, frame_ns, idle_units,
                     real'(last - first) / 1000.0 / real'(count - 1),
                     real'(frame_ns * port_units) / real'(idle_units)));
    end
    $display("period class %0d speed %0d: %0d frames, %0.3f ns each, rule %0.3f ns", tc, speed,
             count - 1, real'(last - first) / 1000.0 / real'(count - 1),
             real'(frame_ns * port_units) / real'(idle_units));
    repeat (2 * LAG) begin
      tick_time();
      step();
    end
  endtask

  // a class held back until its credit reaches the high limit then sends a burst of
  // floor(H / (S * W)) + 1 frames back to back
  task automatic test_burst(int tc, longint idle_units, int length, int hi_bits);
    int burst;
    int expected;
    longint charge;
    cbs_cfg_t [NUM_SHAPERS-1:0] next;
    next = '0;
    next[1] = shaper(tc, idle_units, speed, hi_bits, 200_000);
    reconfigure(next);
    gate = '1;
    backlog = '0;
    backlog[tc] = 1'b1;
    charge = longint'(next[1].send_slope) * wire_time(length, speed);
    repeat (int'((longint'(hi_bits) * ONE_BIT / idle_units) / 3) + 50) begin
      tick_time();
      step();
    end
    if (longint'($signed(credit[1])) != longint'(hi_bits) * ONE_BIT) begin
      fail($sformatf("burst: credit %0d did not reach the high limit", $signed(credit[1])));
    end
    burst = 0;
    expected = int'(longint'(hi_bits) * ONE_BIT / charge) + 1;
    repeat (expected * (BLOCK + 2) + 40) begin
      sel_valid = eligible[tc];
      sel_tc = tc_t'(tc);
      sel_len = len_t'(length);
      if (sel_valid) burst++;
      tick_time();
      step();
    end
    sel_valid = 1'b0;
    if (burst != expected) fail($sformatf("burst of %0d frames, expected %0d", burst, expected));
    $display("burst class %0d: %0d frames", tc, burst);
    backlog = '0;
    repeat (2 * LAG) begin
      tick_time();
      step();
    end
  endtask

  // idle slopes of half the port rate or more, so that a backlogged class is chosen often
  function automatic cbs_cfg_t random_shaper(int tc, speed_e s);
    cbs_cfg_t c;
    c = shaper(tc, longint'($urandom_range(int'(rate_units(s) / 2), int'(rate_units(s) * 15 / 16))),
               s, $urandom_range(0, 40_000), $urandom_range(0, 40_000));
    if ($urandom_range(2) == 0) c.hi_credit = CBS_LIMIT_W'($urandom_range(0, 3_000));
    if ($urandom_range(2) == 0) c.lo_credit = CBS_LIMIT_W'($urandom_range(0, 3_000));
    return c;
  endfunction

  // one cycle of load on two backlogged shaped classes, each taken at most every other time
  // it may go
  task automatic load_cycle(int tc0, int tc1, ref int picks, ref longint last_pick);
    if ($urandom_range(300) == 0) gate[($urandom_range(1) == 0) ? tc0 : tc1] ^= 1'b1;
    if ($urandom_range(400) == 0) backlog[tc1] ^= 1'b1;
    sel_valid = 1'b0;
    for (int pick = 0; pick < 2; pick++) begin
      int tc;
      tc = (pick == 0) ? tc0 : tc1;
      if (!sel_valid && eligible[tc] && backlog[tc] && $urandom_range(9) < 7) begin
        sel_valid = 1'b1;
        sel_tc = tc_t'(tc);
        sel_len = len_t'(($urandom_range(7) == 0) ? $urandom_range(14, 1600) :
                                                    $urandom_range(14, 200));
      end
    end
    if (sel_valid) begin
      picks++;
      last_pick = cycle;
    end
    tick_time();
    step();
  endtask

  // New slopes and limits (and at times a new speed) committed while two backlogged shaped
  // classes are being selected. Each set takes effect at a clock edge, as at a flip, and the
  // model applies it from the first cycle it is presented in, so the per-cycle compare covers
  // the rules in flight in the pipeline when the parameters change. Most flips come 0 to 7
  // cycles after a selection, so that its charge is still in the pipeline.
  task automatic test_flip(int flips);
    cbs_cfg_t [NUM_SHAPERS-1:0] next;
    int tc0;
    int tc1;
    int picks;
    int in_flight;
    int speed_changes;
    longint last_pick;
    picks = 0;
    in_flight = 0;
    speed_changes = 0;
    last_pick = -100;
    tc0 = $urandom_range(NUM_TC - 1);
    tc1 = (tc0 + 1 + $urandom_range(NUM_TC - 2)) % NUM_TC;
    next = '0;
    next[0] = random_shaper(tc0, speed);
    next[1] = random_shaper(tc1, speed);
    reconfigure(next);
    gate = '1;
    backlog = '0;
    backlog[tc0] = 1'b1;
    backlog[tc1] = 1'b1;
    for (int f = 0; f < flips; f++) begin
      longint since;
      repeat ($urandom_range(12, 60)) load_cycle(tc0, tc1, picks, last_pick);
      since = cycle;
      if ($urandom_range(4) != 0) begin
        while (last_pick < since && cycle < since + 4_000) load_cycle(tc0, tc1, picks, last_pick);
        repeat ($urandom_range(0, LAG)) load_cycle(tc0, tc1, picks, last_pick);
      end

      // the flip, with enable and class kept so that no shaper restarts
      if (cycle - last_pick <= LAG) in_flight++;
      if ($urandom_range(3) == 0) begin
        speed = ($urandom_range(1) == 0) ? SPEED_10G : SPEED_2G5;
        speed_changes++;
      end
      next = cfg;
      for (int s = 0; s < NUM_SHAPERS; s++) next[s] = random_shaper(int'(cfg[s].tc), speed);
      cfg = next;
    end
    sel_valid = 1'b0;
    backlog = '0;
    gate = '1;
    repeat (2 * LAG) begin
      tick_time();
      step();
    end
    if (picks < flips || in_flight < flips / 2) begin
      fail($sformatf("flip: %0d selections, %0d of %0d flips with a charge in flight", picks,
                     in_flight, flips));
    end
    $display("flip: %0d flips, %0d with a charge in flight, %0d speed changes, %0d selections",
             flips, in_flight, speed_changes, picks);
  endtask

  // random gates, queues, selections, time steps and both shapers against the rules
  task automatic test_random(int cycles);
    cbs_cfg_t [NUM_SHAPERS-1:0] next;
    int picks = 0;
    int tc0;
    int tc1;
    tc0 = $urandom_range(NUM_TC - 1);
    tc1 = $urandom_range(NUM_TC - 1);
    next = '0;
    next[0] = shaper(tc0, longint'($urandom_range(1000, int'(rate_units(speed) - 1000))), speed,
                     $urandom_range(0, 40_000), $urandom_range(0, 40_000));
    next[1] = shaper(tc1, longint'($urandom_range(1000, int'(rate_units(speed) - 1000))), speed,
                     $urandom_range(0, 40_000), $urandom_range(0, 40_000));
    if ($urandom_range(3) == 0) next[1].send_slope = CBS_SLOPE_W'($urandom);
    reconfigure(next);
    repeat (cycles) begin
      if ($urandom_range(200) == 0) gate[$urandom_range(NUM_TC-1)] ^= 1'b1;
      if ($urandom_range(300) == 0) backlog[$urandom_range(NUM_TC-1)] ^= 1'b1;
      sel_valid = 1'b0;
      if ($urandom_range(20) == 0) begin
        int tc;
        tc = $urandom_range(NUM_TC - 1);
        if (eligible[tc] && (backlog[tc] || $urandom_range(3) == 0)) begin
          sel_valid = 1'b1;
          sel_tc = tc_t'(tc);
          sel_len = len_t'($urandom_range(14, 2100));
          picks++;
        end
      end
      case ($urandom_range(5000))
        0: begin
          picoseconds += longint'($urandom_range(40_000, 900_000));
          now = time_t'(picoseconds / 1000);
        end
        1: begin
          picoseconds -= longint'($urandom_range(1_000, 90_000));
          now = time_t'(picoseconds / 1000);
        end
        2: now = now;
        default: tick_time();
      endcase
      step();
    end
    sel_valid = 1'b0;
    $display("random: %0d selections", picks);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int tc = 0; tc < NUM_TC; tc++) sel_log[tc] = -100;
    model_restart();
    picoseconds = 1_000_000;
    now = time_t'(picoseconds / 1000);
    last_now = longint'(now);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    quiet_until = LAG;

    speed = SPEED_1G;
    test_rate(5, ONE_BIT / 4, 200);
    speed = SPEED_10G;
    test_rate(2, 3 * ONE_BIT, 64);
    speed = SPEED_100M;
    test_rate(7, ONE_BIT / 20, 60);
    speed = SPEED_10G;
    test_period(4, 7_549_747, 61, 1000);
    test_period(2, 8_493_466, 67, 1000);
    test_period(1, 5 * ONE_BIT, 101, 800);
    test_period(3, 5 * ONE_BIT, 111, 800);
    speed = SPEED_2G5;
    test_period(6, 9 * rate_units(SPEED_2G5) / 10, 60, 800);
    test_burst(3, ONE_BIT / 2, 300, 12_000);
    speed = SPEED_1G;
    test_burst(6, ONE_BIT / 10, 1500, 40_000);
    speed = SPEED_10G;
    test_flip(300);
    for (int round = 0; round < 8; round++) begin
      speed = speed_e'($urandom_range(3));
      test_random(20_000);
    end

    if (errors == 0 && checks > 100_000) begin
      $display("PASS tx cbs seed %0d: %0d credit compares", seed, checks);
    end else begin
      $display("FAIL tx cbs seed %0d: %0d errors, %0d compares", seed, errors, checks);
    end
    $finish;
  end

endmodule
