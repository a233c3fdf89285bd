// new lists on all eight ports in one commit: class 7, closed under the old lists, opens at the
// effective time on every port while class 0 closes there
task automatic test_gcl_commit_all_ports();
  localparam int unsigned ROUNDS = 3;
  localparam longint CYCLE_NS = 10_000;
  localparam int unsigned HIGH = 7;
  localparam int unsigned LOW = 0;
  ct_gcl closed_high;
  ct_gcl open_high;
  int unsigned first[NUM_PORTS];
  longint effective;

  sched_start();
  closed_high = new(CYCLE_NS, 0);
  closed_high.add(GCL_SET_GATES, 8'h7f, CYCLE_NS);
  for (int port = 0; port < NUM_PORTS; port++) gcl_write(port, closed_high);
  sched_commit_at(block_now + 20_000);

  for (int round = 0; round < ROUNDS; round++) begin
    // class 7 waits behind its closed gate
    for (int port = 0; port < NUM_PORTS; port++) begin
      first[port] = sched_send(port ^ 1, port, HIGH, 200 + 50 * round);
      void'(sched_send(port ^ 1, port, HIGH, 300));
    end
    open_high = new(CYCLE_NS + 1000 * round, 0);
    open_high.add(GCL_SET_GATES, 8'h80, 4_000);
    open_high.add(GCL_SET_GATES, 8'h01, CYCLE_NS + 1000 * round - 4_000);
    for (int port = 0; port < NUM_PORTS; port++) gcl_write(port, open_high);

    // an effective time off every grid of the old lists
    sched_arm(block_now + 30_000 + 1_237 * round, 0);
    effective = sched_effective_ns;

    // class 0 keeps the line busy up to the change
    wait_until_ns(effective - 12_000);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int i = 0; i < 6; i++) begin
        void'(sched_send(port ^ 1, port, LOW, (port < 2) ? 1500 : 400 + 150 * i));
      end
    end
    wait_until_ns(effective + 20_000);
    sched_check_all_starts();
    for (int port = 0; port < NUM_PORTS; port++) begin
      sched_expect_first(first[port], effective, $sformatf("round %0d port %0d", round, port));
    end
    sched_commit_done();

    // back to class 7 closed for the next round
    for (int port = 0; port < NUM_PORTS; port++) gcl_write(port, closed_high);
    sched_commit_at(block_now + 10_000);
  end
  sched_drain(400_000);
  sched_report();
endtask
