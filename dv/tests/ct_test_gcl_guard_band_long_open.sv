// A 100 us cycle of twenty 5 us entries keeps class 0 open in every one of them, with class 1
// open in every other. Frames of 1,514 bytes (12.3 us on a 1G port) span several entries and
// must flow at line rate, because a boundary where the class stays open is not a close.
task automatic test_gcl_guard_band_long_open();
  localparam longint ENTRY_NS = 5_000;
  localparam int unsigned ENTRIES = 20;
  localparam int unsigned FRAMES = 24;
  localparam int unsigned BYTES = 1514;
  ct_gcl list;
  longint first_ns[NUM_PORTS];
  longint last_ns[NUM_PORTS];
  int unsigned count[NUM_PORTS];
  longint budget;

  sched_start();
  list = new(ENTRIES * ENTRY_NS, 0);
  for (int i = 0; i < ENTRIES; i++) list.add(GCL_SET_GATES, (i % 2 != 0) ? 8'h03 : 8'h01, ENTRY_NS);
  for (int port = 2; port < NUM_PORTS; port++) gcl_write(port, list);
  sched_commit_at(block_now + 20_000);

  // the 10G ports feed the 1G ports faster than they drain
  for (int i = 0; i < FRAMES; i++) begin
    for (int port = 2; port < NUM_PORTS; port++) void'(sched_send(port % 2, port, 0, BYTES + 4));
  end
  sched_drain(2_000_000);

  // back to back at line rate, apart from the cycles of each start check
  budget = (longint'(FRAMES) - 1) * (ct_wire::frame_ns(BYTES, SPEED_1G) + 64);
  for (int port = 2; port < NUM_PORTS; port++) begin
    count[port] = 0;
    foreach (sched_by_class[port][0][i]) begin
      if (count[port] == 0) first_ns[port] = sched_by_class[port][0][i].valid_ns;
      last_ns[port] = sched_by_class[port][0][i].valid_ns;
      count[port]++;
    end
    if (count[port] != FRAMES) begin
      tb_error($sformatf("port %0d: %0d frames of class 0 sent, expected %0d", port, count[port],
                         FRAMES));
    end else if (last_ns[port] - first_ns[port] > budget) begin
      tb_error($sformatf("port %0d: %0d frames took %0d ns from first to last start, line rate %0d",
                         port, FRAMES, last_ns[port] - first_ns[port], budget));
    end
  end
  sched_report();
endtask
