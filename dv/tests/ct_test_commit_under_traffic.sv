// Random commits under full load on all eight ports. Each commit changes VLAN tagging, priority
// maps, preemption status, stream identification entries and stream edits, and the model checks
// every copy against the version of its first byte.
localparam vid_t COMMIT_VID = 2;
localparam int unsigned COMMIT_HOSTS = 4;
localparam int unsigned COMMIT_FLOWS = 4;
localparam int unsigned COMMIT_HANDLES = 16;

mac_t commit_host[NUM_PORTS][COMMIT_HOSTS];
sid_key_t commit_key_pool[$];
bit commit_traffic_on;
bit commit_hold[NUM_PORTS];
int unsigned commit_short_percent = 25;
seq_t commit_seq;

task automatic test_commit_under_traffic();
  int unsigned commits;
  logic [APB_DW-1:0] count;

  if (!$value$plusargs("commits=%d", commits)) commits = 6;
  commit_setup();
  for (int i = 0; i < int'(COMMIT_HANDLES) / 2; i++) commit_random_stream();
  foreach (commit_key_pool[i]) if ($urandom_range(1) != 0) commit_key_set(commit_key_pool[i]);
  commit();

  fork
    commit_traffic();
  join_none
  commit_traffic_on = 1'b1;
  wait_cycles(2000);
  for (int i = 0; i < int'(commits); i++) begin
    commit_random_changes();
    commit($urandom_range(3000, 500));
    wait_cycles($urandom_range(1500, 200));
  end

  // the last flip lands in a frame from a MAC at 100 Mb/s, which outlasts the sync
  commit_random_changes();
  commit_slow_flip(4);
  commit_traffic_on = 1'b0;
  drain_and_check();
  u_apb.read_ok(REG_COMMIT_COUNT, count);
  check_equal("COMMIT_COUNT", count, CNT_W'(commits + 3));
endtask

// hosts per port, learned in COMMIT_VID, and the pool of stream keys the traffic can hit
task automatic commit_setup();
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  start_dut();
  commit_seq = '0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int h = 0; h < COMMIT_HOSTS; h++) commit_host[port][h] = unicast_mac(32'h2000 + 16 * port + h);
  end
  vlan_write(COMMIT_VID, '1, 8'h00);
  for (int port = 0; port < NUM_PORTS; port++) begin
    u_apb.port_write(port, REG_PORT_VLAN, port_vlan_value(COMMIT_VID, 0, 1'b0, 1'b1));
    u_apb.port_write(port, REG_PORT_PREEMPT, 32'h55);
  end
  commit();
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int h = 0; h < COMMIT_HOSTS; h++) begin
      void'(send(port, l2_frame(BROADCAST, commit_host[port][h], 1'b1, COMMIT_VID, '0, 64,
                                new_id())));
    end
  end
  wait_drain();

  commit_key_pool.delete();
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int h = 0; h < COMMIT_HOSTS; h++) begin
      commit_key_pool.push_back(dest_key(commit_host[port][h], COMMIT_VID));
      commit_key_pool.push_back(source_key(commit_host[port][h], COMMIT_VID));
    end
    for (int flow = 0; flow < COMMIT_FLOWS; flow++) begin
      commit_key_pool.push_back(commit_ip_key(port, flow, 1'b0));
      commit_key_pool.push_back(commit_ip_key(port, flow, 1'b1));
    end
  end
endtask

// IP flows of a port always go to the first host of its partner
function automatic logic [31:0] commit_ip4(int unsigned port, int unsigned flow, bit source);
  return source ? 32'h0a00_0000 + 32'(16 * port + flow) : 32'h0a01_0000 + 32'(flow);
endfunction

function automatic ip_addr_t commit_ip6(int unsigned port, int unsigned flow, bit source);
  return {16'hfd00, source ? 16'h0001 : 16'h0002, 80'h0, 8'(port), 8'(flow)};
endfunction

function automatic sid_key_t commit_ip_key(int unsigned port, int unsigned flow, bit ipv6);
  sid_key_t key;
  key = '0;
  key.method = SID_METHOD_IP;
  key.mac = commit_host[port^1][0];
  key.vid = COMMIT_VID;
  key.ipv6 = ipv6;
  key.src_ip = ipv6 ? commit_ip6(port, flow, 1'b1) : ip_addr_t'(commit_ip4(port, flow, 1'b1));
  key.dst_ip = ipv6 ? commit_ip6(port, flow, 1'b0) : ip_addr_t'(commit_ip4(port, flow, 1'b0));
  key.dscp = 6'(8 * flow + 1);
  key.protocol = 8'd17;
  key.src_port = 16'(5000 + flow);
  key.dst_port = 16'(6000 + flow);
  return key;
endfunction

// One frame from a host of the port to a host of its partner. Flows 4 and 5 have no IP key, so
// their frames fall back to the layer-2 keys.
function automatic bytes_t commit_frame(int unsigned port, int unsigned length);
  int unsigned kind;
  int unsigned flow;
  int unsigned tagging;
  bit has_tag;
  vid_t vid;
  pcp_t pcp;
  mac_t sa;
  mac_t da;
  bytes_t data;

  sa = commit_host[port][$urandom_range(COMMIT_HOSTS - 1)];
  da = commit_host[port^1][$urandom_range(COMMIT_HOSTS - 1)];
  tagging = $urandom_range(9);
  has_tag = tagging < 8;
  vid = (tagging < 6) ? COMMIT_VID : '0;
  pcp = pcp_t'($urandom_range(7));
  kind = $urandom_range(9);
  flow = $urandom_range(COMMIT_FLOWS + 1);
  if (kind < 3) begin
    if (flow < COMMIT_FLOWS) da = commit_host[port^1][0];
    data = udp4_frame(da, sa, has_tag, vid, pcp, commit_ip4(port, flow, 1'b1),
                      commit_ip4(port, flow, 1'b0), 6'(8 * flow + 1), 16'(5000 + flow),
                      16'(6000 + flow), length, new_id());
  end else if (kind < 5) begin
    if (flow < COMMIT_FLOWS) da = commit_host[port^1][0];
    if (length < 80) length = 80;
    data = udp6_frame(da, sa, has_tag, vid, pcp, commit_ip6(port, flow, 1'b1),
                      commit_ip6(port, flow, 1'b0), 6'(8 * flow + 1), 16'(5000 + flow),
                      16'(6000 + flow), length, new_id());
  end else begin
    data = l2_frame(da, sa, has_tag, vid, pcp, length, new_id());
  end

  // a third of the frames carry an R-TAG behind their tag
  if ($urandom_range(2) == 0) insert_rtag(data, has_tag ? 16 : 12, commit_seq++);
  return data;
endfunction

function automatic void insert_rtag(ref bytes_t data, input int unsigned offset, input seq_t seq);
  logic [8*RTAG_BYTES-1:0] tag;
  tag = {ETH_TYPE_RTAG, 16'h0000, seq};
  for (int i = 0; i < RTAG_BYTES; i++) data.insert(offset, tag[8*i+:8]);
endfunction

// Every port sends to its partner of the same speed at line rate. Edits add at most 10 bytes to
// a copy, and frame lengths average about 600 bytes, so the egress backlog stays far below the
// queue limits over a run.
task automatic commit_traffic();
  localparam int unsigned DEPTH = 2;
  forever begin
    @(posedge clk);
    if (!commit_traffic_on) continue;
    for (int port = 0; port < NUM_PORTS; port++) begin
      while (!commit_hold[port] && rx_queue[port].size() < DEPTH) begin
        int unsigned length;
        length = ($urandom_range(99) < commit_short_percent) ? $urandom_range(128, 60) :
            $urandom_range(1508, 60);
        void'(send(port, commit_frame(port, length)));
      end
    end
  end
endtask

task automatic commit_random_stream();
  stream_cfg_t stream_config;
  stream_config = '0;
  stream_config.rewrite_en = $urandom_range(2) == 0;
  stream_config.rw_da = unicast_mac(32'h5000 + $urandom_range(255));
  stream_config.rw_vid = vid_t'($urandom_range(4094, 1));
  stream_config.rw_pcp = pcp_t'($urandom_range(7));
  stream_config.rtag_ports = port_mask_t'($urandom());
  if ($urandom_range(5) == 0) stream_config.max_sdu = len_t'($urandom_range(1500, 200));
  stream_write(stream_t'($urandom_range(COMMIT_HANDLES, 1)), stream_config);
endtask

// insert or change the handle of a key
task automatic commit_key_set(input sid_key_t key);
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  sid_insert(key, stream_t'($urandom_range(COMMIT_HANDLES, 1)), status, slot);
  if (status != TST_OK) tb_error($sformatf("sid insert: %s", status.name()));
endtask

task automatic commit_key_delete(input sid_key_t key);
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  table_expect(TBL_SID, TOP_DELETE, 1'b0, 0, tbl_data_t'(key), TST_OK, slot, response);
endtask

task automatic commit_random_changes();
  logic [APB_DW-1:0] value;

  // tagging
  vlan_write(COMMIT_VID, '1, port_mask_t'($urandom()));

  // Priority maps change often and preemption status seldom. A copy classed under the wrong
  // version then leaves on the wrong stream, which the scoreboard sees.
  for (int i = 0; i < 3; i++) begin
    value = '0;
    for (int pcp = 0; pcp < NUM_TC; pcp++) value[3*pcp+:3] = 3'($urandom_range(7));
    u_apb.port_write($urandom_range(NUM_PORTS - 1), REG_PORT_PRIO_MAP, value);
  end
  if ($urandom_range(1) != 0) begin
    u_apb.port_write($urandom_range(NUM_PORTS - 1), REG_PORT_PREEMPT, 32'($urandom_range(255)));
  end

  // stream identification entries and stream edits
  for (int i = 0; i < 4; i++) begin
    sid_key_t key;
    key = commit_key_pool[$urandom_range(commit_key_pool.size() - 1)];
    if (model.admin.sid.exists(key) && $urandom_range(1) != 0) commit_key_delete(key);
    else commit_key_set(key);
  end
  for (int i = 0; i < 3; i++) commit_random_stream();
endtask

// Arms a commit, lets the port's MAC fall to 100 Mb/s and starts one long frame well before the
// flip. The engine must wait for that frame's decision before it syncs, so the commit cannot
// complete before the frame's last beat.
task automatic commit_slow_flip(input int unsigned port);
  logic [TIME_W-1:0] when;
  logic [APB_DW-1:0] count_before;
  ct_tb_frame slow;
  u_apb.read_ok(REG_COMMIT_COUNT, count_before);
  when = ptp_now + TIME_W'(COMMIT_LEAD_NS) + TIME_W'(40_000);
  u_apb.write_ok(REG_COMMIT_TIME_LO, when[31:0]);
  u_apb.write_ok(REG_COMMIT_TIME_HI, when[63:32]);
  u_apb.write_ok(REG_COMMIT_CYCLE, '0);
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
  commit_hold[port] = 1'b1;
  while (rx_queue[port].size() != 0 || rx_busy[port] != 0) @(posedge clk);
  port_speed[port] = SPEED_100M;
  slow = send(port, commit_frame(port, 1400));
  if (ptp_now + 5_000 > when) tb_error("the slow frame starts too close to the flip");
  commit_wait_done(slow, count_before);
  port_speed[port] = (port < 2) ? SPEED_10G : SPEED_1G;
  commit_hold[port] = 1'b0;
endtask

// polls until the commit has synced, then checks it did not end before the slow frame
task automatic commit_wait_done(input ct_tb_frame slow, input logic [APB_DW-1:0] count_before);
  localparam int unsigned POLL = 64;
  logic [APB_DW-1:0] value;
  longint unsigned done_cycle;
  longint unsigned slow_end;
  done_cycle = 0;
  while (done_cycle == 0 && cycle < max_cycles) begin
    wait_cycles(POLL);
    u_apb.read_ok(REG_COMMIT_STATUS, value);
    if (value[2] && !value[0]) done_cycle = cycle;
  end
  while (rx_queue[slow.port].size() != 0 || rx_busy[slow.port] != 0) @(posedge clk);
  wait_cycles(2);
  if (!sent_last_cycle.exists(slow.id)) begin
    tb_error("the slow frame never ended");
    return;
  end
  slow_end = sent_last_cycle[slow.id];
  if (done_cycle <= slow_end) begin
    tb_error($sformatf("commit done by cycle %0d, before the last beat of an old frame in %0d",
                       done_cycle, slow_end));
  end
  u_apb.read_ok(REG_COMMIT_COUNT, value);
  check_equal("COMMIT_COUNT", value, count_before + 1);
endtask
