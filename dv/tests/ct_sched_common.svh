// shared steps of the scheduled traffic tests

localparam vid_t SCHED_VID = 1;
localparam longint SCHED_COMMIT_SLACK_NS = 400;
localparam int unsigned SCHED_ARM_CYCLES = 100;
localparam int unsigned SCHED_CHECK_CYCLES = 820;
localparam int unsigned SCHED_START_LIMIT = 2;

typedef struct {
  int unsigned port;
  int unsigned tc;
  longint      open_ns;
  longint      close_ns;
} sched_window_t;

ct_sched_model sched;
mac_t sched_host[NUM_PORTS];
int unsigned sched_class[int unsigned];
int unsigned sched_length[int unsigned];
int unsigned sched_next_event[NUM_PORTS];
ct_tb_tx_event sched_seen[int unsigned];
ct_tb_tx_event sched_by_class[NUM_PORTS][NUM_TC][$];
int unsigned sched_checked;
int unsigned sched_delay_checked;
int unsigned sched_worst_delay;
longint sched_effective_ns;
longint sched_known_ns;
bit sched_stretched[NUM_PORTS];

// every port reaches every other through a static entry, committed with the first lists
task automatic sched_start();
  start_dut();
  model.gcl_built = 1'b1;
  sched = new();
  sched_class.delete();
  sched_length.delete();
  sched_seen.delete();
  foreach (sched_by_class[port, tc]) sched_by_class[port][tc].delete();
  sched_checked = 0;
  sched_delay_checked = 0;
  sched_worst_delay = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    sched_host[port] = unicast_mac(32'h5c00 + port);
    sched_next_event[port] = tx_events[port].size();
    fdb_static(sched_host[port], SCHED_VID, port_mask_t'(1) << port);
  end
endtask

task automatic gcl_write(input int unsigned port, input ct_gcl list);
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  foreach (list.entry[i]) begin
    table_expect(TBL_GCL, TOP_WRITE, 1'b0, port * GCL_DEPTH + i, tbl_data_t'(list.entry[i]), TST_OK,
                 slot, response);
  end
  u_apb.port_write(port, REG_PORT_GCL_LEN, 32'(list.entry.size()));
  u_apb.port_write(port, REG_PORT_CYCLE_TIME, 32'(list.cycle_ns));
  u_apb.port_write(port, REG_PORT_CYCLE_EXT, 32'(list.extension_ns));
endtask

task automatic hold_advance_write(input int unsigned port, input int unsigned hold_ns,
                                  input int unsigned release_ns);
  u_apb.port_write(port, REG_PORT_HOLD_ADV, 32'(hold_ns));
  u_apb.port_write(port, REG_PORT_REL_ADV, 32'(release_ns));
endtask

// Arms a commit and hands every written list to the timeline model. The effective time is
// known to the design between the ARM write and the read that shows it final, so both ends
// are kept: the stretch decision uses the later one and start checks accept either view. A
// commit that writes a running list waits for the list check, which may end anywhere in its
// 800 cycles, so the design may know the effective time from the ARM write on.
task automatic sched_arm(input longint time_ns, input longint cycle_ns);
  logic [APB_DW-1:0] status;
  logic [APB_DW-1:0] low;
  logic [APB_DW-1:0] high;
  port_mask_t written;
  bit certain;
  bit checked;
  longint arm_ns;
  written = model.gcl_written;
  checked = 1'b0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (written[port] && model.gcl_list(model.admin, port).running()) checked = 1'b1;
  end
  u_apb.write_ok(REG_COMMIT_TIME_LO, 32'(time_ns));
  u_apb.write_ok(REG_COMMIT_TIME_HI, 32'(time_ns >> 32));
  u_apb.write_ok(REG_COMMIT_CYCLE, 32'(cycle_ns));
  arm_ns = block_now;
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
  wait_cycles(checked ? SCHED_CHECK_CYCLES : SCHED_ARM_CYCLES);
  u_apb.read_ok(REG_COMMIT_STATUS, status);
  u_apb.read_ok(REG_COMMIT_EFF_LO, low);
  u_apb.read_ok(REG_COMMIT_EFF_HI, high);
  sched_known_ns = block_now;
  if (!status[0]) begin
    tb_error($sformatf("commit for %0d not armed, COMMIT_STATUS %08x", time_ns, status));
    return;
  end
  sched_effective_ns = longint'(model.effective);
  if ({high, low} != model.effective) begin
    tb_error($sformatf("COMMIT_EFF %0d, expected %0d", {high, low}, model.effective));
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    sched.speed[port] = model.admin.port[port].speed;
    sched.hold_adv_ns[port] = longint'(model.admin.sched[port].hold_adv);
    sched.rel_adv_ns[port] = longint'(model.admin.sched[port].rel_adv);
    sched_stretched[port] = 1'b0;
    if (!written[port]) continue;
    certain = sched.commit(port, model.gcl_list(model.admin, port), sched_effective_ns,
                           sched_known_ns, sched_stretched[port],
                           checked ? sched_known_ns - arm_ns : 0);
    if (!certain) begin
      tb_error($sformatf("port %0d: the commit lands on a stretch decision, so the test is void",
                         port));
    end
  end
endtask

// Arms a commit that must be refused, for an advance above 640 ns at once, or by the list check
// within 800 cycles. COMMIT_STATUS must show bit 3, bit 5 or 4 for the reason and the refused
// ports, and IRQ_STATUS bit 1 must be set. Either ARM write clears the done bit of the last
// commit, and the one refused by the list check keeps its effective time. Nothing reaches the
// timeline model or the ports.
task automatic sched_arm_refused(input longint time_ns, input port_mask_t ports, input bit advance,
                                 input string what);
  logic [APB_DW-1:0] value;
  logic [APB_DW-1:0] expected;
  logic [APB_DW-1:0] high;
  u_apb.read_ok(REG_COMMIT_STATUS, value);
  expected = {16'd0, ports, 2'b00, advance, !advance, 1'b1, 3'b000};
  u_apb.write_ok(REG_IRQ_STATUS, 32'h2);
  u_apb.write_ok(REG_COMMIT_TIME_LO, 32'(time_ns));
  u_apb.write_ok(REG_COMMIT_TIME_HI, 32'(time_ns >> 32));
  u_apb.write_ok(REG_COMMIT_CYCLE, 32'd0);
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
  if (advance) begin
    u_apb.read_ok(REG_COMMIT_STATUS, value);
    if (value != expected) begin
      tb_error($sformatf("%s: COMMIT_STATUS %08x right after the ARM, expected %08x", what, value,
                         expected));
    end
  end
  wait_cycles(SCHED_CHECK_CYCLES);
  u_apb.read_ok(REG_COMMIT_STATUS, value);
  if (value != expected) begin
    tb_error($sformatf("%s: COMMIT_STATUS %08x after the list check, expected %08x", what, value,
                       expected));
  end
  if (!advance) begin
    u_apb.read_ok(REG_COMMIT_EFF_LO, value);
    u_apb.read_ok(REG_COMMIT_EFF_HI, high);
    if ({high, value} != 64'(time_ns)) begin
      tb_error($sformatf("%s: COMMIT_EFF %0d after the refusal, expected %0d", what,
                         {high, value}, time_ns));
    end
  end
  u_apb.read_ok(REG_IRQ_STATUS, value);
  if (!value[1]) tb_error($sformatf("%s: IRQ_STATUS %08x without the commit error", what, value));
  u_apb.write_ok(REG_IRQ_STATUS, 32'h2);
endtask

// waits until every frame of a set has started, checking the starts on the way
task automatic sched_wait_started(input int unsigned ids[$], input longint unsigned limit_cycles,
                                  input string what);
  longint unsigned start;
  int unsigned missing;
  start = cycle;
  do begin
    wait_cycles(256);
    sched_check_all_starts();
    missing = 0;
    foreach (ids[i]) if (!sched_seen.exists(ids[i])) missing++;
  end while (missing != 0 && cycle - start < limit_cycles);
  if (missing != 0) tb_error($sformatf("%s: %0d of %0d frames never started", what, missing,
                                       ids.size()));
endtask

// waits for the flip and the sync after it
task automatic sched_commit_done();
  localparam int unsigned COMMIT_TIMEOUT = 400_000;
  logic [APB_DW-1:0] status;
  longint unsigned start;
  start = cycle;
  forever begin
    u_apb.read_ok(REG_COMMIT_STATUS, status);
    if (status[1:0] == 2'b00) break;
    if (cycle - start > longint'(COMMIT_TIMEOUT)) begin
      tb_error($sformatf("commit never completed, COMMIT_STATUS %08x", status));
      break;
    end
    wait_cycles(64);
  end
  sched.flipped();
endtask

task automatic sched_commit_at(input longint time_ns, input longint cycle_ns = 0);
  sched_arm(time_ns, cycle_ns);
  sched_commit_done();
endtask

// A CANCEL of the armed commit. The write takes effect in its access phase, the cycle before
// the one in which the task returns.
task automatic sched_cancel();
  longint unsigned at;
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h2);
  at = block_cycle - 1;
  sched.cancel(block_time_of(at), block_time_of(at - 1), block_time_of(at - 2));
endtask

// Waits for the block time to take the value of a PTP step and hands the step to the timeline
// model. Returns the first cycle with the stepped time and its block time.
task automatic sched_time_step(output longint unsigned step_cycle, output longint step_ns);
  localparam int unsigned STEP_TIMEOUT = 200;
  int unsigned seen;
  block_step_t step;
  seen = block_steps.size();
  for (int i = 0; i < STEP_TIMEOUT && block_steps.size() == seen; i++) @(posedge clk);
  if (block_steps.size() == seen) begin
    tb_error("the block time never took the stepped PTP time");
    step_cycle = block_cycle;
    step_ns = block_now;
    return;
  end
  step = block_steps[block_steps.size()-1];
  sched.time_step(step.cycle, step.ns, block_time_of(step.cycle - 1),
                  block_time_of(step.cycle - 2));
  step_cycle = step.cycle;
  step_ns = step.ns;
endtask

task automatic wait_until_ns(input longint time_ns);
  while (block_now < time_ns) @(posedge clk);
endtask

// a tagged frame on VID 1 whose PCP is its class, since the priority map is the identity
function automatic int unsigned sched_send(int unsigned source, int unsigned target,
                                           int unsigned tc, int unsigned length);
  int unsigned id;
  id = new_id();
  void'(send(source, l2_frame(sched_host[target], sched_host[source], 1'b1, SCHED_VID, pcp_t'(tc),
                              length, id)));
  sched_class[id] = tc;
  sched_length[id] = length - VLAN_TAG_BYTES;
  return id;
endfunction

// Every first beat seen since the last call is checked against the gate and the guard band
// as the design knew them two and three cycles before it became valid.
function automatic void sched_check_starts(int unsigned port);
  while (sched_next_event[port] < tx_events[port].size()) begin
    ct_tb_tx_event e;
    longint check_ns;
    longint base_ns;
    string why;
    e = tx_events[port][sched_next_event[port]];
    sched_next_event[port]++;
    if (sched_seen.exists(e.id)) begin
      tb_error($sformatf("port %0d: frame %0d also left port %0d", port, e.id,
                         sched_seen[e.id].port));
      continue;
    end
    sched_seen[e.id] = e;
    if (!sched_class.exists(e.id)) begin
      tb_error($sformatf("port %0d: frame %0d of no known class", port, e.id));
      continue;
    end
    check_ns = block_time_of(e.valid_cycle - 2);
    base_ns  = block_time_of(e.valid_cycle - 3);
    if (check_ns < 0 || base_ns < 0) begin
      tb_error($sformatf("port %0d: frame %0d started too long ago to be checked", port, e.id));
      continue;
    end
    if (e.length != sched_length[e.id]) begin
      tb_error($sformatf("port %0d: frame %0d has %0d bytes, expected %0d", port, e.id,
                         e.length, sched_length[e.id]));
    end
    sched_checked++;
    sched_by_class[port][sched_class[e.id]].push_back(e);
    if (!sched.may_start(port, int'(sched_class[e.id]), int'(e.length), check_ns, base_ns,
                         SCHED_COMMIT_SLACK_NS, why, sched.epoch_at(e.valid_cycle - 2))) begin
      tb_error($sformatf("port %0d: frame %0d class %0d valid in cycle %0d: %s", port, e.id,
                         sched_class[e.id], e.valid_cycle, why));
    end
  end
endfunction

function automatic void sched_check_all_starts();
  for (int port = 0; port < NUM_PORTS; port++) sched_check_starts(port);
endfunction

// cycles from the first cycle at or after the opening to the first valid beat of the frame
function automatic int sched_start_delay(int unsigned id, longint open_ns,
                                        longint unsigned earliest = 0);
  longint unsigned opened;
  if (!sched_seen.exists(id)) return -1;
  opened = cycle_at(open_ns, earliest);
  if (sched_seen[id].valid_cycle < opened) return -2;
  return int'(sched_seen[id].valid_cycle - opened);
endfunction

// the first frame of a window must start within the limit of its gate opening
function automatic void sched_expect_first(int unsigned id, longint open_ns, string what,
                                          longint unsigned earliest = 0);
  int delay;
  delay = sched_start_delay(id, open_ns, earliest);
  sched_delay_checked++;
  if (delay < 0) begin
    tb_error($sformatf("%s: frame %0d %s", what, id,
                       (delay == -1) ? "never started" : "started before its gate opened"));
    return;
  end
  if (delay > int'(sched_worst_delay)) sched_worst_delay = delay;
  if (delay > int'(SCHED_START_LIMIT)) begin
    tb_error($sformatf("%s: frame %0d started %0d cycles after its gate opened at %0d", what, id,
                       delay, open_ns));
  end
endfunction

// hold_o of every cycle in a range against the timeline; returns the cycles compared
function automatic int unsigned sched_check_hold(int unsigned port, longint unsigned first,
                                                 longint unsigned last);
  int unsigned edge_index;
  bit level;
  int unsigned compared;
  int unsigned mismatches;
  level = 1'b0;
  edge_index = 0;
  compared = 0;
  mismatches = 0;
  for (longint unsigned m = first; m < last; m++) begin
    int expected;
    longint check_ns;
    while (edge_index < hold_edges[port].size() && hold_edges[port][edge_index].cycle <= m) begin
      level = hold_edges[port][edge_index].value;
      edge_index++;
    end
    check_ns = block_time_of(m - 2);
    if (check_ns < 0) begin
      tb_error($sformatf("port %0d: hold of cycle %0d is too old to be checked", port, m));
      return compared;
    end
    expected = sched.hold_expected(port, check_ns, sched.epoch_at(m - 2));
    if (expected < 0) continue;
    compared++;
    if (expected != int'(level)) begin
      mismatches++;
      if (mismatches <= 4) begin
        tb_error($sformatf("port %0d: hold_o %0d in cycle %0d (block time %0d), expected %0d",
                           port, level, m, block_time_of(m), expected));
      end
    end
  end
  return compared;
endfunction

// frames may wait a whole cycle for their window, so the quiet time of wait_drain is not enough
task automatic sched_drain(input longint unsigned limit_cycles);
  longint unsigned start;
  wait_sent();
  start = cycle;
  while (model_outstanding() != 0 && cycle - start < limit_cycles) wait_cycles(256);
  wait_drain();
  sched_check_all_starts();
  model_check_outputs();
  check_counters();
  check_cells();
endtask

function automatic void sched_report();
  $display("scheduled starts checked: %0d frames, %0d openings, worst start delay %0d cycles",
           sched_checked, sched_delay_checked, sched_worst_delay);
  if (sched_checked == 0) tb_error("no scheduled frame was checked");
endfunction

// The block time advances 25 ns every 8 cycles, in steps of 3 ns and one of 4 ns. Returns the
// first time at or after at_least that lies 1 ns after a value reached by the 4 ns step, so the
// cycle before the one that reaches it has block time exactly 1 ns earlier.
function automatic longint sched_phase_time(longint at_least);
  longint unsigned at;
  longint anchor;
  longint steps;
  at = block_cycle;
  while (at > 1 && block_time_of(at) - block_time_of(at - 1) != 4) at--;
  anchor = block_time_of(at);
  steps = (at_least - 1 - anchor + 24) / 25;
  return anchor + 25 * steps + 1;
endfunction

// DROP_OVERRUN of a port and DROP_CLASS of a class; the reads are also checked by the model
task automatic sched_expect_discards(input int unsigned port, input int unsigned tc,
                                     input int unsigned expected, input string what);
  logic [APB_DW-1:0] value;
  u_apb.read_counter(port, CNT_DROP_OVERRUN, value);
  if (value != expected) begin
    tb_error($sformatf("port %0d %s: DROP_OVERRUN %0d, expected %0d", port, what, value,
                       expected));
  end
  u_apb.read_ok(REG_CLASS_CNT_BASE + 16'(port) * REG_CLASS_CNT_STRIDE + 16'(4 * (NUM_TC + tc)),
                value);
  if (value != expected) begin
    tb_error($sformatf("port %0d %s: DROP_CLASS%0d %0d, expected %0d", port, what, tc, value,
                       expected));
  end
endtask

// after the drain: the discarded frame never left, every frame behind it did, and the
// discard was counted once
task automatic sched_expect_one_discarded(input int unsigned port, input int unsigned tc,
                                          input int unsigned discarded_id,
                                          input int unsigned kept_id[$]);
  if (sched_seen.exists(discarded_id)) tb_error($sformatf("long frame %0d was sent", discarded_id));
  foreach (kept_id[i]) begin
    if (!sched_seen.exists(kept_id[i])) begin
      tb_error($sformatf("short frame %0d was lost", kept_id[i]));
    end
  end
  sched_expect_discards(port, tc, 1, "after the drain");
endtask

// credit-based shapers

localparam longint unsigned CBS_SELECT_LEAD = 12;
localparam longint unsigned CBS_CHOICE_DELAY = 8;
localparam longint unsigned CBS_START_SLACK = 16;
localparam longint unsigned CBS_ADMIT_CYCLES = 64;
localparam longint unsigned CBS_QUEUED_MARGIN = 256;
localparam longint unsigned CBS_SPACING = 7;
localparam longint unsigned CBS_GATE_LEAD = 25;
localparam real CBS_CYCLE_NS = 3.125;
// two cells, and a tag and an R-TAG that editing can add to the copy
localparam int unsigned CBS_STAGED_BYTES = 2 * CELL_BYTES + VLAN_TAG_BYTES + RTAG_BYTES;

typedef struct {
  int unsigned     id;
  longint unsigned valid;
  longint unsigned admit;
  longint unsigned stream_free;
  longint unsigned stream_valid;
  longint unsigned stream_valid_before;
  int unsigned     stream_length_before;
  int unsigned     stream_class;
  longint          wire_ns;
  bit              busy;
  bit              held;
} cbs_frame_t;

typedef struct {
  longint          credit_at_select;
  longint unsigned eligible;
  longint unsigned eligible_by;
  bit              gate_closed;
} cbs_replay_t;

int unsigned cbs_checked_starts;
int unsigned cbs_checked_credits;
int unsigned cbs_frozen_starts;
int unsigned cbs_held_starts;
string cbs_held_reason;

// both shapers of a port share PORT_CBS_CTRL, so the other one is taken from the admin bank
task automatic cbs_write(input int unsigned port, input int unsigned shaper, input cbs_cfg_t c);
  logic [15:0] base;
  class_cfg_t now;
  base = REG_PORT_CBS_IDLE + 16'(shaper) * REG_PORT_CBS_STRIDE;
  u_apb.port_write(port, base, 32'(c.idle_slope));
  u_apb.port_write(port, base + REG_PORT_CBS_SEND - REG_PORT_CBS_IDLE, 32'(c.send_slope));
  u_apb.port_write(port, base + REG_PORT_CBS_HI - REG_PORT_CBS_IDLE, 32'(c.hi_credit));
  u_apb.port_write(port, base + REG_PORT_CBS_LO - REG_PORT_CBS_IDLE, 32'(c.lo_credit));
  now = model.admin.cls[port];
  now.shaper[shaper].enable = c.enable;
  now.shaper[shaper].tc = c.tc;
  u_apb.port_write(port, REG_PORT_CBS_CTRL, ct_model::class_reg_value(now, REG_PORT_CBS_CTRL));
endtask

// every shaper and maximum SDU register of a port in both banks, against the model
task automatic cbs_read_back(input int unsigned port);
  logic [APB_DW-1:0] value;
  int unsigned set;
  set = 0;
  for (int offset = int'(REG_PORT_CBS_CTRL); offset < int'(REG_OPER_OFFSET); offset += 4) begin
    if (!ct_model::is_class_reg(16'(offset))) continue;
    u_apb.read_ok(REG_PORT_BASE + 16'(port) * REG_PORT_STRIDE + 16'(offset), value);
    u_apb.read_ok(REG_PORT_BASE + 16'(port) * REG_PORT_STRIDE + REG_OPER_OFFSET + 16'(offset),
                  value);
    if (value != 0) set++;
  end
  $display("port %0d: %0d shaper and maximum SDU registers set", port, set);
endtask

// frames of a class seen at a port from a cycle on, in start order, with the stream state
function automatic void cbs_frames(int unsigned port, int unsigned tc, speed_e speed,
                                   longint unsigned from_cycle, ref cbs_frame_t frames[$]);
  string why;
  frames.delete();
  foreach (tx_events[port][i]) begin
    ct_tb_tx_event e;
    cbs_frame_t f;
    int unsigned stream_length;
    e = tx_events[port][i];
    if (e.valid_cycle <= from_cycle + CBS_SELECT_LEAD || !sched_class.exists(e.id) ||
        sched_class[e.id] != tc)
      continue;
    f.id = e.id;
    f.valid = e.valid_cycle;
    f.admit = sent_last_cycle.exists(e.id) ? sent_last_cycle[e.id] : 0;
    f.wire_ns = ct_wire::frame_ns(int'(e.length), speed);
    f.stream_free = 0;
    f.stream_valid = 0;
    f.stream_valid_before = 0;
    f.stream_length_before = 0;
    f.stream_class = NUM_TC;
    stream_length = 0;
    foreach (tx_events[port][j]) begin
      if (tx_events[port][j].stream != e.stream || tx_events[port][j].last_cycle >= e.valid_cycle)
        continue;
      if (tx_events[port][j].last_cycle > f.stream_free) begin
        f.stream_valid_before = f.stream_valid;
        f.stream_length_before = stream_length;
        f.stream_free = tx_events[port][j].last_cycle;
        f.stream_valid = tx_events[port][j].valid_cycle;
        stream_length = tx_events[port][j].length;
        f.stream_class = sched_class.exists(tx_events[port][j].id) ?
            sched_class[tx_events[port][j].id] : NUM_TC;
      end else if (tx_events[port][j].valid_cycle > f.stream_valid_before) begin
        f.stream_valid_before = tx_events[port][j].valid_cycle;
        f.stream_length_before = tx_events[port][j].length;
      end
    end
    f.busy = f.stream_free + CBS_SELECT_LEAD >= f.valid;

    // a frame that failed the start rule in the cycle before it became valid waited for its gate
    f.held = !sched.may_start(port, int'(tc), int'(e.length), block_time_of(e.valid_cycle - 3),
                              block_time_of(e.valid_cycle - 4), 0, why);
    if (f.held) cbs_held_reason = why;
    frames.push_back(f);
  end
  frames.sort with (item.valid);
endfunction

// Steps the shaper from a cycle in which its credit is 0, with each frame selected in the cycle
// given. Records the credit at each selection, the first cycle in which the frame was queued
// with a credit of zero or more, and the first in which its credit less the idle slope over the
// running window was zero or more. That last sum grows by the idle slope over every open
// nanosecond and drops by (S + I) * W at each charge wherever the selections fall, so unlike the
// credit itself it does not depend on how far ahead of their starts the frames were chosen.
// Credit that the low limit gave back to this replay is taken off it, because the design
// charges from zero or more.
function automatic void cbs_replay(int unsigned port, cbs_cfg_t cfg, longint unsigned from_cycle,
                                   const ref cbs_frame_t frames[$],
                                   const ref longint unsigned selected[$],
                                   input longint unsigned admit_delay,
                                   ref cbs_replay_t result[$]);
  ct_cbs_shaper shaper;
  int unsigned next;
  longint low_limit_gain;
  result.delete();
  foreach (frames[i]) begin
    result.push_back('{credit_at_select: 0, eligible: 0, eligible_by: 0, gate_closed: 0});
  end
  if (frames.size() == 0) return;
  shaper = new(cfg);
  next = 0;
  low_limit_gain = 0;
  for (longint unsigned k = from_cycle + 1; k <= selected[frames.size()-1]; k++) begin
    gate_segment_t s;
    bit queued;
    bit open;
    s = sched.segment(port, block_time_of(k - 1));
    open = s.uncertain || s.gates[cfg.tc];
    if (k == selected[next]) begin
      result[next].credit_at_select = shaper.credit;
      shaper.select(frames[next].wire_ns, block_time_of(k) - block_time_of(k - 1), open);
      low_limit_gain += shaper.credit -
          (result[next].credit_at_select - shaper.send * frames[next].wire_ns);
      next++;
      continue;
    end

    // a selected frame still counts as queued in the cycle after its selection
    queued = frames[next].admit + admit_delay < k || (next > 0 && k == selected[next-1] + 1);
    if (!open) result[next].gate_closed = 1'b1;
    shaper.advance(block_time_of(k) - block_time_of(k - 1), queued, open);
    if (queued && shaper.credit >= 0 && result[next].eligible == 0) result[next].eligible = k;
    if (queued && shaper.credit - low_limit_gain >= shaper.idle * shaper.window_ns &&
        result[next].eligible_by == 0)
      result[next].eligible_by = k;
  end
endfunction

// Every frame of the shaped class must have been chosen with a credit of zero or more, and a
// frame chosen on an idle stream must start within 16 cycles of 20 cycles after the cycle in
// which its credit reached zero (selection 8 cycles after it, first beat 12 after that). A
// frame chosen while its stream was busy may have been chosen anywhere after the start of the
// frame before it, so it is replayed at both ends of that span, and so is a frame that waited
// for its gate, chosen up to the egress lead before it. The early replay also takes each frame
// as queued from its last beat at ingress and the late one 64 cycles after it. The highest
// credit a frame can have seen is that of the early replay plus the idle slope over the span.
function automatic void sched_check_shaper(int unsigned port, int unsigned shaper,
                                           longint unsigned from_cycle);
  cbs_cfg_t cfg;
  speed_e speed;
  cbs_frame_t frames[$];
  longint unsigned late_select[$];
  longint unsigned early_select[$];
  cbs_replay_t late[$];
  cbs_replay_t early[$];
  longint tolerance;
  cfg = model.oper().cls[port].shaper[shaper];
  speed = model.oper().port[port].speed;
  cbs_frames(port, int'(cfg.tc), speed, from_cycle, frames);
  if (frames.size() < 2) begin
    tb_error($sformatf("port %0d shaper %0d: %0d frames of class %0d seen", port, shaper,
                       frames.size(), cfg.tc));
    return;
  end
  foreach (frames[i]) begin
    late_select.push_back(frames[i].valid - CBS_SELECT_LEAD);
    if ((frames[i].busy || frames[i].held) && i > 0) begin
      longint unsigned earliest;
      earliest = late_select[i];
      if (frames[i].held) earliest = frames[i].valid - CBS_SELECT_LEAD - CBS_GATE_LEAD;
      if (frames[i].busy && frames[i].stream_valid < earliest) earliest = frames[i].stream_valid;
      if (earliest < early_select[i-1] + CBS_SPACING) earliest = early_select[i-1] + CBS_SPACING;
      early_select.push_back((earliest < late_select[i]) ? earliest : late_select[i]);
    end else begin
      early_select.push_back(frames[i].valid - CBS_SELECT_LEAD);
    end
  end
  cbs_replay(port, cfg, from_cycle, frames, late_select, CBS_ADMIT_CYCLES, late);
  cbs_replay(port, cfg, from_cycle, frames, early_select, 0, early);
  tolerance = longint'(cfg.idle_slope) * 25 / 2;

  for (int i = 1; i < frames.size(); i++) begin
    longint unsigned low;
    longint unsigned high;
    longint highest;
    highest = early[i].credit_at_select + longint'(cfg.idle_slope) *
        (block_time_of(late_select[i]) - block_time_of(early_select[i]));
    if ($test$plusargs("cbs_trace")) begin
      $display("cbs port %0d class %0d frame %0d: wire %0d valid %0d free %0d busy %0d held %0d %s",
               port, cfg.tc, frames[i].id, frames[i].wire_ns, frames[i].valid,
               frames[i].stream_free, frames[i].busy, frames[i].held, $sformatf(
               "admit %0d select %0d..%0d eligible %0d..%0d by %0d credit %0d..%0d",
               frames[i].admit, early_select[i], late_select[i], early[i].eligible,
               late[i].eligible, late[i].eligible_by, early[i].credit_at_select,
               late[i].credit_at_select));
    end
    if (highest < -tolerance) begin
      tb_error($sformatf("port %0d class %0d: frame %0d chosen with credit %0d at most", port,
                         cfg.tc, frames[i].id, highest));
    end
    cbs_checked_credits++;

    // A lower class chosen after the frame before it started, while this class had credit. The
    // lower frame is taken once every cell of the frame ahead has been requested, which for a
    // frame held in its context can be before its first beat. A context reads about two cells
    // ahead of the wire, so that first beat bounds the choice only for a frame of more cells.
    if (frames[i].busy && frames[i].stream_class < cfg.tc && late[i].eligible_by != 0 &&
        frames[i].stream_length_before > CBS_STAGED_BYTES &&
        frames[i].admit + CBS_ADMIT_CYCLES + CBS_QUEUED_MARGIN < late[i].eligible_by &&
        late[i].eligible_by + CBS_CHOICE_DELAY < frames[i].stream_valid_before) begin
      tb_error($sformatf("port %0d class %0d: frame %0d waited behind class %0d from cycle %0d",
                         port, cfg.tc, frames[i].id, frames[i].stream_class,
                         late[i].eligible_by));
    end
    if (frames[i].held) cbs_held_starts++;
    if (frames[i].busy || frames[i].held) continue;
    if (early[i].eligible == 0) begin
      tb_error($sformatf("port %0d class %0d: frame %0d started before its credit allowed", port,
                         cfg.tc, frames[i].id));
      continue;
    end
    if (frames[i].admit + CBS_ADMIT_CYCLES + CBS_QUEUED_MARGIN > early[i].eligible) continue;

    // a frame admitted sooner than the late replay assumes has no upper bound from it
    low  = early[i].eligible + CBS_CHOICE_DELAY + CBS_SELECT_LEAD - CBS_START_SLACK;
    high = (late[i].eligible == 0) ? frames[i].valid :
        late[i].eligible + CBS_CHOICE_DELAY + CBS_SELECT_LEAD + CBS_START_SLACK;
    cbs_checked_starts++;
    if (late[i].gate_closed) cbs_frozen_starts++;
    if (frames[i].valid < low || frames[i].valid > high) begin
      tb_error($sformatf("port %0d class %0d: frame %0d valid in cycle %0d, expected %0d to %0d",
                         port, cfg.tc, frames[i].id, frames[i].valid, low, high));
    end
  end
endfunction

// The bits a shaped class sent over its frames, against its idle slope. The class may be ahead
// by its high credit and a frame, and when it was backlogged with its gate open all along, it
// may be behind by its low and high credit and a frame.
function automatic void sched_check_rate(int unsigned port, int unsigned shaper,
                                         longint unsigned from_cycle, bit floor);
  cbs_cfg_t cfg;
  speed_e speed;
  cbs_frame_t frames[$];
  longint sent_bits;
  longint span_ns;
  longint allowed_bits;
  longint slack_bits;
  cfg = model.oper().cls[port].shaper[shaper];
  speed = model.oper().port[port].speed;
  cbs_frames(port, int'(cfg.tc), speed, from_cycle, frames);
  if (frames.size() < 2) return;
  sent_bits = 0;
  slack_bits = 0;
  for (int i = 0; i < frames.size() - 1; i++) begin
    sent_bits += frames[i].wire_ns * ct_wire::rate_mbps(speed) / 1000;
    if (frames[i].wire_ns * ct_wire::rate_mbps(speed) / 1000 > slack_bits)
      slack_bits = frames[i].wire_ns * ct_wire::rate_mbps(speed) / 1000;
  end
  span_ns = block_time_of(frames[frames.size()-1].valid) - block_time_of(frames[0].valid);
  allowed_bits = (longint'(cfg.idle_slope) * span_ns) >>> CBS_FRAC_W;
  $display("port %0d class %0d: %0d frames, %0d bits in %0d ns, idle slope allows %0d", port,
           cfg.tc, frames.size(), sent_bits, span_ns, allowed_bits);
  if (sent_bits > allowed_bits + longint'(cfg.hi_credit) + slack_bits) begin
    tb_error($sformatf("port %0d class %0d: %0d bits sent, the idle slope allows %0d", port,
                       cfg.tc, sent_bits, allowed_bits));
  end
  if (floor && sent_bits + longint'(cfg.hi_credit) + longint'(cfg.lo_credit) + slack_bits <
      allowed_bits) begin
    tb_error($sformatf("port %0d class %0d: only %0d bits sent, the idle slope gives %0d", port,
                       cfg.tc, sent_bits, allowed_bits));
  end
endfunction

// intervals measured from frame settle on
function automatic int unsigned cbs_intervals(int unsigned frames, int unsigned settle);
  return (frames > settle + 1) ? frames - settle - 1 : 1;
endfunction

// The mean spacing of the first beats of a backlogged class over N intervals may be off by the
// 16-cycle start bound at both ends over N. It must stay below a cycle, so that a shaper that is
// a cycle out on every frame fails.
function automatic real cbs_backlog_tolerance(int unsigned frames, int unsigned settle);
  real tolerance;
  tolerance = 2.0 * real'(CBS_START_SLACK) * CBS_CYCLE_NS / real'(cbs_intervals(frames, settle));
  $display("%0d frames, mean within %0.3f ns", frames, tolerance);
  if (tolerance >= CBS_CYCLE_NS) begin
    tb_error($sformatf("%0d frames allow %0.3f ns, which misses a cycle a frame", frames,
                       tolerance));
  end
  return tolerance;
endfunction

// One shaped class of a port fed back to back from another port under new settings. Every frame
// must leave on the express stream with its copy length, the first beats from frame settle on
// must come every expected ns on average within the tolerance, and the credit and rate checks
// must pass.
task automatic cbs_backlog_case(input int unsigned port, input int unsigned source,
                                input int unsigned shaper, input int unsigned tc,
                                input cbs_cfg_t cfg, input int unsigned copy_bytes,
                                input int unsigned frames, input int unsigned settle,
                                input real expected, input real tolerance);
  longint unsigned from_cycle;
  longint charge_ns;
  longint first_ns;
  longint last_ns;
  real mean;
  bit complete;
  int unsigned id[$];

  cbs_write(port, shaper, cfg);
  sched_commit_at(block_now + 20_000);
  from_cycle = cycle_at(sched_effective_ns);
  cbs_read_back(port);
  wait_until_ns(sched_effective_ns + 1_000);

  for (int i = 0; i < int'(frames); i++) begin
    id.push_back(sched_send(source, port, tc, copy_bytes + VLAN_TAG_BYTES));
  end
  sched_drain(1_000_000);

  complete = 1'b1;
  foreach (id[i]) begin
    if (!sched_seen.exists(id[i])) begin
      tb_error($sformatf("frame %0d of %0d bytes never started", id[i], copy_bytes));
      complete = 1'b0;
    end else if (sched_seen[id[i]].stream != 1'b0) begin
      tb_error($sformatf("frame %0d left on the preemptable stream", id[i]));
    end else if (sched_seen[id[i]].length != copy_bytes) begin
      tb_error($sformatf("frame %0d left with %0d bytes, expected %0d", id[i],
                         sched_seen[id[i]].length, copy_bytes));
    end
  end
  if (!complete) return;

  // mean spacing of the first beats against the rule
  charge_ns = ct_wire::frame_ns(int'(copy_bytes), sched.speed[port]);
  first_ns = block_time_of(sched_seen[id[settle]].valid_cycle);
  last_ns = block_time_of(sched_seen[id[frames-1]].valid_cycle);
  mean = real'(last_ns - first_ns) / real'(cbs_intervals(frames, settle));
  $display("idle slope %0d, %0d bytes (W = %0d ns): %0d first beats every %0.3f ns, %s %0.3f",
           cfg.idle_slope, copy_bytes, charge_ns, frames - settle, mean, "expected", expected);
  if (mean < expected - tolerance || mean > expected + tolerance) begin
    tb_error($sformatf("idle slope %0d, %0d bytes: first beats every %0.3f ns, expected %0.3f",
                       cfg.idle_slope, copy_bytes, mean, expected));
  end

  sched_check_shaper(port, shaper, from_cycle);
  sched_check_rate(port, shaper, from_cycle, 1'b1);
endtask

// per-class counters against the model, and their sums against the port counters
task automatic sched_check_class_counters();
  logic [APB_DW-1:0] value;
  longint sent;
  longint refused;
  longint passed;
  longint outcomes;
  read_counters();
  passed = 0;
  outcomes = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    sent = 0;
    refused = 0;
    for (int word = 0; word < NUM_CLASS_CNT; word++) begin
      u_apb.read_ok(REG_CLASS_CNT_BASE + 16'(port) * REG_CLASS_CNT_STRIDE + 16'(4 * word), value);
      if (word < NUM_TC) sent += longint'(value);
      else refused += longint'(value);
    end
    if (sent != longint'(counters[port][CNT_TX_EXPRESS]) +
        longint'(counters[port][CNT_TX_PREEMPT])) begin
      tb_error($sformatf("port %0d: TX_CLASS sum %0d, TX_EXPRESS + TX_PREEMPT %0d", port, sent,
                         counters[port][CNT_TX_EXPRESS] + counters[port][CNT_TX_PREEMPT]));
    end
    if (refused != longint'(counters[port][CNT_DROP_QUEUE_FULL]) +
        longint'(counters[port][CNT_DROP_OVERRUN])) begin
      tb_error($sformatf("port %0d: DROP_CLASS sum %0d, DROP_QUEUE_FULL + DROP_OVERRUN %0d", port,
                         refused, counters[port][CNT_DROP_QUEUE_FULL] +
                         counters[port][CNT_DROP_OVERRUN]));
    end
    passed += longint'(counters[port][CNT_RX_PASSED]);
    outcomes += longint'(counters[port][CNT_TX_EXPRESS]) +
        longint'(counters[port][CNT_TX_PREEMPT]) + longint'(counters[port][CNT_DROP_QUEUE_FULL]) +
        longint'(counters[port][CNT_DROP_OVERRUN]);
  end
  if (passed != outcomes) begin
    tb_error($sformatf("%0d unicast frames passed, %0d copies sent, refused or discarded", passed,
                       outcomes));
  end
endtask

// exact replay of one shaped class on an otherwise idle port

localparam longint CBS_GUARD_BASE_NS = 252;
localparam longint CBS_OPEN_LOOKBACK_NS = 100_000;
localparam longint unsigned CBS_IDLE_START_MIN = 9;
localparam longint unsigned CBS_IDLE_START_MAX = 16;
localparam longint unsigned CBS_EDGE_CYCLES = 2;
localparam longint unsigned CBS_CHOICE_LIMIT = 200_000;

typedef struct {
  longint unsigned eligible;
  longint unsigned select;
  longint unsigned first;
  longint unsigned last;
  longint          credit;
  bit              ahead;
} cbs_choice_t;

// opening of the window of a class at the egress lead of cycle m, SCHED_NEVER_NS when the gate
// is closed there
function automatic longint cbs_lead_opening(int unsigned port, int unsigned tc,
                                            longint unsigned m);
  return sched.open_since(port, int'(tc), block_time_of(m) + longint'(EGRESS_LEAD_NS),
                          CBS_OPEN_LOOKBACK_NS);
endfunction

// gate and guard band of a choice in cycle m, seen at the egress lead
function automatic bit cbs_fits(int unsigned port, int unsigned tc, longint charge_ns,
                                longint unsigned m);
  longint now_ns;
  longint close;
  longint base;
  longint opened;
  now_ns = block_time_of(m);
  close = ct_sched_model::close_time(sched.line[port], int'(tc),
                                     now_ns + longint'(EGRESS_LEAD_NS));
  opened = cbs_lead_opening(port, tc, m);
  if (close < 0) return 0;
  base = now_ns + CBS_GUARD_BASE_NS;
  if (opened >= 0 && opened != SCHED_NEVER_NS && opened - 1 > base) base = opened - 1;
  return close == SCHED_NEVER_NS || charge_ns + longint'(GUARD_MARGIN_NS) <= close - base;
endfunction

// Steps the shaper from cycle from on, with the class backlogged, to the choice of a frame: the
// first cycle at least 8 after the credit became zero or more and 7 after the last selection in
// which the gate and guard band pass. With defer set, a cycle whose gate is open is passed over,
// so the frame is chosen ahead of the next opening; with hurry set, the frame is chosen 8 cycles
// after its credit became zero or more whatever the guard band says. New parameters apply from
// the cycle after flip_cycle. The shaper is left charged for the frame.
function automatic cbs_choice_t cbs_next_choice(int unsigned port, int unsigned tc,
                                                ct_cbs_shaper shaper, cbs_cfg_t new_cfg,
                                                longint unsigned flip_cycle,
                                                longint unsigned from, longint unsigned last_select,
                                                longint charge_ns, bit defer, bit hurry);
  cbs_choice_t choice;
  longint opened;
  choice = '{eligible: 0, select: 0, first: 0, last: 0, credit: 0, ahead: 0};
  for (longint unsigned k = from + 1; k < from + CBS_CHOICE_LIMIT; k++) begin
    gate_segment_t s;
    bit fits;
    if (k == flip_cycle + 1) shaper.retune(new_cfg);
    fits = cbs_fits(port, tc, charge_ns, k);
    opened = cbs_lead_opening(port, tc, k);
    s = sched.segment(port, block_time_of(k - 1));
    if (choice.eligible != 0 && k >= choice.eligible + CBS_CHOICE_DELAY &&
        k >= last_select + CBS_SPACING &&
        (hurry || (fits && !(defer && block_time_of(k) >= opened)))) begin
      choice.select = k;
      choice.credit = shaper.credit;
      choice.ahead = block_time_of(k) < opened;
      if (opened == SCHED_NEVER_NS) begin
        choice.first = 0;
        choice.last = 0;
      end else if (choice.ahead) begin
        choice.first = cycle_at(opened) + 2;
        choice.last = choice.first;
      end else begin
        choice.first = k + CBS_IDLE_START_MIN;
        choice.last = k + CBS_IDLE_START_MAX;
      end
      shaper.select(charge_ns, block_time_of(k) - block_time_of(k - 1), s.gates[tc]);
      return choice;
    end
    shaper.advance(block_time_of(k) - block_time_of(k - 1), 1'b1, s.gates[tc]);
    if (choice.eligible == 0 && shaper.credit >= 0) choice.eligible = k;
  end
  return choice;
endfunction
