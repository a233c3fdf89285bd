// random commits under full load on all eight ports; every frame is predicted from the version
// bound at its first byte, and the streams no commit touches must lose and double nothing
task automatic test_commit_random_load();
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
  string missing;
  tbl_id_e probed[$] = '{TBL_GATE, TBL_GATE_LIST, TBL_METER, TBL_RCVY};

  if (!$value$plusargs("commits=%d", commits)) commits = 4;
  start_dut();
  foreach (anchor_sent[p]) anchor_sent[p] = 0;
  foreach (probed[i]) begin
    bit present;
    feature_probe(probed[i], present);
    built[probed[i]] = present;
  end

  // every port sends tagged R-TAG frames to its neighbour; host 0 of each port is the anchor
  // stream that no commit changes
  vlan_write(VID, '1, '0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int host = 0; host < HOSTS; host++) begin
      stream_cfg_t config_entry;
      config_entry = '0;
      config_entry.rtag_ports = '1;
      tsn_stream(stream_t'(STREAM_BASE + HOSTS * port + host), load_host(port ^ 1, host), VID,
                 port_mask_t'(1 << (port ^ 1)), config_entry);
    end
  end
  if (built[TBL_GATE]) for (int g = 0; g < GATES; g++) gate_fixed(g, 1'b1);
  if (built[TBL_METER]) for (int m = 0; m < METERS; m++) meter_write(m, meter_params(0, '1, 0, '1));
  commit();
  tx_by_da.delete();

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
        random_commit(changes);
        if (c % 20 == 19) $display("commit target: %0d commits at cycle %0d", c + 1, cycle);
      end
      stop = 1'b1;
    end
  join
  drain_and_check();

  // the anchor streams lost and doubled nothing
  for (int port = 0; port < NUM_PORTS; port++) begin
    mac_t anchor;
    anchor = load_host(port ^ 1, 0);
    check_equal($sformatf("anchor stream of port %0d frames out", port),
                CNT_W'(tx_by_da.exists(anchor) ? tx_by_da[anchor] : 0), CNT_W'(anchor_sent[port]));
  end
  missing = "";
  if (!built[TBL_GATE]) missing = {missing, " stream gates,"};
  if (!built[TBL_METER]) missing = {missing, " meters,"};
  if (!built[TBL_RCVY]) missing = {missing, " recovery parameters,"};
  $display("commit target: %0d commits under full load, %0d frames", commits, frames_sent);
  foreach (changes[kind]) $display("commit target: %0d changes of %s", changes[kind], kind);
  if (missing != "") begin
    $display("commit target: not exercised, not built:%s", missing.substr(0, missing.len() - 2));
  end
  $display("commit target: not exercised by this test: port gate control lists, shapers, %s",
           "oversize blocking and splitting");
endtask

function automatic mac_t load_host(input int unsigned port, input int unsigned host);
  return unicast_mac(32'h7000 + 16 * port + host);
endfunction

// One staging of random changes across the tables. Edits never lengthen a frame, so the ports
// stay at line rate without queues growing: R-TAGs are kept or removed and their numbers may
// be replaced by generated ones, tags are rewritten in place or removed, and drops only thin
// the traffic. Meters are either generous enough never
// to leave green in the run or have no tokens at all, so a reset at the flip cannot change a
// color.
task automatic random_change_set(input bit built[tbl_id_e], ref int unsigned changes[string]);
  localparam vid_t VID = 100;
  localparam int unsigned HOSTS = 4;
  localparam int unsigned STREAM_BASE = 200;
  int unsigned streams;
  streams = $urandom_range(6, 1);
  for (int i = 0; i < streams; i++) begin
    int unsigned port;
    int unsigned host;
    stream_t stream;
    stream_cfg_t config_entry;
    port = $urandom_range(NUM_PORTS - 1);
    host = $urandom_range(HOSTS - 1, 1);
    stream = stream_t'(STREAM_BASE + HOSTS * port + host);
    config_entry = '0;
    config_entry.rtag_ports = $urandom_range(1) != 0 ? '1 : '0;
    config_entry.rewrite_en = 1'($urandom_range(1));
    config_entry.rw_da = load_host(port ^ 1, $urandom_range(HOSTS - 1, 1));
    config_entry.rw_vid = VID;
    config_entry.rw_pcp = pcp_t'($urandom_range(7));
    config_entry.max_sdu = ($urandom_range(3) == 0) ? len_t'(120) : '0;
    if (built[TBL_GATE]) begin
      config_entry.gate_en = 1'($urandom_range(1));
      config_entry.gate = gate_t'($urandom_range(7));
      changes["stream gate bindings"] += config_entry.gate_en;
    end
    if (built[TBL_METER] && port >= 2) begin
      config_entry.meter_en = 1'($urandom_range(1));
      config_entry.meter = meter_t'(port);
      changes["meter bindings"] += config_entry.meter_en;
    end
    if (built[TBL_RCVY]) begin
      rcvy_entry_t params;
      config_entry.seq_rcvy_en = 1'($urandom_range(1));
      config_entry.seq_gen_en = $urandom_range(3) == 0;
      params = rcvy_params($urandom_range(32, 1), 0, 1'($urandom_range(1)));
      rcvy_write(stream, params);
      changes["recovery parameters"]++;
      changes["sequence generation"] += config_entry.seq_gen_en;
    end
    stream_write(stream, config_entry);
    changes["stream filters and edits"]++;
  end

  // port lists: forwarding masks, the untagged set, priority maps
  if ($urandom_range(1) != 0) begin
    int unsigned port;
    port = $urandom_range(NUM_PORTS - 1);
    fdb_static(load_host(port ^ 1, $urandom_range(HOSTS - 1, 1)), VID,
               $urandom_range(1) != 0 ? port_mask_t'(1 << (port ^ 1)) : '0);
    changes["forwarding port masks"]++;
  end
  if ($urandom_range(1) != 0) begin
    vlan_write(VID, '1, port_mask_t'($urandom_range(255)));
    changes["VLAN untagged sets"]++;
  end
  if ($urandom_range(1) != 0) begin
    u_apb.port_write($urandom_range(NUM_PORTS - 1), REG_PORT_PRIO_MAP, 32'($urandom) & 32'hff_ffff);
    changes["priority maps"]++;
  end

  // gate schedules above the exact minimum interval, and meters
  if (built[TBL_GATE] && $urandom_range(1) != 0) begin
    int unsigned gate;
    gate = $urandom_range(7);
    if ($urandom_range(2) == 0) gate_fixed(gate, 1'($urandom_range(1)));
    else begin
      bit open[$];
      longint intervals[$];
      pcp_t ipv[$];
      bit ipv_valid[$];
      longint cycle_ns;
      int unsigned entries;
      cycle_ns = 0;
      entries = $urandom_range(4, 2);
      for (int e = 0; e < entries; e++) begin
        open.push_back(1'($urandom_range(1)));
        intervals.push_back(longint'($urandom_range(30, 15)) * 1000);
        ipv.push_back(pcp_t'($urandom_range(7)));
        ipv_valid.push_back(1'($urandom_range(1)));
        cycle_ns += intervals[e];
      end
      gate_list(gate, 32 * gate, open, intervals, cycle_ns, longint'($urandom_range(20)) * 1000, ipv,
                ipv_valid);
    end
    changes["stream gate schedules"]++;
  end
  if (built[TBL_METER] && $urandom_range(1) != 0) begin
    meter_param_t params;
    params = $urandom_range(1) != 0 ? meter_params(0, '1, 0, '1) : meter_params(0, 0, 0, 0);
    params.color_aware = 1'($urandom_range(1));
    meter_write($urandom_range(NUM_PORTS - 1, 2), params);
    changes["meter parameters"]++;
  end
endtask

localparam longint GATE_EXACT_NS = 12_000;
localparam longint GATE_DECISION_CLEAR_NS = 2_000;

// a commit at a random future time, or at a past base time rolled forward by its cycle
task automatic random_commit(ref int unsigned changes[string]);
  logic [APB_DW-1:0] count_before;
  longint time_ns;
  longint cycle_ns;
  u_apb.read_ok(REG_COMMIT_COUNT, count_before);
  random_commit_time(changes, time_ns, cycle_ns);
  commit_arm(time_ns, cycle_ns);
  commit_wait(count_before);
endtask

// A past base time is placed so that the boundary it rolls to is at least a quarter cycle clear
// of now plus the lead, because the design takes now a few cycles before the bench. Both forms
// keep the stream gate rules exact for a gate written in the staging: no cycle of its old list
// starts near the arm write, where its stretch decision would be in doubt, and the effective
// time lies at least GATE_EXACT_NS after the gate's last transition, so a cut leaves no short
// interval.
task automatic random_commit_time(ref int unsigned changes[string], output longint time_ns,
                                  output longint cycle_ns);
  localparam int unsigned TRIES = 200;
  longint now;
  longint effective;
  gate_decision_clear();
  now = longint'(ptp_now);
  if ($urandom_range(3) == 0) begin
    longint fraction;
    longint cycles;
    cycle_ns = longint'($urandom_range(20_000, 3_000));
    fraction = longint'($urandom_range(32'(3 * cycle_ns / 4), 32'(cycle_ns / 4)));
    cycles = longint'($urandom_range(3, 2));
    time_ns = now + 64'(COMMIT_LEAD_NS) - cycles * cycle_ns - fraction;
    effective = now + 64'(COMMIT_LEAD_NS) + cycle_ns - fraction;
    if (gate_effective_clear(effective)) begin
      changes["commits at a past base time"]++;
      return;
    end
  end
  cycle_ns = 0;
  time_ns = now + 64'(COMMIT_LEAD_NS) + 500 + longint'($urandom_range(20_000));
  for (int i = 0; i < TRIES && !gate_effective_clear(time_ns); i++) time_ns += 500;
  if (!gate_effective_clear(time_ns)) tb_error("no effective time clear of the written gates");
  changes["commits at a future time"]++;
endtask

// the effective time is far enough from the last transition of every gate written
function automatic bit gate_effective_clear(input longint effective);
  foreach (model.tsn.gate_written[g]) begin
    if (effective - model.tsn.gates[g].last_boundary(effective - 1) < GATE_EXACT_NS) return 1'b0;
  end
  return 1'b1;
endfunction

// waits until no written gate starts a cycle in the next few microseconds
task automatic gate_decision_clear();
  forever begin
    longint now;
    longint wait_until;
    now = longint'(ptp_now);
    wait_until = -1;
    foreach (model.tsn.gate_written[g]) begin
      longint next;
      next = model.tsn.gates[g].next_cycle_start(now);
      if (next >= 0 && next - now < GATE_DECISION_CLEAR_NS) wait_until = next + 500;
    end
    if (wait_until < 0) return;
    wait_until_ptp_ns(wait_until);
  end
endtask
