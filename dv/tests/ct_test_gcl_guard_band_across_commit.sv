// Classes 2 and 3 are open in the last three 1 us entries of a 20 us cycle and in entry 0, and
// again in entries 2 to 12. A commit lands 1 us after an old boundary: ports 2 and 4 have no
// extension and cut the cycle there, ports 3 and 5 stretch the cycle before it to 21 us. The
// new list opens the two classes in its entries 0 to 2 and 10 to 17, so on every port the run
// that opens 4 us before the effective time goes on for 3 us after it.
//
// An 800-byte class 2 frame fits that joined run of 7 us and runs across the effective time. A
// 900-byte class 3 frame does not, waits through it and leaves at the 8 us run of the new list.
// A 1,000-byte class 2 frame fits the old list but no run of the new one, so it waits until the
// flip and is then discarded.
task automatic test_gcl_guard_band_across_commit();
  localparam longint ENTRY_NS = 1_000;
  localparam int unsigned ENTRIES = 20;
  localparam longint CYCLE_NS = ENTRIES * ENTRY_NS;
  localparam longint INTO_CYCLE_NS = 1_000;
  localparam longint EXTENSION_NS = 2_000;
  localparam longint BEFORE_NS = 4_000;
  localparam longint AFTER_NS = 3_000;
  localparam longint NEW_OPEN_NS = 10_000;
  localparam longint QUEUE_BEFORE_NS = 7_900;
  localparam longint ARM_AHEAD_NS = 70_000;
  localparam int unsigned FIRST_PORT = 2;
  localparam int unsigned LAST_PORT = 5;
  localparam int unsigned ACROSS_BYTES = 800;
  localparam int unsigned WAITING_BYTES = 900;
  localparam int unsigned DISCARDED_BYTES = 1000;
  ct_gcl old_list;
  ct_gcl new_list;
  int unsigned across[NUM_PORTS];
  int unsigned waiting[NUM_PORTS];
  int unsigned discarded[NUM_PORTS];
  longint grid;
  longint boundary;
  longint effective;
  longint joined_ns;

  sched_start();
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    old_list = new(CYCLE_NS, (port % 2 != 0) ? EXTENSION_NS : 0);
    for (int i = 0; i < int'(ENTRIES); i++) begin
      old_list.add(GCL_SET_GATES, (i == 0 || (i >= 2 && i <= 12) || i >= 17) ? 8'h0d : 8'h01,
                   ENTRY_NS);
    end
    gcl_write(port, old_list);
  end
  sched_commit_at(block_now + 20_000);
  grid = sched_effective_ns;

  // the new list, effective 1 us after an old boundary well ahead
  new_list = new(CYCLE_NS, 0);
  for (int i = 0; i < int'(ENTRIES); i++) begin
    new_list.add(GCL_SET_GATES, (i <= 2 || (i >= 10 && i <= 17)) ? 8'h0d : 8'h01, ENTRY_NS);
  end
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) gcl_write(port, new_list);
  boundary = grid + ((block_now + ARM_AHEAD_NS - grid) / CYCLE_NS + 1) * CYCLE_NS;
  sched_arm(boundary + INTO_CYCLE_NS, 0);
  effective = sched_effective_ns;
  if (effective != boundary + INTO_CYCLE_NS) begin
    tb_error($sformatf("effective time %0d, intended %0d", effective, boundary + INTO_CYCLE_NS));
  end
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    if (sched_stretched[port] != (port % 2 != 0)) begin
      tb_error($sformatf("port %0d: the model predicts %s", port,
                         sched_stretched[port] ? "a stretch" : "a cut"));
    end
  end

  // the joined run from the lists, and what each frame needs of it
  joined_ns = BEFORE_NS + AFTER_NS;
  if (ct_wire::frame_ns(ACROSS_BYTES, SPEED_1G) + longint'(GUARD_MARGIN_NS) > joined_ns ||
      ct_wire::frame_ns(ACROSS_BYTES, SPEED_1G) <= BEFORE_NS ||
      ct_wire::frame_ns(WAITING_BYTES, SPEED_1G) + longint'(GUARD_MARGIN_NS) <= joined_ns) begin
    tb_error("the frame sizes do not fit the joined run as planned");
  end
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    if (ct_sched_model::close_time(sched.line[port], 2, effective - BEFORE_NS) !=
        effective + AFTER_NS) begin
      tb_error($sformatf("model: port %0d closes class 2 at %0d, the lists give %0d", port,
                         ct_sched_model::close_time(sched.line[port], 2, effective - BEFORE_NS),
                         effective + AFTER_NS));
    end
  end

  // every frame queued while both classes are closed before the run
  wait_until_ns(effective - QUEUE_BEFORE_NS);
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    across[port] = sched_send((port < 4) ? 0 : 1, port, 2, ACROSS_BYTES + VLAN_TAG_BYTES);
  end
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    waiting[port] = sched_send((port < 4) ? 0 : 1, port, 3, WAITING_BYTES + VLAN_TAG_BYTES);
  end
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    discarded[port] = sched_send((port < 4) ? 0 : 1, port, 2, DISCARDED_BYTES + VLAN_TAG_BYTES);
  end

  // every frame fits a run of the old list, so none is discarded before the flip
  wait_until_ns(effective - 500);
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    sched_expect_discards(port, 2, 0, "before the effective time");
  end
  wait_until_ns(effective + NEW_OPEN_NS + 2 * CYCLE_NS);
  sched_check_all_starts();
  for (int port = FIRST_PORT; port <= LAST_PORT; port++) begin
    string where;
    where = $sformatf("port %0d", port);
    sched_expect_first(across[port], effective - BEFORE_NS, {where, " joined run"});
    if (sched_seen.exists(across[port])) begin
      ct_tb_tx_event e;
      e = sched_seen[across[port]];
      if (e.valid_ns >= effective || e.last_ns <= effective) begin
        tb_error($sformatf("%s: frame %0d from %0d to %0d does not run across %0d", where, e.id,
                           e.valid_ns, e.last_ns, effective));
      end
      if (e.valid_ns + ct_wire::frame_ns(int'(e.length), SPEED_1G) > effective + AFTER_NS) begin
        tb_error($sformatf("%s: frame %0d from %0d runs past the close at %0d", where, e.id,
                           e.valid_ns, effective + AFTER_NS));
      end
    end
    sched_expect_first(waiting[port], effective + NEW_OPEN_NS, {where, " new run"});
    if (sched_seen.exists(discarded[port])) begin
      tb_error($sformatf("%s: frame %0d that fits no new run was sent", where, discarded[port]));
    end
    sched_expect_discards(port, 2, 1, "after the new list's walk");
  end

  sched_commit_done();
  sched_drain(400_000);
  sched_check_class_counters();
  sched_report();
endtask
