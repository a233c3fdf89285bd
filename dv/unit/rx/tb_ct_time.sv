`timescale 1ns / 1ps

module tb_ct_time;
  import ct_pkg::*;

  localparam longint unsigned NS_SECOND = 64'd1_000_000_000;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned STEP_WINDOW = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PTP_W-1:0] ptp_time;
  time_t now;
  time_t now_next;
  time_t now_next_q;
  bit now_next_seen = 1'b0;
  logic step;
  logic valid;

  always #1.5625 clk = ~clk;

  ct_time u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ptp_time_i(ptp_time),
      .now_o     (now),
      .now_next_o(now_next),
      .step_o    (step),
      .valid_o   (valid)
  );

  // the next block time is the block time of the following cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      now_next_seen <= 1'b0;
    end else begin
      if (now_next_seen && (now != now_next_q)) begin
        $error("now %0d, next value given a cycle before %0d", now, now_next_q);
        errors++;
      end
      now_next_q    <= now_next;
      now_next_seen <= 1'b1;
    end
  end

  // time source
  longint unsigned sec;
  longint unsigned ns;
  longint unsigned history[$];
  int unsigned errors = 0;
  int unsigned steps_seen = 0;
  int unsigned steps_made = 0;
  int unsigned cycle = 0;
  int unsigned settle_until = 0;
  int unsigned pattern = 0;
  bit checking = 1'b0;
  bit was_valid = 1'b0;
  time_t last_now;

  function automatic longint unsigned exact(input longint unsigned s, input longint unsigned n);
    longint unsigned product = 0;
    // schoolbook decimal: seconds times ten nine times, independent of the design's shift-add
    product = s;
    for (int i = 0; i < 9; i++) begin
      product = product * 10;
    end
    return product + n;
  endfunction

  function automatic void put_time();
    ptp_time = {sec[47:0], ns[31:0]};
  endfunction

  task automatic advance(input int unsigned delta);
    ns = ns + delta;
    if (ns >= NS_SECOND) begin
      ns  = ns - NS_SECOND;
      sec = sec + 1;
    end
  endtask

  task automatic jump_to(input longint unsigned new_sec, input longint unsigned new_ns);
    sec = new_sec;
    ns  = new_ns;
    steps_made++;
    settle_until = cycle + STEP_WINDOW;
  endtask

  // one cycle of normal advance, 3/3/3/4 with an occasional servo correction
  task automatic tick_normal();
    int unsigned delta;
    delta = ((pattern % 4) == 3) ? 4 : 3;
    pattern++;
    if ($urandom_range(0, 49) == 0) begin
      delta = $urandom_range(1, 16);
    end
    advance(delta);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
  end

  // checker
  always @(negedge clk) begin
    if (rst_n) begin
      if (was_valid && !valid) begin
        $error("valid fell at cycle %0d", cycle);
        errors++;
      end
      if (step) begin
        steps_seen++;
        if (!valid) begin
          $error("step without valid");
          errors++;
        end
        settle_until = cycle;
      end
      if (valid && was_valid && !step && (now < last_now)) begin
        $error("time ran backwards without a step: %0d -> %0d", last_now, now);
        errors++;
      end
      // during a recompute the count keeps running
      if (valid && was_valid && !step && (cycle <= settle_until) &&
          ((now - last_now) == 0 || (now - last_now) > 16)) begin
        $error("cycle %0d: advance %0d during a recompute", cycle, now - last_now);
        errors++;
      end
      if (valid && checking && (cycle > settle_until) && (history.size() > LATENCY)) begin
        if (now !== history[history.size()-1-LATENCY]) begin
          $error("cycle %0d now %0d expected %0d", cycle, now, history[history.size()-1-LATENCY]);
          errors++;
        end
      end
      was_valid = valid;
      last_now  = now;
    end
  end

  // sample the source as the design sees it at each rising edge
  always @(posedge clk) begin
    history.push_back(exact(64'(ptp_time[PTP_W-1:32]), 64'(ptp_time[31:0])));
    if (history.size() > 16) begin
      void'(history.pop_front());
    end
  end

  task automatic run_normal(input int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      #0.1;
      tick_normal();
      put_time();
    end
  endtask

  task automatic run_jump(input longint signed delta);
    longint unsigned total;
    total = exact(sec, ns) + longint'(delta);
    @(posedge clk);
    #0.1;
    jump_to(total / NS_SECOND, total % NS_SECOND);
    put_time();
    run_normal(STEP_WINDOW + 10);
  endtask

  initial begin
    int unsigned wait_cycles;
    sec = 48'd1_766_000_000;
    ns  = NS_SECOND - 2000;
    put_time();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // first exact value
    wait_cycles = 0;
    while (!valid && (wait_cycles < STEP_WINDOW)) begin
      @(posedge clk);
      #0.1;
      tick_normal();
      put_time();
      wait_cycles++;
    end
    if (!valid) begin
      $error("valid not raised after reset");
      errors++;
    end
    settle_until = cycle;
    checking = 1'b1;
    if (steps_seen != 0) begin
      $error("step pulsed on the first value after reset");
      errors++;
    end

    // normal advance across second wraps
    run_normal(3000);
    run_jump(NS_SECOND - 1000 - longint'(ns));
    run_normal(400);

    // largest normal advance and an exact wrap by 16
    @(posedge clk);
    #0.1;
    advance(16);
    put_time();
    run_normal(20);
    @(posedge clk);
    #0.1;
    ns = NS_SECOND - 16;
    put_time();
    steps_made++;
    settle_until = cycle + STEP_WINDOW;
    run_normal(STEP_WINDOW + 5);
    @(posedge clk);
    #0.1;
    advance(16);
    put_time();
    run_normal(20);

    // forward steps
    run_jump(17);
    run_jump(5 * NS_SECOND + 123_456_789);
    run_jump(NS_SECOND);
    run_jump(NS_SECOND - 1000 - longint'(ns));
    run_jump(1000);

    // backward steps
    run_jump(-10);
    run_jump(-1);
    run_jump(-NS_SECOND);
    run_jump(-3 * NS_SECOND - 77);

    // a second step during the recompute merges into one load
    @(posedge clk);
    #0.1;
    jump_to(sec + 100, 5);
    put_time();
    run_normal(10);
    @(posedge clk);
    #0.1;
    jump_to(sec - 50, 500_000_000);
    steps_made--;
    put_time();
    run_normal(STEP_WINDOW + 10);

    // reset in mid-recompute, then start again
    @(posedge clk);
    #0.1;
    jump_to(sec + 7, 7);
    put_time();
    run_normal(20);
    rst_n = 1'b0;
    was_valid = 1'b0;
    checking = 1'b0;
    steps_made--;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    if (valid || step) begin
      $error("outputs not cleared by reset");
      errors++;
    end
    wait_cycles = 0;
    while (!valid && (wait_cycles < STEP_WINDOW)) begin
      @(posedge clk);
      #0.1;
      tick_normal();
      put_time();
      wait_cycles++;
    end
    if (!valid) begin
      $error("valid not raised after the second reset");
      errors++;
    end
    settle_until = cycle;
    checking = 1'b1;
    run_normal(500);

    if (steps_seen != steps_made) begin
      $error("step pulses %0d, expected %0d", steps_seen, steps_made);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_ct_time (%0d steps)", steps_seen);
    end else begin
      $display("FAIL tb_ct_time: %0d errors", errors);
    end
    $finish;
  end

endmodule
