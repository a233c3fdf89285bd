// Resets land in full traffic on all ports, once plain, once with a commit armed, once while
// the commit syncs and once while a table command runs. Ports exchange unicast in pairs of equal
// speed, so no egress runs above its line rate and the test allows no loss.
typedef enum int unsigned {
  RESET_PLAIN,
  RESET_ARMED,
  RESET_SYNCING,
  RESET_TABLE
} reset_kind_e;

bit reset_traffic_on;
bit reset_traffic_short;

task automatic test_reset_mid_traffic();
  localparam int unsigned ROUNDS = 4;
  localparam vid_t STAGED_VID = 5;
  localparam stream_t STAGED_STREAM = 9;
  mac_t hosts[NUM_PORTS];
  mac_t ghosts[NUM_PORTS];
  sid_key_t staged_key;
  int unsigned cuts_before;

  for (int port = 0; port < NUM_PORTS; port++) begin
    hosts[port]  = unicast_mac(32'h700 + port);
    ghosts[port] = unicast_mac(32'h780 + port);
  end
  staged_key = dest_key(unicast_mac(32'h7f0), 1);
  start_dut();
  fork
    reset_traffic(hosts);
  join_none

  for (int round = 0; round < ROUNDS; round++) begin
    reset_kind_e kind;
    kind = reset_kind_e'((round + seed) % ROUNDS);

    // learn, stage and commit the round's configuration
    reset_learn(hosts, ghosts);
    reset_stage(staged_key, STAGED_VID, STAGED_STREAM);
    commit();
    reset_traffic_short = 1'b0;
    reset_traffic_on = 1'b1;
    wait_cycles($urandom_range(6000, 1500));
    cuts_before = tx_cut_total();

    // the reset and what is open at that moment
    $display("round %0d: reset %s at cycle %0d", round, kind.name(), cycle);
    reset_stage(staged_key, STAGED_VID + 1, STAGED_STREAM + 1);
    case (kind)
      RESET_ARMED: begin
        reset_arm(20_000);
        wait_cycles($urandom_range(1000, 100));
      end
      RESET_SYNCING: begin
        reset_arm(500);
        reset_wait_flip();
        wait_cycles($urandom_range(3000));
      end
      RESET_TABLE: begin
        reset_table_start(hosts[0]);
        wait_cycles($urandom_range(4));
      end
      default: ;
    endcase
    reset_traffic_short = 1'b1;
    reset_dut(RESET_CYCLES, 1'b1);
    reset_first_accesses();
    wait_ready();
    $display("round %0d: egress frames cut by the reset: %0d", round, tx_cut_total() - cuts_before);

    // idle again: cells, outputs, counters and tables at their reset state
    reset_flush();
    wait_drain();
    model_check_outputs();
    check_counters();
    check_cells();
    reset_check_state(ghosts, staged_key, STAGED_VID, STAGED_STREAM);
  end

  // the switch works normally afterwards
  reset_learn(hosts, ghosts);
  reset_traffic_on = 1'b1;
  wait_cycles(4000);
  reset_traffic_on = 1'b0;
  drain_and_check();
  $display("egress frames cut by resets: %0d", tx_cut_total());
endtask

function automatic int unsigned tx_cut_total();
  int unsigned total;
  total = 0;
  for (int port = 0; port < NUM_PORTS; port++) total += tx_cut_count[port];
  return total;
endfunction

// Each port sends priority-tagged unicast to its partner at line rate. VLAN 1 leaves untagged, so
// a copy is 4 bytes shorter than its frame and the egress never falls behind. Through a reset
// and its sweep the frames are short, and refilling stops when ready_o rises, because the tables
// are empty then and the frames left in the MAC queues flood.
task automatic reset_traffic(input mac_t hosts[NUM_PORTS]);
  localparam int unsigned DEPTH = 2;
  bit was_low;
  was_low = 1'b0;
  forever begin
    @(posedge clk);
    if (!ready) was_low = 1'b1;
    if (ready && was_low) begin
      was_low = 1'b0;
      reset_traffic_on = 1'b0;
    end
    if (!reset_traffic_on) continue;
    for (int port = 0; port < NUM_PORTS; port++) begin
      while (rx_queue[port].size() < DEPTH) begin
        int unsigned length;
        length = reset_traffic_short ? $urandom_range(120, 60) : $urandom_range(1514, 60);
        void'(send(port, l2_frame(hosts[port^1], hosts[port], 1'b1, '0, pcp_t'($urandom_range(7)),
                                  length, new_id())));
      end
    end
  end
endtask

// One more frame per port after ready_o rises. It is the aborted fragment on a port whose MAC
// had nothing in flight, and a frame that floods everywhere else.
task automatic reset_flush();
  for (int port = 0; port < NUM_PORTS; port++) begin
    void'(send(port, l2_frame(unicast_mac(32'hff00 + port), '1, 1'b0, '0, '0, 60, new_id())));
  end
  wait_sent();
endtask

// hosts and the ghosts that are never heard again after the reset
task automatic reset_learn(input mac_t hosts[NUM_PORTS], input mac_t ghosts[NUM_PORTS]);
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  for (int port = 0; port < NUM_PORTS; port++) begin
    void'(send(port, l2_frame(BROADCAST, hosts[port], 1'b0, '0, '0, 64, new_id())));
    void'(send(port, l2_frame(BROADCAST, ghosts[port], 1'b0, '0, '0, 64, new_id())));
  end
  wait_drain();
endtask

// changes that the reset must wipe, plus preemptable classes for the traffic
task automatic reset_stage(input sid_key_t key, input vid_t vid, input stream_t handle);
  stream_cfg_t stream_config;
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  vlan_write(vid, 8'h3c, 8'h0c);
  stream_config = '0;
  stream_config.rtag_ports = 8'h81;
  stream_config.max_sdu = 12'd900;
  stream_write(handle, stream_config);
  sid_insert(key, handle, status, slot);
  if (status != TST_OK) tb_error($sformatf("sid insert before the reset: %s", status.name()));
  for (int port = 0; port < NUM_PORTS; port++) begin
    u_apb.port_write(port, REG_PORT_PREEMPT, 32'h0f);
    u_apb.port_write(port, REG_PORT_PRIO_MAP, 32'(port % 2 != 0 ? 24'h053977 : 24'hfac688));
  end
  u_apb.write_ok(REG_MAX_FRAME_LEN, 32'd2000);
endtask

task automatic reset_arm(input int unsigned margin_ns);
  logic [TIME_W-1:0] when;
  when = ptp_now + TIME_W'(COMMIT_LEAD_NS) + TIME_W'(margin_ns);
  u_apb.write_ok(REG_COMMIT_TIME_LO, when[31:0]);
  u_apb.write_ok(REG_COMMIT_TIME_HI, when[63:32]);
  u_apb.write_ok(REG_COMMIT_CYCLE, '0);
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
endtask

task automatic reset_wait_flip();
  localparam int unsigned FLIP_TIMEOUT = 20_000;
  logic [APB_DW-1:0] status;
  longint unsigned start;
  start = cycle;
  do begin
    wait_cycles(32);
    u_apb.read_ok(REG_COMMIT_STATUS, status);
    if (cycle - start > 64'(FLIP_TIMEOUT)) begin
      tb_error("the commit never flipped");
      break;
    end
  end while (status[0] || !status[1]);
endtask

// a command that is still busy when the reset comes
task automatic reset_table_start(input mac_t mac);
  fdb_entry_t entry;
  tbl_data_t data;
  logic [APB_DW-1:0] word;
  entry = '0;
  entry.is_static = 1'b1;
  entry.ports = 8'h80;
  entry.vid = 1;
  entry.mac = mac;
  data = tbl_data_t'(entry);
  for (int i = 0; i < TBL_WORDS; i++) u_apb.write_ok(REG_TBL_DATA + 16'(4 * i), data[32*i+:32]);
  word = '0;
  word[3:0] = TBL_FDB;
  word[6:4] = TOP_INSERT;
  word[TBL_START_BIT] = 1'b1;
  u_apb.write_ok(REG_TBL_CMD, word);
endtask

// an access in the first cycle after release, and a table read held by the sweep
task automatic reset_first_accesses();
  logic [APB_DW-1:0] value;
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  vlan_entry_t vlan;
  bit error;
  u_apb.read(REG_ID, value, error);
  if (error || value != CT_ID_VALUE) tb_error($sformatf("first access after reset: %08x", value));
  u_apb.write(REG_IRQ_ENABLE, 32'h8, error);
  if (error) tb_error("write in the first cycles after reset refused");
  u_apb.table_op(TBL_VLAN, TOP_READ, 1'b1, 1, '0, status, slot, response);
  vlan = vlan_entry_t'(response[$bits(vlan_entry_t)-1:0]);
  if (status != TST_OK || vlan.member != '1 || vlan.untagged != '1) begin
    tb_error($sformatf("VLAN 1 read during the sweep: %s, member %02x, untagged %02x",
                       status.name(), vlan.member, vlan.untagged));
  end
endtask

// Every read below is also checked against the model, which was reset with the switch.
task automatic reset_check_state(input mac_t ghosts[NUM_PORTS], input sid_key_t key,
                                 input vid_t vid, input stream_t handle);
  logic [APB_DW-1:0] value;
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  fdb_entry_t entry;

  // registers, both banks
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int offset = 0; offset <= int'(REG_PORT_LIMIT); offset += 4) begin
      u_apb.read_ok(REG_PORT_BASE + 16'(port) * REG_PORT_STRIDE + 16'(offset), value);
      u_apb.read_ok(REG_PORT_BASE + 16'(port) * REG_PORT_STRIDE + REG_OPER_OFFSET + 16'(offset),
                    value);
    end
  end
  u_apb.read_ok(REG_MAX_FRAME_LEN, value);
  if (value != 1522) tb_error($sformatf("MAX_FRAME_LEN %0d after reset", value));
  u_apb.read_ok(REG_MAX_FRAME_LEN + REG_OPER_OFFSET, value);
  u_apb.read_ok(REG_COMMIT_STATUS, value);
  if (value != 0) tb_error($sformatf("COMMIT_STATUS %08x after reset", value));
  u_apb.read_ok(REG_COMMIT_COUNT, value);
  if (value != 0) tb_error($sformatf("COMMIT_COUNT %0d after reset", value));
  u_apb.read_ok(REG_COMMIT_TIME_LO, value);
  u_apb.read_ok(REG_AGE_CTRL, value);
  u_apb.read_ok(REG_AGE_PERIOD, value);

  // tables, both views
  for (int view = 0; view < 2; view++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      entry = '0;
      entry.mac = ghosts[port];
      entry.vid = 1;
      u_apb.table_op(TBL_FDB, TOP_LOOKUP, view[0], '0, tbl_data_t'(entry), status, slot, response);
      if (status != TST_NOT_FOUND) begin
        tb_error($sformatf("address %012x learned before the reset: %s", ghosts[port],
                           status.name()));
      end
    end
    u_apb.table_op(TBL_SID, TOP_LOOKUP, view[0], '0, tbl_data_t'(key), status, slot, response);
    if (status != TST_NOT_FOUND) tb_error($sformatf("stream key after reset: %s", status.name()));
    for (int v = 0; v < 3; v++) begin
      u_apb.table_op(TBL_VLAN, TOP_READ, view[0], TBL_INDEX_W'(vid + vid_t'(v)), '0, status, slot,
                     response);
      if (response[15:0] != 0) tb_error($sformatf("VLAN %0d after reset: %04x", 32'(vid) + v,
                                                  response[15:0]));
      u_apb.table_op(TBL_STREAM, TOP_READ, view[0], TBL_INDEX_W'(handle + stream_t'(v)), '0,
                     status, slot, response);
      if (response[$bits(stream_cfg_t)-1:0] != 0) tb_error($sformatf(
            "stream %0d after reset is not zero", 32'(handle) + v));
    end
  end
endtask
