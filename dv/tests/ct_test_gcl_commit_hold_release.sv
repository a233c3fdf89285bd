// The commit lands inside a set-and-hold window. hold_o must take the state of the new list's
// first segment, released ahead of the effective time by the release advance, or kept where
// the new list holds. Preemptable frames must flow again once released.
task automatic test_gcl_commit_hold_release();
  localparam longint CYCLE_NS = 100_000;
  localparam longint RELEASED_NS = 50_000;
  localparam int unsigned HOLD_ADV_NS = 640;
  localparam int unsigned REL_ADV_NS = 400;
  localparam gcl_op_e FIRST_OP[3] = '{GCL_SET_GATES, GCL_SET_AND_RELEASE, GCL_SET_AND_HOLD};
  ct_gcl list;
  longint unsigned from_cycle;
  int unsigned compared;

  sched_start();
  for (int port = 2; port < 5; port++) begin
    u_apb.port_write(port, REG_PORT_PREEMPT, 32'h0f);
    hold_advance_write(port, HOLD_ADV_NS, REL_ADV_NS);
    list = new(CYCLE_NS, 0);
    list.add(GCL_SET_AND_RELEASE, 8'h0f, RELEASED_NS);
    list.add(GCL_SET_AND_HOLD, 8'h80, CYCLE_NS - RELEASED_NS);
    gcl_write(port, list);
  end
  sched_commit_at(block_now + 20_000);
  from_cycle = cycle_at(sched_effective_ns);

  // new lists land 25 us into the held half of a cycle
  for (int port = 2; port < 5; port++) begin
    list = new(30_000, 0);
    list.add(FIRST_OP[port-2], 8'h8f, 20_000);
    list.add(GCL_SET_AND_RELEASE, 8'h0f, 10_000);
    gcl_write(port, list);
  end
  sched_arm(sched_effective_ns + 2 * CYCLE_NS + RELEASED_NS + 25_000, 0);
  for (int i = 0; i < 12; i++) begin
    for (int port = 2; port < 5; port++) void'(sched_send(0, port, i % 4, 200 + 100 * i));
  end
  wait_until_ns(sched_effective_ns + 3 * 30_000);
  sched_check_all_starts();
  for (int port = 2; port < 5; port++) begin
    compared = sched_check_hold(port, from_cycle, block_cycle - 4);
    $display("port %0d: hold_o compared in %0d cycles", port, compared);
    if (compared == 0) tb_error($sformatf("port %0d: no hold_o cycle compared", port));
  end
  sched_commit_done();
  sched_drain(400_000);
  sched_report();
endtask
