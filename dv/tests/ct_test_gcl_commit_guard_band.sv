// Class 0 streams long frames up to a commit whose new list opens only class 7 first, so no
// class 0 frame may run past the effective time. The first round starts from no list, where
// class 7 is open before the effective time and its frame leaves at once. The second round starts
// from a list that keeps class 7 closed, so its frame waits and starts at the effective time.
task automatic test_gcl_commit_guard_band();
  localparam longint CYCLE_NS = 100_000;
  localparam longint EXPRESS_NS = 10_000;
  ct_gcl old_list;
  ct_gcl new_list;
  int unsigned waiting[NUM_PORTS];
  longint effective;

  sched_start();
  commit();
  for (int round = 0; round < 2; round++) begin
    if (round == 1) begin
      old_list = new(7_777, 0);
      old_list.add(GCL_SET_GATES, 8'h7f, 7_777);
      for (int port = 0; port < NUM_PORTS; port++) gcl_write(port, old_list);
      sched_commit_at(block_now + 20_000);
    end
    new_list = new(CYCLE_NS, 0);
    new_list.add(GCL_SET_GATES, 8'h80, EXPRESS_NS);
    new_list.add(GCL_SET_GATES, 8'h7f, CYCLE_NS - EXPRESS_NS);
    for (int port = 0; port < NUM_PORTS; port++) gcl_write(port, new_list);
    sched_arm(block_now + 40_000 + 3_331 * round, 0);
    effective = sched_effective_ns;

    // class 0 is backlogged across the effective time, class 7 arrives just before it
    wait_until_ns(effective - 30_000);
    for (int i = 0; i < 4; i++) begin
      for (int port = 0; port < NUM_PORTS; port++) void'(sched_send(port ^ 1, port, 0, 1518));
    end
    wait_until_ns(effective - 4_000);
    for (int port = 0; port < NUM_PORTS; port++) begin
      waiting[port] = sched_send((port == 0) ? 1 : 0, port, 7, 68);
    end
    wait_until_ns(effective + EXPRESS_NS);
    sched_check_all_starts();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (round == 1) begin
        sched_expect_first(waiting[port], effective, $sformatf("round 1 port %0d", port));
      end else if (!sched_seen.exists(waiting[port])) begin
        tb_error($sformatf("round 0 port %0d: class 7 frame %0d never started", port,
                           waiting[port]));
      end else if (sched_seen[waiting[port]].valid_cycle >= cycle_at(effective)) begin
        tb_error($sformatf("round 0 port %0d: class 7 frame %0d waited for the commit", port,
                           waiting[port]));
      end
    end
    sched_commit_done();
  end
  sched_drain(400_000);
  sched_report();
endtask
