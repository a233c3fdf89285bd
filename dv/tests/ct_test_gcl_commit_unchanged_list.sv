// A commit that writes only the list of port 2 must leave the running lists of ports 3 to 7
// alone: class 7 keeps opening on their old grid, not at the effective time.
task automatic test_gcl_commit_unchanged_list();
  localparam longint CYCLE_NS = 30_000;
  localparam longint OPEN_NS = 5_000;
  localparam longint INTO_CYCLE_NS = 12_345;
  localparam int unsigned CHANGED = 2;
  ct_gcl list;
  longint grid;
  longint effective;
  longint next_open;
  int unsigned waiting[NUM_PORTS];

  sched_start();
  list = new(CYCLE_NS, 0);
  list.add(GCL_SET_GATES, 8'h80, OPEN_NS);
  list.add(GCL_SET_GATES, 8'h01, CYCLE_NS - OPEN_NS);
  for (int port = CHANGED; port < NUM_PORTS; port++) gcl_write(port, list);
  sched_commit_at(block_now + 20_000);
  grid = sched_effective_ns;

  list = new(20_000, 0);
  list.add(GCL_SET_GATES, 8'h02, 10_000);
  list.add(GCL_SET_GATES, 8'h80, 10_000);
  gcl_write(CHANGED, list);
  effective = grid + ((block_now + 30_000 - grid) / CYCLE_NS) * CYCLE_NS + INTO_CYCLE_NS;
  sched_arm(effective, 0);
  next_open = grid + ((effective - grid) / CYCLE_NS + 1) * CYCLE_NS;

  // class 7 waits from just before the effective time
  wait_until_ns(effective - 3_000);
  for (int port = CHANGED; port < NUM_PORTS; port++) begin
    waiting[port] = sched_send((port % 2 == 0) ? 1 : 0, port, 7, 100 + 10 * port);
  end
  wait_until_ns(next_open + 2 * CYCLE_NS);
  sched_check_all_starts();
  sched_expect_first(waiting[CHANGED], effective + 10_000, "changed list");
  for (int port = CHANGED + 1; port < NUM_PORTS; port++) begin
    sched_expect_first(waiting[port], next_open, $sformatf("port %0d unwritten", port));
  end
  sched_commit_done();
  sched_drain(400_000);
  sched_report();
endtask
