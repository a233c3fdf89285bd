// The PTP time jumps forward, once by a second and once by 40 ns, which is also a step. Every
// list must restart on its own grid at or after the new time plus 1,000 ns, so class 7 opens
// at the grid points after the restart and nowhere else.
task automatic test_gcl_time_step_forward();
  localparam longint CYCLE_NS = 20_000;
  localparam longint OPEN_NS = 5_000;
  localparam longint STEP_NS[2] = '{1_000_123_457, 40};
  ct_gcl list;
  longint before_ns;
  longint after_ns;
  longint grid;
  longint restart;
  int unsigned waiting[NUM_PORTS];

  sched_start();
  list = new(CYCLE_NS, 0);
  list.add(GCL_SET_GATES, 8'h80, OPEN_NS);
  list.add(GCL_SET_GATES, 8'h0f, CYCLE_NS - OPEN_NS);
  for (int port = 0; port < NUM_PORTS; port++) gcl_write(port, list);
  sched_commit_at(block_now + 20_000);
  sched_commit_done();
  grid = sched_effective_ns;

  foreach (STEP_NS[round]) begin
    for (int i = 0; i < 4; i++) begin
      for (int port = 0; port < NUM_PORTS; port++) void'(sched_send(port ^ 1, port, i, 300));
    end
    wait_cycles(1000 + 37 * round);
    before_ns = block_now;
    u_ptp.jump(STEP_NS[round]);
    wait_cycles(60);
    after_ns = block_now;
    sched.time_step(before_ns, after_ns);

    // the first opening after the restart, with room to queue class 7 ahead of it
    restart = grid + ((after_ns + longint'(GCL_RESTART_LEAD_NS) - grid + CYCLE_NS - 1) /
                      CYCLE_NS) * CYCLE_NS;
    if (restart - after_ns < 4_000) restart += CYCLE_NS;
    wait_until_ns(restart - 3_000);
    for (int port = 0; port < NUM_PORTS; port++) begin
      waiting[port] = sched_send((port == 0) ? 1 : 0, port, 7, 120);
    end
    wait_until_ns(restart + CYCLE_NS);
    sched_check_all_starts();
    for (int port = 0; port < NUM_PORTS; port++) begin
      sched_expect_first(waiting[port], restart, $sformatf("step %0d port %0d", round, port));
    end
  end
  sched_drain(400_000);
  sched_report();
endtask
