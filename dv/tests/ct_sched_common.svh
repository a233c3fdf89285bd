// shared steps of the scheduled traffic tests

localparam vid_t SCHED_VID = 1;
localparam longint SCHED_COMMIT_SLACK_NS = 400;
localparam int unsigned SCHED_ARM_CYCLES = 100;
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
// are kept: the stretch decision uses the later one and start checks accept either view.
task automatic sched_arm(input longint time_ns, input longint cycle_ns);
  logic [APB_DW-1:0] status;
  logic [APB_DW-1:0] low;
  logic [APB_DW-1:0] high;
  port_mask_t written;
  bit certain;
  written = model.gcl_written;
  u_apb.write_ok(REG_COMMIT_TIME_LO, 32'(time_ns));
  u_apb.write_ok(REG_COMMIT_TIME_HI, 32'(time_ns >> 32));
  u_apb.write_ok(REG_COMMIT_CYCLE, 32'(cycle_ns));
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
  wait_cycles(SCHED_ARM_CYCLES);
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
                           sched_known_ns, sched_stretched[port]);
    if (!certain) begin
      tb_error($sformatf("port %0d: the commit lands on a stretch decision, so the test is void",
                         port));
    end
  end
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
endtask

task automatic sched_commit_at(input longint time_ns, input longint cycle_ns = 0);
  sched_arm(time_ns, cycle_ns);
  sched_commit_done();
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
                         SCHED_COMMIT_SLACK_NS, why)) begin
      tb_error($sformatf("port %0d: frame %0d class %0d valid in cycle %0d: %s", port, e.id,
                         sched_class[e.id], e.valid_cycle, why));
    end
  end
endfunction

function automatic void sched_check_all_starts();
  for (int port = 0; port < NUM_PORTS; port++) sched_check_starts(port);
endfunction

// cycles from the first cycle at or after the opening to the first valid beat of the frame
function automatic int sched_start_delay(int unsigned id, longint open_ns);
  longint unsigned opened;
  if (!sched_seen.exists(id)) return -1;
  opened = cycle_at(open_ns);
  if (sched_seen[id].valid_cycle < opened) return -2;
  return int'(sched_seen[id].valid_cycle - opened);
endfunction

// the first frame of a window must start within the limit of its gate opening
function automatic void sched_expect_first(int unsigned id, longint open_ns, string what);
  int delay;
  delay = sched_start_delay(id, open_ns);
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
    expected = sched.hold_expected(port, check_ns);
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

// A copy the test expects to be discarded at its queue head. It leaves TX_ENQUEUED, so the
// egress invariant still holds at idle. Returns 0 if no such copy is waiting.
function automatic bit sched_allow_drop(int unsigned id);
  foreach (scoreboard.flows[key]) begin
    foreach (scoreboard.flows[key][i]) begin
      if (frame_id(scoreboard.flows[key][i].bytes) == longint'(id)) begin
        scoreboard.flows[key][i].optional = 1'b1;
        model.count(scoreboard.flows[key][i].out_port, CNT_TX_ENQUEUED, -1, 0);
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction
