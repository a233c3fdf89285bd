// Lists of 128 ns and 256 ns segments on four 1G ports, each starting with a set-and-hold entry
// after five set-gate-states entries and a release six entries later, then a random tail. A
// hold advance of 600 ns and a release advance of 520 ns reach across more than four segments,
// and hold_o is compared with the model in every cycle. A commit with an advance of 641 ns is
// refused and changes nothing. Advances of 200 ns and 600 ns then take the other rule of
// hold_o, where both advanced times must be held.
function automatic ct_gcl hold_short_list();
  ct_gcl list;
  longint cycle_ns;
  int unsigned tail;
  list = new(0, 0);
  list.add(GCL_SET_AND_RELEASE, 8'h03, 128);
  for (int i = 0; i < 5; i++) list.add(GCL_SET_GATES, 8'h01 | NUM_TC'($urandom), 128);
  list.add(GCL_SET_AND_HOLD, 8'h81, 128);
  for (int i = 0; i < 5; i++) list.add(GCL_SET_GATES, 8'h01 | NUM_TC'($urandom), 128);
  list.add(GCL_SET_AND_RELEASE, 8'h03, 128);
  tail = $urandom_range(32, 16);
  for (int i = 0; i < int'(tail); i++) begin
    int unsigned pick;
    gcl_op_e op;
    pick = $urandom_range(9);
    op = (pick < 6) ? GCL_SET_GATES : (pick < 8) ? GCL_SET_AND_HOLD : GCL_SET_AND_RELEASE;
    list.add(op, 8'h01 | NUM_TC'($urandom), 128 * longint'($urandom_range(2, 1)));
  end
  cycle_ns = 0;
  foreach (list.entry[i]) cycle_ns += longint'(list.entry[i].interval);
  list.cycle_ns = cycle_ns;
  return list;
endfunction

task automatic test_gcl_hold_short_segments();
  localparam int unsigned FIRST_PORT = 2;
  localparam int unsigned LAST_PORT = 5;
  localparam int unsigned REFUSED_PORT = 3;
  localparam int unsigned PHASE_CYCLES = 6;
  localparam int unsigned FRAMES = 8;
  localparam int unsigned WIDE_HOLD_NS = 600;
  localparam int unsigned WIDE_RELEASE_NS = 520;
  localparam int unsigned NARROW_HOLD_NS = 200;
  localparam int unsigned NARROW_RELEASE_NS = 600;
  localparam longint SETTLE_NS = 100;
  ct_gcl list[NUM_PORTS];
  longint longest;
  longint unsigned from_cycle;
  int unsigned compared[NUM_PORTS];
  int unsigned edges[NUM_PORTS];
  logic [APB_DW-1:0] count;
  logic [APB_DW-1:0] value;

  sched_start();
  longest = 0;
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    list[port] = hold_short_list();
    if (list[port].cycle_ns > longest) longest = list[port].cycle_ns;
    if (ct_window::refused(list[port])) tb_error($sformatf("port %0d: the model refuses the list",
                                                           port));
    gcl_write(port, list[port]);
    hold_advance_write(port, WIDE_HOLD_NS, WIDE_RELEASE_NS);
    $display("port %0d list %s", port, list[port].describe());
  end
  sched_commit_at(block_now + 20_000);
  from_cycle = cycle_at(sched_effective_ns);
  foreach (compared[port]) begin
    compared[port] = 0;
    edges[port] = hold_edges[port].size();
  end

  // wide advances, with a little traffic on class 0, open in every segment
  for (int i = 0; i < int'(FRAMES); i++) begin
    for (int port = FIRST_PORT; port <= LAST_PORT; port++) void'(sched_send(port % 2, port, 0, 200));
  end
  wait_until_ns(sched_effective_ns + PHASE_CYCLES * longest);

  // an advance over the bound refuses the ARM at once, and the lists and hold_o go on
  hold_advance_write(REFUSED_PORT, 641, WIDE_RELEASE_NS);
  u_apb.read_ok(REG_COMMIT_COUNT, count);
  sched_arm_refused(block_now + 30_000, port_mask_t'(1) << REFUSED_PORT, 1'b1,
                    "advance of 641 ns");
  wait_until_ns(block_now + 2 * longest);
  u_apb.read_ok(REG_COMMIT_COUNT, value);
  if (value != count) tb_error($sformatf("COMMIT_COUNT %0d after the refusal, was %0d", value,
                                         count));
  sched_check_all_starts();
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    compared[port] += sched_check_hold(port, from_cycle, block_cycle - 4);
  end

  // narrow hold and wide release, committed without a list, from the flip on
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    hold_advance_write(port, NARROW_HOLD_NS, NARROW_RELEASE_NS);
  end
  sched_commit_at(block_now + 20_000);
  from_cycle = cycle_at(sched_effective_ns + SETTLE_NS);
  for (int i = 0; i < int'(FRAMES); i++) begin
    for (int port = FIRST_PORT; port <= LAST_PORT; port++) void'(sched_send(port % 2, port, 0, 200));
  end
  wait_until_ns(sched_effective_ns + PHASE_CYCLES * longest);
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    compared[port] += sched_check_hold(port, from_cycle, block_cycle - 4);
    edges[port] = hold_edges[port].size() - edges[port];
    $display("port %0d: hold_o compared in %0d cycles, %0d edges", port, compared[port],
             edges[port]);
    if (compared[port] == 0 || edges[port] < 4 * PHASE_CYCLES) begin
      tb_error($sformatf("port %0d: hold_o compared in %0d cycles with %0d edges", port,
                         compared[port], edges[port]));
    end
  end

  sched_drain(400_000);
  sched_report();
endtask
