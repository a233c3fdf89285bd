// The MAC stalls tready, so a frame chosen ahead of its window often finds the line busy and
// starts late. Every first beat must still pass a fresh gate and guard band check when it
// becomes valid, and every frame must leave in a window where it fits.
task automatic test_gcl_late_start();
  localparam longint WINDOW_NS = 10_000;
  localparam int unsigned CYCLES = 8;
  localparam int unsigned FIRST = 2;
  localparam int unsigned LAST = 5;
  ct_gcl list;
  int unsigned frames;

  sched_start();
  list = new(4 * WINDOW_NS, 0);
  for (int tc = 0; tc < 4; tc++) list.add(GCL_SET_GATES, NUM_TC'(1) << tc, WINDOW_NS);
  for (int port = FIRST; port <= LAST; port++) begin
    gcl_write(port, list);
    tx_backpressure_percent[port] = 20 + 10 * (port - FIRST);
  end
  sched_commit_at(block_now + 20_000);

  frames = 0;
  for (int c = 0; c < CYCLES; c++) begin
    for (int port = FIRST; port <= LAST; port++) begin
      for (int tc = 0; tc < 4; tc++) begin
        void'(sched_send(port % 2, port, tc, $urandom_range(1000, 64)));
        frames++;
      end
    end
    wait_until_ns(sched_effective_ns + (64'(c) + 1) * 4 * WINDOW_NS);
    sched_check_all_starts();
  end
  sched_drain(2_000_000);
  $display("frames sent under backpressure: %0d of %0d", sched_checked, frames);
  sched_report();
endtask
