// Frames held behind a closed gate across a commit keep the edits of their first byte: VLAN 100
// turns from untagged to tagged on port 3 while class 2 waits. On port 4 class 1 turns express
// while one of its frames is stalled on the preemptable stream, and the next frame of the flow
// must not overtake it.
task automatic test_dr7_gate_edit_binding();
  localparam vid_t VID = 100;
  localparam int unsigned TAGGING = 3;
  localparam int unsigned PREEMPTING = 4;
  localparam int unsigned SOURCE = 0;
  ct_gcl closed;
  ct_gcl open_list;
  int unsigned id;

  sched_start();
  vlan_write(VID, 8'hff, 8'h00 | (8'h01 << TAGGING));
  fdb_static(sched_host[TAGGING], VID, port_mask_t'(1) << TAGGING);
  closed = new(10_000, 0);
  closed.add(GCL_SET_GATES, 8'hfb, 10_000);
  gcl_write(TAGGING, closed);
  u_apb.port_write(PREEMPTING, REG_PORT_PREEMPT, 32'h02);
  sched_commit_at(block_now + 20_000);
  sched_commit_done();

  // queued untagged behind the closed class 2 gate
  for (int i = 0; i < 4; i++) begin
    id = new_id();
    void'(send(SOURCE, l2_frame(sched_host[TAGGING], sched_host[SOURCE], 1'b1, VID, 2, 300 + i,
                                id)));
    sched_class[id] = 2;
    sched_length[id] = 300 + i - VLAN_TAG_BYTES;
  end

  // long class 1 frames on the preemptable stream, which the MAC keeps stalling
  tx_preempt_stall_percent[PREEMPTING] = 30;
  for (int i = 0; i < 6; i++) void'(sched_send(SOURCE, PREEMPTING, 1, 1500 - 100 * i));
  wait_cycles(2_000);

  vlan_write(VID, 8'hff, 8'h00);
  open_list = new(10_000, 0);
  open_list.add(GCL_SET_GATES, 8'hff, 10_000);
  gcl_write(TAGGING, open_list);
  u_apb.port_write(PREEMPTING, REG_PORT_PREEMPT, 32'h00);
  sched_arm(block_now + 6_000, 0);
  wait_until_ns(sched_effective_ns + 1_000);

  // after the flip the same flow leaves tagged
  for (int i = 0; i < 4; i++) begin
    id = new_id();
    void'(send(SOURCE, l2_frame(sched_host[TAGGING], sched_host[SOURCE], 1'b1, VID, 2, 400 + i,
                                id)));
    sched_class[id] = 2;
    sched_length[id] = 400 + i;
  end
  for (int i = 0; i < 3; i++) void'(sched_send(SOURCE, PREEMPTING, 1, 200 + 100 * i));
  sched_commit_done();
  tx_preempt_stall_percent[PREEMPTING] = 0;
  sched_drain(400_000);
  sched_report();
endtask
