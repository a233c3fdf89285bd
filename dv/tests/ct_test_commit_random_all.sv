// random commits under full load on all eight ports that change the stream tables, filters,
// gates, meters and recovery parameters together with the port gate control lists; every
// frame is predicted from the version of its first beat, and on every port each frame start
// and hold_o around each effective time follow the list in force
localparam longint COMMIT_HOLD_WINDOW_NS = 3_000;
int unsigned commit_starts_checked;
int unsigned commit_hold_compared;
int unsigned commit_hold_edges;

task automatic test_commit_random_all();
  localparam vid_t VID = 100;
  localparam int unsigned HOSTS = 4;
  localparam int unsigned STREAM_BASE = 200;
  localparam int unsigned REFILL = 4;
  localparam int unsigned GATES = 8;
  localparam int unsigned METERS = 8;
  int unsigned commits;
  int unsigned frames_sent;
  bit built[tbl_id_e];
  bit stop;
  seq_t next_seq[int];
  int unsigned anchor_sent[NUM_PORTS];
  int unsigned changes[string];
  tbl_id_e probed[$] = '{TBL_GATE, TBL_GATE_LIST, TBL_METER, TBL_RCVY};

  if (!$value$plusargs("commits=%d", commits)) commits = 4;
  start_dut();
  sched = new();
  for (int port = 0; port < NUM_PORTS; port++) sched_next_event[port] = tx_events[port].size();
  commit_class.delete();
  commit_starts_checked = 0;
  commit_hold_compared = 0;
  commit_hold_edges = 0;
  foreach (anchor_sent[p]) anchor_sent[p] = 0;
  foreach (probed[i]) begin
    bit present;
    feature_probe(probed[i], present);
    built[probed[i]] = present;
    if (!present) tb_error($sformatf("table %s is not built", probed[i].name()));
  end

  // the streams and load of commit_random_load, and a first list on every port
  vlan_write(VID, '1, '0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int host = 0; host < HOSTS; host++) begin
      stream_cfg_t config_entry;
      config_entry = '0;
      config_entry.rtag_ports = '1;
      tsn_stream(stream_t'(STREAM_BASE + HOSTS * port + host), load_host(port ^ 1, host), VID,
                 port_mask_t'(1 << (port ^ 1)), config_entry);
    end
    gcl_write(port, random_port_list());
  end
  for (int g = 0; g < GATES; g++) gate_fixed(g, 1'b1);
  for (int m = 0; m < METERS; m++) meter_write(m, meter_params(0, '1, 0, '1));
  commit_with_lists(changes);
  tx_by_da.delete();
  commit_watch = 1'b1;

  stop = 1'b0;
  frames_sent = 0;
  fork
    begin
      while (!stop) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          while (rx_queue[port].size() < REFILL) begin
            int unsigned host;
            int stream;
            host = $urandom_range(HOSTS - 1);
            stream = STREAM_BASE + HOSTS * port + host;
            if (!next_seq.exists(stream)) next_seq[stream] = '0;
            void'(send(port, rtag_frame(load_host(port ^ 1, host), 1'b1, VID, pcp_t'($urandom_range(7)),
                                        next_seq[stream], $urandom_range(200, 64), new_id(), 1'b0,
                                        unicast_mac(32'h7800 + port))));
            next_seq[stream]++;
            if (host == 0) anchor_sent[port]++;
            frames_sent++;
          end
        end
        @(posedge clk);
      end
    end
    begin
      for (int c = 0; c < commits; c++) begin
        random_change_set(built, changes);
        random_port_lists(changes);
        commit_with_lists(changes);
        if (c % 20 == 19) $display("commit target: %0d commits at cycle %0d", c + 1, cycle);
      end
      stop = 1'b1;
    end
  join
  drain_and_check();
  commit_check_starts();
  commit_watch = 1'b0;

  // the anchor streams lost and doubled nothing
  for (int port = 0; port < NUM_PORTS; port++) begin
    mac_t anchor;
    anchor = load_host(port ^ 1, 0);
    check_equal($sformatf("anchor stream of port %0d frames out", port),
                CNT_W'(tx_by_da.exists(anchor) ? tx_by_da[anchor] : 0), CNT_W'(anchor_sent[port]));
  end
  if (commit_starts_checked == 0) tb_error("no frame start was checked against the port lists");
  if (commit_hold_compared == 0) tb_error("no hold_o cycle was compared around a commit");
  $display("commit target: %0d commits under full load, %0d frames", commits, frames_sent);
  $display("commit target: %0d frame starts checked, %0d hold_o cycles compared, %0d %s",
           commit_starts_checked, commit_hold_compared, commit_hold_edges,
           "port commits that move hold_o at the effective time");
  for (int port = 0; port < NUM_PORTS; port++) begin
    $display("commit target: port %0d first beats within %0d ns of a flip: %0d old, %0d new", port,
             NEAR_FLIP_NS, near_flip_old[port], near_flip_new[port]);
  end
  foreach (changes[kind]) $display("commit target: %0d changes of %s", changes[kind], kind);
  $display("commit target: not exercised by this test: shapers, hold and release advance, %s",
           "oversize blocking and splitting");
endtask

// Lists whose gates are open except, in one list of four, one class for 1 to 3 us. Any other
// closure would hold frames back longer than the full load allows. The extension is 0, so a
// commit always cuts the old cycle and its outcome never depends on when the engine decided.
function automatic ct_gcl random_port_list();
  ct_gcl list;
  int unsigned entries;
  int closed_entry;
  longint cycle_ns;
  logic [NUM_TC-1:0] gates;
  list = new(0, 0);
  if ($urandom_range(7) == 0) return list;
  entries = $urandom_range(4, 2);
  closed_entry = ($urandom_range(3) == 0) ? int'($urandom_range(entries - 1)) : -1;
  cycle_ns = 0;
  for (int e = 0; e < int'(entries); e++) begin
    longint interval_ns;
    gates = '1;
    interval_ns = longint'($urandom_range(8_000, 2_000));
    if (e == closed_entry) begin
      gates[$urandom_range(NUM_TC - 1)] = 1'b0;
      interval_ns = longint'($urandom_range(3_000, 1_000));
    end
    list.add(gcl_op_e'($urandom_range(2)), gates, interval_ns);
    cycle_ns += interval_ns;
  end
  list.cycle_ns = cycle_ns;
  return list;
endfunction

// new lists on one to eight ports, all eight in one staging of four
task automatic random_port_lists(ref int unsigned changes[string]);
  port_mask_t ports;
  ports = ($urandom_range(3) == 0) ? '1 : port_mask_t'($urandom_range(255, 1));
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (!ports[port]) continue;
    gcl_write(port, random_port_list());
    changes["port gate control lists"]++;
  end
endtask

// arms at a random time, hands the written lists to the schedule model, waits for the sync,
// then checks the ports around the effective time
task automatic commit_with_lists(ref int unsigned changes[string]);
  longint time_ns;
  longint cycle_ns;
  longint effective;
  random_commit_time(changes, time_ns, cycle_ns);
  sched_arm(time_ns, cycle_ns);
  effective = sched_effective_ns;
  sched_commit_done();
  wait_until_ns(effective + COMMIT_HOLD_WINDOW_NS + 1_000);
  for (int port = 0; port < NUM_PORTS; port++) begin
    commit_hold_compared += sched_check_hold(port, cycle_at(effective - COMMIT_HOLD_WINDOW_NS),
                                             cycle_at(effective + COMMIT_HOLD_WINDOW_NS));
    if (sched.hold_expected(port, effective - 1) != sched.hold_expected(port, effective)) begin
      commit_hold_edges++;
    end
  end
  commit_check_starts();
endtask

// every first beat whose frame the scoreboard has matched, against the gate and the guard band
// of its port as the design knew them
function automatic void commit_check_starts();
  for (int port = 0; port < NUM_PORTS; port++) begin
    while (sched_next_event[port] < tx_events[port].size()) begin
      ct_tb_tx_event e;
      longint check_ns;
      longint base_ns;
      string why;
      e = tx_events[port][sched_next_event[port]];
      if (!commit_class.exists(e.id)) break;
      sched_next_event[port]++;
      if (commit_class[e.id] < 0) continue;
      check_ns = block_time_of(e.valid_cycle - 2);
      base_ns  = block_time_of(e.valid_cycle - 3);
      if (check_ns < 0 || base_ns < 0) begin
        tb_error($sformatf("port %0d: frame %0d started too long ago to be checked", port, e.id));
        continue;
      end
      commit_starts_checked++;
      if (!sched.may_start(port, commit_class[e.id], int'(e.length), check_ns, base_ns,
                           SCHED_COMMIT_SLACK_NS, why)) begin
        tb_error($sformatf("port %0d: frame %0d class %0d valid in cycle %0d: %s", port, e.id,
                           commit_class[e.id], e.valid_cycle, why));
      end
    end
  end
endfunction
