// Port 0 drains a backlog under one entry that opens every class while a written list of 256
// entries is checked for it, and the PTP time steps forward by 1 to 4 us during the check. The
// commit counts as pending only once the check ends, so frames must start again right after the
// step, and the commit must still complete at its effective time.
task automatic test_gcl_step_during_check();
  localparam int unsigned PORT = 0;
  localparam int unsigned SOURCE = 1;
  localparam int unsigned FRAMES = 60;
  localparam int unsigned FRAME_BYTES = 64;
  localparam int unsigned ENTRIES = 256;
  localparam longint OLD_CYCLE_NS = 10_000;
  localparam longint COMMIT_AHEAD_NS = 150_000;
  localparam int unsigned BACKLOG_CYCLES = 600;
  // the step lands at a different point of a frame on each seed
  localparam int unsigned STEP_AFTER_ARM = 60;
  localparam int unsigned STEP_SPREAD = 21;
  // The step blocks starts and choices at its own block time and the five after it. A frame
  // whose choice fell there is chosen 8 cycles after the block ends and starts at most 16
  // cycles after its choice, so the first start comes within 30 cycles of the step cycle.
  // The turnaround of a stream after a frame is not specified, so the frame ahead must end
  // some cycles before that.
  localparam longint unsigned RESTART_CYCLES = 6 + 8 + 16;
  localparam longint unsigned STREAM_FREE_CYCLES = 8;
  // a frame counts as waiting only when its last beat arrived this long before the step
  localparam longint unsigned QUEUED_CYCLES = 256;
  localparam longint unsigned DRAIN_LIMIT = 40_000;
  ct_gcl old_list;
  ct_gcl new_list;
  int unsigned ids[$];
  longint cycle_ns;
  longint commit_ns;
  longint step_delta;
  longint step_ns;
  longint resume_ns;
  longint known_ns;
  longint unsigned arm_cycle;
  longint unsigned check_end;
  longint unsigned step_cycle;
  longint unsigned first;
  longint unsigned read_start;
  longint unsigned baseline_wait;
  longint unsigned check_wait;
  logic [APB_DW-1:0] status;
  logic [APB_DW-1:0] low;
  logic [APB_DW-1:0] high;
  logic [APB_DW-1:0] count_before;
  logic [APB_DW-1:0] value;
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  bit stretched;
  int next;

  sched_start();
  old_list = new(OLD_CYCLE_NS, 0);
  old_list.add(GCL_SET_GATES, 8'hff, OLD_CYCLE_NS);
  gcl_write(PORT, old_list);
  sched_commit_at(block_now + 20_000);

  // the long list, staged while the port is idle
  new_list = new(0, 0);
  cycle_ns = 0;
  for (int i = 0; i < ENTRIES; i++) begin
    longint interval;
    interval = longint'($urandom_range(299, 200));
    new_list.add(GCL_SET_GATES, 8'hff, interval);
    cycle_ns += interval;
  end
  new_list.cycle_ns = cycle_ns;
  gcl_write(PORT, new_list);
  read_start = cycle;
  table_expect(TBL_GCL, TOP_READ, 1'b0, PORT * GCL_DEPTH, '0, TST_OK, slot, response);
  baseline_wait = cycle - read_start;

  // a backlog on port 0 from port 1 at bus rate
  rx_full_rate[SOURCE] = 1'b1;
  for (int i = 0; i < FRAMES; i++) begin
    ids.push_back(sched_send(SOURCE, PORT, $urandom_range(NUM_TC - 1), FRAME_BYTES));
  end
  first = block_cycle;
  wait_cycles(BACKLOG_CYCLES);

  // ARM, then a forward step while the list check runs
  u_apb.read_ok(REG_COMMIT_COUNT, count_before);
  commit_ns = block_now + COMMIT_AHEAD_NS;
  u_apb.write_ok(REG_COMMIT_TIME_LO, 32'(commit_ns));
  u_apb.write_ok(REG_COMMIT_TIME_HI, 32'(commit_ns >> 32));
  u_apb.write_ok(REG_COMMIT_CYCLE, 32'd0);
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
  arm_cycle = cycle;
  wait_cycles(STEP_AFTER_ARM + $urandom_range(STEP_SPREAD));
  step_delta = longint'($urandom_range(4_000, 1_000));
  u_ptp.jump(TIME_W'(step_delta));
  sched_time_step(step_cycle, step_ns);
  resume_ns = step_ns + GCL_RESUME_NS;
  $display("step of %0d ns to %0d in cycle %0d, %0d cycles after the ARM, resume at %0d",
           step_delta, step_ns, step_cycle, step_cycle - arm_cycle, resume_ns);

  // an admin READ of the checked list waits for the end of the check
  read_start = cycle;
  table_expect(TBL_GCL, TOP_READ, 1'b0, PORT * GCL_DEPTH, '0, TST_OK, slot, response);
  check_wait = cycle - read_start;
  $display("list check ended by cycle %0d, %0d cycles after the ARM (READ %0d cycles, idle %0d)",
           cycle, cycle - arm_cycle, check_wait, baseline_wait);
  if (check_wait <= baseline_wait + 4) begin
    tb_error($sformatf("the list check had ended before the step (READ %0d cycles, idle %0d)",
                       check_wait, baseline_wait));
  end
  if (gcl_entry_t'(response[$bits(gcl_entry_t)-1:0]) != new_list.entry[0]) begin
    tb_error($sformatf("admin entry 0 of port %0d reads %0x", PORT, response));
  end

  // the check accepts the list and the effective time stays COMMIT_TIME
  check_end = arm_cycle + longint'(SCHED_CHECK_CYCLES);
  if (cycle < check_end) wait_cycles(32'(check_end - cycle));
  u_apb.read_ok(REG_COMMIT_STATUS, status);
  u_apb.read_ok(REG_COMMIT_EFF_LO, low);
  u_apb.read_ok(REG_COMMIT_EFF_HI, high);
  known_ns = block_now;
  if (status != 32'h1) begin
    tb_error($sformatf("COMMIT_STATUS %08x after the list check, expected 00000001", status));
  end
  if ({high, low} != 64'(commit_ns)) begin
    tb_error($sformatf("COMMIT_EFF %0d, expected %0d", {high, low}, commit_ns));
  end
  sched_effective_ns = commit_ns;
  sched_known_ns = known_ns;
  if (!sched.commit(PORT, new_list, commit_ns, known_ns, stretched, known_ns - step_ns)) begin
    tb_error("the commit lands on a stretch decision, so the test is void");
  end
  if (stretched) tb_error("an old cycle of 10 us without extension was stretched");

  // every frame of the backlog starts, and the first one after the step within the limit
  sched_wait_started(ids, DRAIN_LIMIT, "backlog");
  next = -1;
  foreach (tx_events[PORT][i]) begin
    if (tx_events[PORT][i].valid_cycle > step_cycle) begin
      next = i;
      break;
    end
  end
  if (next <= 0) begin
    tb_error("no frame started on both sides of the step");
  end else begin
    ct_tb_tx_event earlier;
    ct_tb_tx_event later;
    longint unsigned limit;
    earlier = tx_events[PORT][next-1];
    later = tx_events[PORT][next];
    limit = step_cycle + RESTART_CYCLES;
    $display("around the step: frame %0d valid %0d to %0d, frame %0d valid %0d, limit %0d",
             earlier.id, earlier.valid_cycle, earlier.last_cycle, later.id, later.valid_cycle,
             limit);
    if (!sent_last_cycle.exists(later.id) ||
        sent_last_cycle[later.id] + QUEUED_CYCLES > step_cycle) begin
      tb_error($sformatf("frame %0d was not waiting at the step, so the test is void", later.id));
    end else if (earlier.last_cycle + STREAM_FREE_CYCLES > limit) begin
      tb_error($sformatf("frame %0d ended in cycle %0d, too late to judge the restart", earlier.id,
                         earlier.last_cycle));
    end else if (later.valid_cycle > limit) begin
      tb_error($sformatf("no frame started from cycle %0d to %0d after a step in cycle %0d",
                         earlier.valid_cycle + 1, later.valid_cycle - 1, step_cycle));
    end
  end
  if (sched_check_hold(PORT, first, block_cycle) == 0) tb_error("no cycle of hold_o was compared");

  // the commit completes at its effective time with the long list in force
  sched_commit_done();
  u_apb.read_ok(REG_COMMIT_STATUS, status);
  if (status != 32'h4) begin
    tb_error($sformatf("COMMIT_STATUS %08x after the commit, expected 00000004", status));
  end
  u_apb.read_ok(REG_COMMIT_COUNT, value);
  if (value != count_before + 1) begin
    tb_error($sformatf("COMMIT_COUNT %0d, expected %0d", value, count_before + 1));
  end
  u_apb.read_ok(REG_PORT_BASE + 16'(PORT) * REG_PORT_STRIDE + REG_OPER_OFFSET + REG_PORT_GCL_LEN,
                value);
  if (value != ENTRIES) tb_error($sformatf("operational PORT_GCL_LEN %0d", value));
  u_apb.read_ok(REG_PORT_BASE + 16'(PORT) * REG_PORT_STRIDE + REG_OPER_OFFSET +
                REG_PORT_CYCLE_TIME, value);
  if (value != 32'(cycle_ns)) begin
    tb_error($sformatf("operational PORT_CYCLE_TIME %0d, expected %0d", value, cycle_ns));
  end
  sched_drain(400_000);
  sched_report();
endtask
