function automatic lkp_req_t frame_from_key(input sid_key_t key, input logic bank);
  lkp_req_t frame;
  frame = '0;
  frame.ver = bank;
  frame.first_time = time_t'({$urandom, $urandom});
  frame.da = mac_t'({$urandom, $urandom});
  frame.sa = mac_t'({$urandom, $urandom});
  frame.tag_seen = 1'b1;
  frame.vid = key.vid;
  frame.pcp = pcp_t'($urandom);
  frame.dei = 1'($urandom);
  unique case (key.method)
    SID_METHOD_DEST:   frame.da = key.mac;
    SID_METHOD_SOURCE: frame.sa = key.mac;
    default: begin
      frame.da = key.mac;
      frame.ip_valid = 1'b1;
      frame.ipv6 = key.ipv6;
      frame.src_ip = key.src_ip;
      frame.dst_ip = key.dst_ip;
      frame.dscp = key.dscp;
      frame.protocol = key.protocol;
      frame.l4_valid = (key.src_port != '0) || (key.dst_port != '0);
      frame.src_port = key.src_port;
      frame.dst_port = key.dst_port;
    end
  endcase
  if (key.vid == '0) begin
    frame.tag_seen = 1'b0;
  end
  return frame;
endfunction

task automatic expect_status(input string what, input tbl_rsp_t rsp, input tbl_status_e status);
  if (rsp.status != status) begin
    fail($sformatf("%s: status %s, expected %s", what, rsp.status.name(), status.name()));
  end
endtask

task automatic vlan_write(input vid_t vid, input vlan_entry_t entry);
  tbl_rsp_t rsp;
  command(TBL_VLAN, TOP_WRITE, 1'b0, vid, tbl_data_t'(entry), rsp);
  expect_status("VLAN write", rsp, TST_OK);
  vlan_model[!ver][vid] = entry;
endtask

task automatic scfg_write(input stream_t stream, input stream_cfg_t scfg);
  tbl_rsp_t rsp;
  command(TBL_STREAM, TOP_WRITE, 1'b0, stream, tbl_data_t'(scfg), rsp);
  expect_status("stream write", rsp, TST_OK);
  scfg_model[!ver][stream] = scfg;
endtask

task automatic fdb_insert(input mac_t mac, input vid_t vid, input port_mask_t ports);
  tbl_rsp_t rsp;
  string name = fdb_name(mac, vid);
  command(TBL_FDB, TOP_INSERT, 1'b0, 0, fdb_data(mac, vid, ports), rsp);
  expect_status("FDB insert", rsp, TST_OK);
  if (!fdb_model.exists(name)) fdb_model[name] = '0;
  if (!fdb_model[name].is_static && (fdb_model[name].valid != '0)) begin
    fdb_model[name].ports[ver] = port_mask_t'(1) << fdb_model[name].port;
  end
  fdb_model[name].is_static   = 1'b1;
  fdb_model[name].valid[!ver] = 1'b1;
  fdb_model[name].ports[!ver] = ports;
endtask

// checks LOOKUP in both views against the model; returns the age field of the entry
task automatic fdb_check(input mac_t mac, input vid_t vid, output int age);
  tbl_rsp_t rsp;
  string name = fdb_name(mac, vid);
  age = -1;
  for (int view = 0; view < 2; view++) begin
    logic bank = view ? ver : !ver;
    port_mask_t ports;
    logic hit = fdb_lookup(mac, vid, bank, ports);
    fdb_entry_t entry;
    command(TBL_FDB, TOP_LOOKUP, view[0], 0, fdb_data(mac, vid, '0), rsp);
    if (!hit) begin
      expect_status($sformatf("FDB lookup %h view %0d", mac, view), rsp, TST_NOT_FOUND);
      continue;
    end
    expect_status($sformatf("FDB lookup %h view %0d", mac, view), rsp, TST_OK);
    entry = fdb_entry_t'(rsp.data[$bits(fdb_entry_t)-1:0]);
    if ((entry.mac != mac) || (entry.vid != vid) || (entry.ports != ports)
        || (entry.is_static != fdb_model[name].is_static) || !rsp.data[TBL_DATA_W-1]) begin
      fail($sformatf("FDB lookup %h view %0d: entry %p, expected ports %h", mac, view, entry, ports
           ));
    end
    age = int'(rsp.data[$bits(fdb_entry_t)+:FDB_AGE_W]);
  end
endtask

task automatic do_learn(input port_t port, input mac_t sa, input vid_t vid);
  string name = fdb_name(sa, vid);
  learn_valid <= 1'b1;
  learn <= '{refresh: 1'b0, port: port, vid: vid, sa: sa};
  @(posedge clk);
  learn_valid <= 1'b0;
  if (!fdb_model.exists(name)) begin
    fdb_model[name] = '0;
    fdb_model[name].valid = '1;
  end
  if (!fdb_model[name].is_static) fdb_model[name].port = port;
endtask

// count the candidate slots of a key that hold it
task automatic fdb_count_copies(input mac_t mac, input vid_t vid, output int copies);
  tbl_rsp_t   rsp;
  fdb_entry_t entry;
  copies = 0;
  for (int way = 0; way < FDB_WAYS; way++) begin
    command(TBL_FDB, TOP_READ, 1'b1, fdb_slot(mac, vid, way), '0, rsp);
    entry = fdb_entry_t'(rsp.data[$bits(fdb_entry_t)-1:0]);
    if (rsp.data[TBL_DATA_W-1] && (entry.mac == mac) && (entry.vid == vid)) copies++;
  end
endtask

function automatic lkp_req_t random_key_frame();
  return frame_from_key(random_key(), 1'($urandom));
endfunction

task automatic test_basic();
  tbl_rsp_t rsp;
  tbl_status_e status;
  int unsigned index;
  sid_key_t key;
  lkp_req_t frame;
  int unsigned latency_before;

  $display("test_basic");
  do_reset();

  // reset in the middle of lookups and commands, then a command in the first cycle after it
  for (int i = 0; i < 40; i++) send_frame(port_t'(i % NUM_PORTS), random_key_frame());
  repeat (30) @(posedge clk);
  rst_n <= 1'b0;
  lkp_valid <= '0;
  tbl_req_valid <= 1'b0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    frame_q[port].delete();
    expect_q[port].delete();
    accept_q[port].delete();
  end
  @(posedge clk);
  rst_n <= 1'b1;
  command(TBL_VLAN, TOP_READ, 1'b1, 1, '0, rsp);
  if (!init_done) fail("command answered before initialization ended");
  if (rsp.data[15:0] != 16'hffff) fail("VLAN 1 after reset in traffic");
  gate_queries  = 0;
  gate_expected = 0;

  // reset contents of the VLAN and stream tables
  for (int view = 0; view < 2; view++) begin
    command(TBL_VLAN, TOP_READ, view[0], 1, '0, rsp);
    expect_status("VLAN read", rsp, TST_OK);
    if (rsp.data[15:0] != 16'hffff || !rsp.data[TBL_DATA_W-1]) fail("VLAN 1 not all members");
    command(TBL_VLAN, TOP_READ, view[0], 4095, '0, rsp);
    if (rsp.data[15:0] != '0) fail("VLAN 4095 not cleared");
    command(TBL_STREAM, TOP_READ, view[0], 1023, '0, rsp);
    if (rsp.data[$bits(stream_cfg_t)-1:0] != '0) fail("stream 1023 not cleared");
  end
  command(TBL_VLAN, TOP_READ, 1'b0, 4096, '0, rsp);
  expect_status("VLAN read 4096", rsp, TST_BAD_INDEX);
  command(TBL_STREAM, TOP_WRITE, 1'b0, 1024, '0, rsp);
  expect_status("stream write 1024", rsp, TST_BAD_INDEX);
  command(TBL_SID, TOP_READ, 1'b0, SID_ENTRIES + SID_STASH, '0, rsp);
  expect_status("SID read 2056", rsp, TST_BAD_INDEX);
  command(TBL_FDB, TOP_READ, 1'b0, FDB_ENTRIES, '0, rsp);
  expect_status("FDB read 8192", rsp, TST_BAD_INDEX);
  command(TBL_GATE, TOP_READ, 1'b0, 0, '0, rsp);
  expect_status("gate table", rsp, TST_BAD_OP);
  command(TBL_NONE, TOP_WRITE, 1'b0, 0, '0, rsp);
  expect_status("no table", rsp, TST_BAD_OP);
  command(TBL_SID, TOP_WRITE, 1'b0, 0, '0, rsp);
  expect_status("SID write", rsp, TST_BAD_OP);
  command(TBL_FDB, TOP_WRITE, 1'b0, 0, '0, rsp);
  expect_status("FDB write", rsp, TST_BAD_OP);
  command(TBL_VLAN, TOP_INSERT, 1'b0, 0, '0, rsp);
  expect_status("VLAN insert", rsp, TST_BAD_OP);
  command(TBL_SID, TOP_READ, 1'b0, SID_ENTRIES, '0, rsp);
  expect_status("SID stash read", rsp, TST_OK);
  if (rsp.data[TBL_DATA_W-1]) fail("empty stash slot reads valid");

  // VLAN and stream writes land in the admin bank only
  vlan_write(10, '{untagged: 8'h0f, member: 8'h3c});
  command(TBL_VLAN, TOP_READ, 1'b0, 10, '0, rsp);
  if (rsp.data[15:0] != 16'h0f3c) fail("VLAN admin read");
  command(TBL_VLAN, TOP_READ, 1'b1, 10, '0, rsp);
  if (rsp.data[15:0] != 16'h0000) fail("VLAN write reached the operational bank");
  scfg_write(77, stream_cfg_t'({$urandom, $urandom, $urandom, $urandom}));
  command(TBL_STREAM, TOP_READ, 1'b0, 77, '0, rsp);
  if (rsp.data[$bits(stream_cfg_t)-1:0] != scfg_model[!ver][77]) fail("stream admin read");

  // insert, lookup per view, delete
  key = random_key();
  sid_insert(key, 10'd5, status, index);
  if (status != TST_OK) fail("first SID insert");
  sid_check(key, 1'b0);
  sid_check(key, 1'b1);
  command(TBL_SID, TOP_DELETE, 1'b0, 0, sid_data(key, '0), rsp);
  expect_status("SID delete", rsp, TST_OK);
  sid_model[sid_name(key)].valid[!ver] = 1'b0;
  sid_check(key, 1'b0);
  command(TBL_SID, TOP_DELETE, 1'b0, 0, sid_data(key, '0), rsp);
  expect_status("SID second delete", rsp, TST_NOT_FOUND);

  // one frame on an idle stage: request to result latency
  key = dest_key(48'h0200_0000_0001, 12'd10);
  sid_insert(key, 10'd77, status, index);
  flip();
  sync();
  frame = frame_from_key(key, ver);
  latency_before = latency_max;
  latency_max = 0;
  send_frame(3, frame);
  wait_drained();
  if (latency_max != IDLE_LATENCY) begin
    fail($sformatf("idle latency %0d, expected %0d", latency_max, IDLE_LATENCY));
  end
  if (latency_before > latency_max) latency_max = latency_before;
endtask

task automatic test_sid_bank();
  sid_key_t keys[$];
  int unsigned slots[$];
  tbl_status_e status;
  int unsigned index;
  tbl_rsp_t rsp;

  $display("test_sid_bank");
  do_reset();
  for (int i = 0; i < 24; i++) begin
    sid_key_t key = random_key();
    keys.push_back(key);
    sid_insert(key, stream_t'($urandom), status, index);
    if (status != TST_OK) fail("SID insert");
    slots.push_back(index);
  end
  flip();
  sync();
  foreach (keys[i]) begin
    sid_check(keys[i], 1'b0);
    sid_check(keys[i], 1'b1);
  end

  // results change in place; deletes leave the operational view alone
  for (int i = 0; i < 12; i++) begin
    sid_insert(keys[i], stream_t'($urandom), status, index);
    if ((status != TST_OK) || (index != slots[i])) fail("SID result change moved the key");
  end
  for (int i = 12; i < 18; i++) begin
    command(TBL_SID, TOP_DELETE, 1'b0, 0, sid_data(keys[i], '0), rsp);
    expect_status("SID delete", rsp, TST_OK);
    sid_model[sid_name(keys[i])].valid[!ver] = 1'b0;
  end
  foreach (keys[i]) begin
    sid_check(keys[i], 1'b0);
    sid_check(keys[i], 1'b1);
  end

  // frames of both versions see their own bank
  for (int round = 0; round < 3; round++) begin
    foreach (keys[i]) begin
      send_frame(port_t'($urandom_range(NUM_PORTS - 1)), frame_from_key(keys[i], 1'($urandom)));
    end
    wait_drained();
    if (round == 0) flip();
    if (round == 1) sync();
  end
  foreach (keys[i]) begin
    sid_check(keys[i], 1'b0);
    sid_check(keys[i], 1'b1);
  end
endtask

// learns one address per cycle on port 2 (the refresh flag as given); min_failed is the least
// number of failures expected, and new addresses must all be either learned or failed
task automatic learn_burst(input int count, input logic refresh, input int expect_total,
                           input int min_failed);
  tbl_rsp_t rsp;
  int learned = 0;
  int failed = 0;
  vid_t vid = 12'd6;
  for (int i = 0; i < count; i++) begin
    learn_valid <= 1'b1;
    learn <= '{refresh: refresh, port: 3'd2, vid: vid, sa: 48'h0030_0000_0000 + 48'(i)};
    @(posedge clk);
    if (learn_fail != '0) failed++;
  end
  learn_valid <= 1'b0;
  repeat (100) begin
    @(posedge clk);
    if (learn_fail != '0) failed++;
  end
  for (int i = 0; i < count; i++) begin
    command(TBL_FDB, TOP_LOOKUP, 1'b1, 0, fdb_data(48'h0030_0000_0000 + 48'(i), vid, '0), rsp);
    if (rsp.status == TST_OK) learned++;
  end
  if (refresh) begin
    if ((failed != 0) || (learned != expect_total)) begin
      fail($sformatf("refresh burst: %0d failures, %0d entries", failed, learned));
    end
  end else if ((learned + failed != expect_total) || (failed < min_failed)
               || ((min_failed == 0) && (failed != 0))) begin
    fail($sformatf("learn burst of %0d: %0d learned, %0d failed", count, learned, failed));
  end
endtask

task automatic test_fdb();
  tbl_rsp_t rsp;
  int age;
  int copies;
  mac_t mac_static = 48'h0010_2030_4050;
  mac_t mac_learn = 48'h0010_2030_4051;
  mac_t mac_twice = 48'h0010_2030_4052;
  mac_t mac_move = 48'h0010_2030_4053;
  mac_t mac_convert = 48'h0010_2030_4054;
  vid_t vid = 12'd5;
  lkp_req_t frame;

  $display("test_fdb");
  do_reset();
  fdb_insert(mac_static, vid, 8'h0c);
  fdb_check(mac_static, vid, age);
  flip();
  sync();
  fdb_check(mac_static, vid, age);
  fdb_insert(mac_static, vid, 8'h30);
  fdb_check(mac_static, vid, age);

  // learning: a new entry, the same new address twice, a moved address
  do_learn(3, mac_learn, vid);
  repeat (20) @(posedge clk);
  fdb_check(mac_learn, vid, age);
  if (age != 3) fail($sformatf("learned entry age %0d", age));
  do_learn(2, mac_twice, vid);
  do_learn(2, mac_twice, vid);
  do_learn(1, mac_move, vid);
  do_learn(6, mac_move, vid);
  repeat (40) @(posedge clk);
  fdb_check(mac_twice, vid, age);
  fdb_count_copies(mac_twice, vid, copies);
  if (copies != 1) fail($sformatf("address learned twice has %0d entries", copies));
  fdb_check(mac_move, vid, age);
  fdb_count_copies(mac_move, vid, copies);
  if (copies != 1) fail($sformatf("moved address has %0d entries", copies));

  // a static entry is never overwritten by learning
  do_learn(7, mac_static, vid);
  repeat (20) @(posedge clk);
  fdb_check(mac_static, vid, age);

  // forwarding results of both views in the lookup path
  for (int bank = 0; bank < 2; bank++) begin
    frame = frame_from_key(dest_key(mac_static, vid), bank[0]);
    frame.sa = mac_learn;
    send_frame(0, frame);
    frame = frame_from_key(dest_key(mac_move, vid), bank[0]);
    frame.sa = mac_static;
    send_frame(5, frame);
  end
  wait_drained();

  // a learned entry becomes static on insert
  do_learn(4, mac_convert, vid);
  repeat (20) @(posedge clk);
  fdb_insert(mac_convert, vid, 8'h81);
  fdb_check(mac_convert, vid, age);

  // deletes
  command(TBL_FDB, TOP_DELETE, 1'b0, 0, fdb_data(mac_static, vid, '0), rsp);
  expect_status("FDB delete static", rsp, TST_OK);
  fdb_model[fdb_name(mac_static, vid)].valid[!ver] = 1'b0;
  fdb_check(mac_static, vid, age);
  command(TBL_FDB, TOP_DELETE, 1'b0, 0, fdb_data(mac_learn, vid, '0), rsp);
  expect_status("FDB delete learned", rsp, TST_OK);
  fdb_model.delete(fdb_name(mac_learn, vid));
  fdb_check(mac_learn, vid, age);
  command(TBL_FDB, TOP_DELETE, 1'b0, 0, fdb_data(mac_learn, vid, '0), rsp);
  expect_status("FDB delete missing", rsp, TST_NOT_FOUND);

  // flush of one port, then of all ports
  command(TBL_FDB, TOP_FLUSH, 1'b0, 0, fdb_data('0, '0, 8'h40), rsp);
  expect_status("FDB flush port 6", rsp, TST_OK);
  fdb_model.delete(fdb_name(mac_move, vid));
  fdb_check(mac_move, vid, age);
  fdb_check(mac_twice, vid, age);
  command(TBL_FDB, TOP_FLUSH, 1'b0, 0, fdb_data('0, '0, '0), rsp);
  expect_status("FDB flush all", rsp, TST_OK);
  fdb_model.delete(fdb_name(mac_twice, vid));
  fdb_check(mac_twice, vid, age);
  fdb_check(mac_static, vid, age);
  fdb_check(mac_convert, vid, age);

  // eight ports finishing together never lose a new address
  learn_burst(8, 1'b0, 8, 0);
  // a longer burst overflows: every new address is learned or counted as failed
  learn_burst(24, 1'b0, 24, 1);
  // refreshes of known addresses that find the queue full are dropped without a failure
  for (int i = 0; i < 24; i++) begin
    do_learn(2, 48'h0030_0000_0000 + 48'(i), 12'd6);
    repeat (4) @(posedge clk);
  end
  learn_burst(24, 1'b1, 24, 0);
  command(TBL_FDB, TOP_FLUSH, 1'b0, 0, fdb_data('0, '0, '0), rsp);
endtask

// INSERT then DELETE before a commit: a new key leaves its slot free for learning, and a
// learned key made static stays static in the operational view until the next commit
task automatic test_insert_delete();
  tbl_rsp_t rsp;
  int age;
  int copies;
  int unsigned slot;
  mac_t mac_new = 48'h0010_2030_4060;
  mac_t mac_learned = 48'h0010_2030_4061;
  vid_t vid = 12'd7;

  $display("test_insert_delete");
  fdb_insert(mac_new, vid, 8'h11);
  command(TBL_FDB, TOP_LOOKUP, 1'b0, 0, fdb_data(mac_new, vid, '0), rsp);
  expect_status("FDB lookup of an inserted key", rsp, TST_OK);
  slot = rsp.index;
  command(TBL_FDB, TOP_DELETE, 1'b0, 0, fdb_data(mac_new, vid, '0), rsp);
  expect_status("FDB delete of an inserted key", rsp, TST_OK);
  fdb_model.delete(fdb_name(mac_new, vid));
  for (int view = 0; view < 2; view++) begin
    command(TBL_FDB, TOP_READ, view[0], slot, '0, rsp);
    if (rsp.data[TBL_DATA_W-1]) fail("slot of an inserted and deleted key still valid");
  end
  do_learn(5, mac_new, vid);
  repeat (20) @(posedge clk);
  fdb_check(mac_new, vid, age);
  fdb_count_copies(mac_new, vid, copies);
  if ((age != 3) || (copies != 1)) fail("inserted and deleted key not learned once");

  do_learn(2, mac_learned, vid);
  repeat (20) @(posedge clk);
  fdb_insert(mac_learned, vid, 8'h30);
  command(TBL_FDB, TOP_DELETE, 1'b0, 0, fdb_data(mac_learned, vid, '0), rsp);
  expect_status("FDB delete of a converted key", rsp, TST_OK);
  fdb_model[fdb_name(mac_learned, vid)].valid[!ver] = 1'b0;
  do_learn(4, mac_learned, vid);
  repeat (20) @(posedge clk);
  fdb_check(mac_learned, vid, age);
  flip();
  sync();
  fdb_model.delete(fdb_name(mac_learned, vid));
  fdb_check(mac_learned, vid, age);
  do_learn(4, mac_learned, vid);
  repeat (20) @(posedge clk);
  fdb_check(mac_learned, vid, age);
  fdb_count_copies(mac_learned, vid, copies);
  if (copies != 1) fail($sformatf("relearned key has %0d entries", copies));
endtask

task automatic test_aging();
  int age;
  int last_age;
  longint unsigned learned_at;
  longint unsigned removed_at;
  longint unsigned period_cycles;
  mac_t mac_old = 48'h0040_0000_0001;
  mac_t mac_fresh = 48'h0040_0000_0002;
  mac_t mac_static = 48'h0040_0000_0003;
  vid_t vid = 12'd9;
  tbl_rsp_t tbl_rsp_hold;
  int steps = 0;
  localparam int unsigned POLL_CYCLES = 250;
  // each time step restarts the running microsecond
  localparam int unsigned STEP_CYCLES = 1000 / 3;

  $display("test_aging");
  do_reset();
  fdb_insert(mac_static, vid, 8'h01);
  // a short period, so every sweep must finish well inside it
  now_step = 3;
  glob_cfg.age_period = 32'd10;
  period_cycles = 10 * 1000 / 3;
  glob_cfg.age_en = 1'b1;
  do_learn(1, mac_old, vid);
  do_learn(2, mac_fresh, vid);
  learned_at = cycle;
  last_age   = 3;
  removed_at = 0;
  while (cycle - learned_at < 6 * period_cycles) begin
    repeat (POLL_CYCLES) @(posedge clk);
    // the fresh address is seen again on every poll, and block time steps both ways twice
    do_learn(2, mac_fresh, vid);
    if ((cycle - learned_at > period_cycles) && (steps == 0)) begin
      now_jump = -64'd5_000_000 + 64'd400;
      steps++;
    end else if ((cycle - learned_at > 2 * period_cycles) && (steps == 1)) begin
      now_jump = 64'd7_000_000 + 64'd300;
      steps++;
    end
    command(TBL_FDB, TOP_LOOKUP, 1'b1, 0, fdb_data(mac_old, vid, '0), tbl_rsp_hold);
    if (tbl_rsp_hold.status == TST_OK) begin
      age = int'(tbl_rsp_hold.data[$bits(fdb_entry_t)+:FDB_AGE_W]);
      if ((age > last_age) || (age < last_age - 1)) begin
        fail($sformatf("age went from %0d to %0d", last_age, age));
      end
      last_age = age;
    end else if (removed_at == 0) begin
      removed_at = cycle;
      if (last_age != 0) fail($sformatf("entry removed at age %0d", last_age));
      fdb_model.delete(fdb_name(mac_old, vid));
    end
  end
  if (removed_at == 0) begin
    fail("aged entry never removed");
  end else if ((removed_at - learned_at < 3 * period_cycles)
               || (removed_at - learned_at > 4 * period_cycles + POLL_CYCLES + 2 * STEP_CYCLES)) begin
    fail($sformatf(
         "aged entry removed after %0d cycles, period %0d", removed_at - learned_at, period_cycles
         ));
  end
  fdb_check(mac_fresh, vid, age);
  if (age < 2) fail($sformatf("refreshed entry has age %0d", age));
  fdb_check(mac_static, vid, age);
  glob_cfg.age_en = 1'b0;
  now_step = 3;
endtask

// pools of addresses and keys shared by the traffic tests
mac_t pool_da[8];
mac_t pool_sa[8];
vid_t pool_vid[4];
lkp_req_t pool_ip[8];
sid_key_t pool_keys[$];

function automatic lkp_req_t random_frame(input logic bank);
  lkp_req_t frame;
  lkp_req_t ip;
  frame = '0;
  frame.ver = bank;
  frame.first_time = time_t'({$urandom, $urandom});
  frame.da = pool_da[$urandom_range(7)];
  frame.sa = pool_sa[$urandom_range(7)];
  frame.vid = pool_vid[$urandom_range(3)];
  frame.tag_seen = (frame.vid != '0) || ($urandom_range(1) == 1);
  frame.pcp = pcp_t'($urandom);
  frame.dei = 1'($urandom);
  if ($urandom_range(3) != 0) begin
    ip = pool_ip[$urandom_range(7)];
    frame.ip_valid = 1'b1;
    frame.ipv6 = ip.ipv6;
    frame.src_ip = ip.src_ip;
    frame.dst_ip = ip.dst_ip;
    frame.dscp = ip.dscp;
    frame.protocol = ip.protocol;
    frame.l4_valid = ip.l4_valid;
    frame.src_port = ip.src_port;
    frame.dst_port = ip.dst_port;
  end
  return frame;
endfunction

function automatic stream_cfg_t random_scfg();
  stream_cfg_t scfg;
  scfg = stream_cfg_t'({$urandom, $urandom, $urandom, $urandom});
  scfg.gate_en = ($urandom_range(1) == 1);
  return scfg;
endfunction

// writes random keys, VLANs, stream configurations and static entries into the admin bank
task automatic load_admin(input int unsigned keys_per_kind);
  tbl_status_e status;
  int unsigned index;
  tbl_rsp_t rsp;
  for (int i = 0; i < keys_per_kind; i++) begin
    lkp_req_t frame = random_frame(1'b0);
    vid_t vid = frame.vid;
    sid_key_t key;
    unique case ($urandom_range(
        2
    ))
      0: key = dest_key(frame.da, vid);
      1: key = source_key(frame.sa, vid);
      default: key = ip_key(0, frame);
    endcase
    if (!frame.ip_valid && (key.method == SID_METHOD_IP)) key = dest_key(frame.da, vid);
    if ($urandom_range(4) == 0) begin
      command(TBL_SID, TOP_DELETE, 1'b0, 0, sid_data(key, '0), rsp);
      if (sid_model.exists(sid_name(key)) && sid_model[sid_name(key)].valid[!ver]) begin
        expect_status("SID delete", rsp, TST_OK);
        sid_model[sid_name(key)].valid[!ver] = 1'b0;
      end else begin
        expect_status("SID delete", rsp, TST_NOT_FOUND);
      end
    end else begin
      sid_insert(key, stream_t'($urandom_range(15)), status, index);
      if (status != TST_OK) fail("SID insert in a lightly loaded table");
    end
  end
  for (int i = 0; i < 16; i++) scfg_write(stream_t'(i), random_scfg());
  for (int i = 0; i < 4; i++) begin
    vlan_write(pool_vid[i], vlan_entry_t'($urandom));
  end
  for (int i = 0; i < 4; i++) begin
    fdb_insert(pool_da[$urandom_range(7)], pool_vid[$urandom_range(3)], port_mask_t'($urandom));
    fdb_insert(pool_sa[$urandom_range(7)], pool_vid[$urandom_range(3)], port_mask_t'($urandom));
  end
endtask

task automatic run_frames(input int unsigned frames_per_port, input int unsigned gap,
                          input logic both_banks);
  gap_max = gap;
  for (int i = 0; i < frames_per_port; i++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      send_frame(port_t'(port), random_frame(both_banks ? 1'($urandom) : ver));
    end
  end
endtask

task automatic test_traffic();
  $display("test_traffic");
  do_reset();
  for (int port = 0; port < NUM_PORTS; port++) begin
    port_cfg[port].pvid = vid_t'(1 + $urandom_range(2));
    port_cfg[port].default_pcp = pcp_t'($urandom);
  end
  for (int i = 0; i < 8; i++) begin
    pool_da[i] = mac_t'({$urandom, $urandom});
    pool_sa[i] = mac_t'({$urandom, $urandom});
    pool_ip[i] = '0;
    pool_ip[i].ipv6 = $urandom_range(1);
    pool_ip[i].src_ip = {$urandom, $urandom, $urandom, $urandom};
    pool_ip[i].dst_ip = {$urandom, $urandom, $urandom, $urandom};
    if (!pool_ip[i].ipv6) begin
      pool_ip[i].src_ip[127:32] = '0;
      pool_ip[i].dst_ip[127:32] = '0;
    end
    pool_ip[i].dscp = 6'($urandom);
    pool_ip[i].protocol = ($urandom_range(1) == 1) ? 8'd17 : 8'd6;
    pool_ip[i].l4_valid = ($urandom_range(3) != 0);
    if (pool_ip[i].l4_valid) begin
      pool_ip[i].src_port = 16'($urandom);
      pool_ip[i].dst_port = 16'($urandom);
    end
  end
  pool_vid[0] = vid_t'(4);
  pool_vid[1] = vid_t'(1);
  pool_vid[2] = vid_t'(2);
  pool_vid[3] = vid_t'(3);

  // both banks hold different contents
  load_admin(60);
  flip();
  sync();
  load_admin(60);

  run_frames(150, 3, 1'b1);
  wait_drained();
  run_frames(150, 0, 1'b1);
  wait_drained();
endtask

// saturated lookups on the operational bank while commands, learning and aging run
task automatic test_stress();
  int unsigned learns = 0;
  logic done = 1'b0;
  int unsigned cmd_latency_before = cmd_latency_max;
  $display("test_stress");
  cmd_latency_max = 0;
  now_step = 100;
  glob_cfg.age_period = 32'd5;
  glob_cfg.age_en = 1'b1;
  run_frames(400, 0, 1'b0);
  fork
    begin
      // a sync has to make progress against saturated lookups, learning and aging
      sync();
      load_admin(80);
      done = 1'b1;
    end
    begin
      while (!done) begin
        learn_valid <= ($urandom_range(3) == 0);
        learn <= '{
            refresh: 1'b0,
            port: port_t'($urandom),
            vid: vid_t'($urandom_range(3)),
            sa: {40'h02_0000_0000, 8'($urandom)}
        };
        @(posedge clk);
        learns++;
      end
      learn_valid <= 1'b0;
    end
  join
  wait_drained();
  glob_cfg.age_en = 1'b0;
  now_step = 3;
  if (cmd_latency_max > 1000) fail($sformatf("a command took %0d cycles", cmd_latency_max));
  $display("stress: longest command %0d cycles under saturated lookups", cmd_latency_max);
  if (cmd_latency_before > cmd_latency_max) cmd_latency_max = cmd_latency_before;
  flip();
  run_frames(100, 1, 1'b0);
  wait_drained();
  sync();
  run_frames(100, 0, 1'b1);
  wait_drained();
endtask

task automatic test_capacity();
  sid_key_t keys[$];
  tbl_status_e status;
  int unsigned index;
  int unsigned failures = 0;
  int unsigned inserted;
  sid_key_t full_key;
  tbl_rsp_t rsp;
  int unsigned full_slots[$];

  $display("test_capacity");
  do_reset();
  for (int i = 0; i < NUM_STREAMS; i++) begin
    sid_key_t key = random_key();
    keys.push_back(key);
    sid_insert(key, stream_t'(i), status, index);
    if (status != TST_OK) failures++;
  end
  if (failures != 0) fail($sformatf("%0d of 1024 random keys did not insert", failures));
  flip();
  sync();
  for (int i = 0; i < 256; i++) begin
    send_frame(port_t'(i % NUM_PORTS), frame_from_key(keys[$urandom_range(keys.size()-1)], ver));
  end
  wait_drained();

  // fill until the first FULL while lookups of the operational keys keep running, so that
  // relocations happen under traffic
  inserted = keys.size();
  status   = TST_OK;
  gap_max  = 0;
  for (int i = 0; i < 600; i++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      send_frame(port_t'(port), frame_from_key(keys[$urandom_range(NUM_STREAMS-1)], ver));
    end
  end
  while (status == TST_OK) begin
    full_key = random_key();
    sid_insert(full_key, stream_t'($urandom), status, index);
    if (status == TST_OK) begin
      keys.push_back(full_key);
      inserted++;
    end else if (status != TST_FULL) begin
      fail($sformatf("insert status %s", status.name()));
    end
    if (inserted > SID_ENTRIES + SID_STASH) begin
      fail("more keys than slots");
      break;
    end
  end
  $display("capacity: first FULL after %0d random keys (%0d slots)", inserted,
           SID_ENTRIES + SID_STASH);
  wait_drained();

  // FULL is legal only if every candidate is taken, no resident can move and the stash is full
  for (int way = 0; way < SID_WAYS; way++) begin
    sid_key_t resident;
    command(TBL_SID, TOP_READ, 1'b0, sid_slot(full_key, way), '0, rsp);
    if (!rsp.data[TBL_DATA_W-1]) fail("FULL with a free candidate slot");
    resident = sid_key_t'(rsp.data[SID_KEY_W-1:0]);
    full_slots.push_back(sid_slot(full_key, way));
    for (int alt = 0; alt < SID_WAYS; alt++) begin
      if (alt == way) continue;
      command(TBL_SID, TOP_READ, 1'b0, sid_slot(resident, alt), '0, rsp);
      if (!rsp.data[TBL_DATA_W-1]) fail("FULL although a resident could move");
    end
  end
  for (int entry = 0; entry < SID_STASH; entry++) begin
    command(TBL_SID, TOP_READ, 1'b0, SID_ENTRIES + entry, '0, rsp);
    if (!rsp.data[TBL_DATA_W-1]) fail("FULL with a free stash slot");
  end

  // a resident of a full bucket still takes a new result in place
  command(TBL_SID, TOP_READ, 1'b0, full_slots[0], '0, rsp);
  begin
    sid_key_t resident = sid_key_t'(rsp.data[SID_KEY_W-1:0]);
    sid_insert(resident, 10'h3ff, status, index);
    if ((status != TST_OK) || (index != full_slots[0])) fail("result change in a full bucket");
  end

  // nothing was lost on the way
  foreach (keys[i]) sid_check(keys[i], 1'b0);
  sid_check(full_key, 1'b0);
endtask

// encodings of the forwarding engine's states and operations
localparam int unsigned FDB_ST_IDLE = 1;
localparam int unsigned FDB_ST_COPY_READ = 9;
localparam int unsigned FDB_ST_COPY_EVAL = 10;
localparam int unsigned FDB_OP_LEARN = 0;

// random addresses learned so far, each confirmed by an idle learning engine
mac_t known_mac[$];
vid_t known_vid[$];
port_t known_port[$];

int unsigned learn_cycles_max = 0;

// learns one address and waits for the engine; returns 1 if it failed
task automatic learn_one(input mac_t mac, input vid_t vid, input port_t port, output logic failed);
  int unsigned guard = 0;
  failed = 1'b0;
  learn_valid <= 1'b1;
  learn <= '{refresh: 1'b0, port: port, vid: vid, sa: mac};
  @(posedge clk);
  learn_valid <= 1'b0;
  do begin
    @(posedge clk);
    guard++;
    if (learn_fail != '0) begin
      failed = 1'b1;
      if (learn_fail != port_bit_of(port)) fail("learn failure on the wrong port");
    end
  end while ((guard < 3) || ((u_dut.u_fdb.lq_count_q != '0) || ((u_dut.u_fdb.u_engine.op_q == FDB_OP_LEARN)
             && (u_dut.u_fdb.u_engine.state_q != FDB_ST_IDLE))) && (guard < 4000));
  if (guard >= 4000) fail("learning engine did not go idle");
  if (guard > learn_cycles_max) learn_cycles_max = guard;
  repeat (2) begin
    @(posedge clk);
    if (learn_fail != '0) failed = 1'b1;
  end
  if (!failed) begin
    string name = fdb_name(mac, vid);
    known_mac.push_back(mac);
    known_vid.push_back(vid);
    known_port.push_back(port);
    fdb_model[name] = '0;
    fdb_model[name].valid = '1;
    fdb_model[name].port = port;
  end
endtask

function automatic port_mask_t port_bit_of(input port_t port);
  return port_mask_t'(1) << port;
endfunction

// frames to and from learned addresses keep the lookup path busy while entries move
logic known_traffic = 1'b0;
always @(posedge clk) begin
  if (known_traffic && (known_mac.size() != 0)) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (frame_q[port].size() < 2) begin
        lkp_req_t frame;
        int unsigned pick = $urandom_range(known_mac.size() - 1);
        frame = '0;
        frame.ver = ver;
        frame.first_time = time_t'({$urandom, $urandom});
        frame.da = known_mac[pick];
        frame.vid = known_vid[pick];
        frame.sa = known_mac[$urandom_range(known_mac.size() - 1)];
        frame.tag_seen = 1'b1;
        send_frame(port_t'(port), frame);
      end
    end
  end
end

// frames of unknown addresses at full rate while learning floods the table
logic flood_traffic = 1'b0;
always @(posedge clk) begin
  if (flood_traffic) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (frame_q[port].size() < 2) begin
        lkp_req_t frame;
        frame = '0;
        frame.ver = ver;
        frame.first_time = time_t'({$urandom, $urandom});
        frame.da = {8'h0f, 40'({$urandom, $urandom})};
        frame.sa = {8'h0f, 40'({$urandom, $urandom})};
        frame.vid = vid_t'($urandom);
        frame.tag_seen = 1'b1;
        send_frame(port_t'(port), frame);
      end
    end
  end
end

// relocation activity, seen from the engine
int unsigned fdb_moves = 0;
int unsigned fdb_move_lookups = 0;
int unsigned fdb_path_max = 0;
always @(posedge clk) begin
  if (u_dut.u_fdb.u_engine.state_q == FDB_ST_COPY_EVAL) fdb_moves++;
  if (u_dut.u_fdb.s1_en_q && ((u_dut.u_fdb.u_engine.state_q == FDB_ST_COPY_READ)
      || (u_dut.u_fdb.u_engine.state_q == FDB_ST_COPY_EVAL) || u_dut.u_fdb.u_engine.u_eval.copying_q)) begin
    fdb_move_lookups++;
  end
  if (int'(u_dut.u_fdb.u_engine.u_eval.path_len_q) > fdb_path_max) fdb_path_max = int'(u_dut.u_fdb.u_engine.u_eval.path_len_q);
end

// every known address is still held, on its port and with an age in [age_min, age_max]
task automatic check_known(input int age_min, input int age_max, input int first, input int last);
  int age;
  for (int i = first; i < last; i++) begin
    fdb_check(known_mac[i], known_vid[i], age);
    if ((age < age_min) || (age > age_max)) begin
      fail($sformatf("address %0d has age %0d, expected %0d to %0d", i, age, age_min, age_max));
    end
  end
endtask

task automatic test_learn_full();
  // 85% of the slots, rounded up
  localparam int unsigned TARGET = (FDB_ENTRIES * 85 + 99) / 100;
  mac_t mac;
  vid_t vid;
  port_t port;
  tbl_rsp_t rsp;
  logic failed = 1'b0;
  int unsigned moves_before;

  $display("test_learn_full");
  do_reset();
  known_mac.delete();
  known_vid.delete();
  known_port.delete();
  known_traffic = 1'b1;
  gap_max = 0;
  moves_before = fdb_moves;
  while (!failed && (known_mac.size() < FDB_ENTRIES)) begin
    mac  = {8'h02, 40'({$urandom, $urandom})};
    vid  = vid_t'($urandom);
    port = port_t'($urandom);
    learn_one(mac, vid, port, failed);
  end
  known_traffic = 1'b0;
  wait_drained();
  $display("learning: first failure after %0d addresses (%0d slots, %0d.%0d%%)", known_mac.size(),
           FDB_ENTRIES, known_mac.size() * 100 / FDB_ENTRIES,
           (known_mac.size() * 1000 / FDB_ENTRIES) % 10);
  $display("learning: %0d moves, longest chain %0d, longest learn %0d cycles, %0d lookups during moves",
           fdb_moves - moves_before, fdb_path_max, learn_cycles_max, fdb_move_lookups);
  if (!failed) fail("learning never failed");
  if (known_mac.size() < TARGET) begin
    fail($sformatf("first learn failure at %0d addresses, below %0d", known_mac.size(), TARGET));
  end
  if (fdb_move_lookups == 0) fail("no lookup met a relocation");
  for (int way = 0; way < FDB_WAYS; way++) begin
    fdb_entry_t entry;
    command(TBL_FDB, TOP_READ, 1'b1, fdb_slot(mac, vid, way), '0, rsp);
    entry = fdb_entry_t'(rsp.data[$bits(fdb_entry_t)-1:0]);
    if (!rsp.data[TBL_DATA_W-1] || ((entry.mac == mac) && (entry.vid == vid))) begin
      fail("learn failed although a candidate slot was free");
    end
  end

  // nothing was lost on the way
  check_known(3, 3, 0, known_mac.size());
endtask

localparam int unsigned FDB_SWEEP_AGE = 1;
localparam int unsigned FDB_SWEEP_FLUSH = 2;
// Bound on a sweep from when it falls due to its end, with every RAM access waiting the most
// for lookups: one learn with a full chain in progress, then for each of the 2,048 rows the row
// itself, 9 cycles of learning, one learn with a chain of at most 8 entries and 5 idle cycles.
localparam int unsigned SWEEP_BOUND = 1078 + 1 + 8 + 286 + 1 + 2048 * (22 + 9 + 285 + 4);
localparam int unsigned IDLE_SWEEP_BOUND = 2 + 3 * 2048;

// moves of an entry that the running sweep acts on: any learned entry for aging, an entry of a
// flushed port for FLUSH
int unsigned bound_moves = 0;
always @(posedge clk) begin
  if ((u_dut.u_fdb.u_engine.state_q == FDB_ST_COPY_EVAL) && u_dut.u_fdb.u_engine.sweep_active_q) begin
    if ((u_dut.u_fdb.u_engine.sweep_q == FDB_SWEEP_AGE) || ((u_dut.u_fdb.u_engine.sweep_q == FDB_SWEEP_FLUSH)
        && u_dut.u_fdb.u_engine.flush_mask_q[u_dut.u_fdb.u_engine.rd_row[u_dut.u_fdb.u_engine.u_eval.path_way_q[0]].port])) begin
      bound_moves++;
    end
  end
end

// table commands other than FLUSH, timed at the forwarding database
localparam int unsigned CMD_WAIT_BOUND = 2156;
localparam int unsigned LOOKUP_CYCLES = 14;
longint unsigned fdb_cmd_start = 0;
int unsigned fdb_cmd_latency_max = 0;
always @(posedge clk) begin
  if (u_dut.u_fdb.cmd_valid_i && (u_dut.u_fdb.cmd_i.op != TOP_FLUSH)) fdb_cmd_start = cycle;
  if (u_dut.u_fdb.rsp_valid_o && (fdb_cmd_start != 0)) begin
    if (cycle - fdb_cmd_start > fdb_cmd_latency_max) begin
      fdb_cmd_latency_max = int'(cycle - fdb_cmd_start);
    end
    fdb_cmd_start = 0;
  end
end

// a refresh of a known address, waited for like a learn
task automatic refresh_known(input int index);
  int unsigned guard = 0;
  learn_valid <= 1'b1;
  learn <= '{refresh: 1'b1, port: known_port[index], vid: known_vid[index], sa: known_mac[index]};
  @(posedge clk);
  learn_valid <= 1'b0;
  do begin
    @(posedge clk);
    guard++;
    if (learn_fail != '0) fail("a refresh failed");
  end while ((guard < 3) || ((u_dut.u_fdb.lq_count_q != '0) || ((u_dut.u_fdb.u_engine.op_q == FDB_OP_LEARN)
             && (u_dut.u_fdb.u_engine.state_q != FDB_ST_IDLE))) && (guard < 4000));
  if (guard >= 4000) fail("learning engine did not go idle");
endtask

// one aging sweep, timed from when it falls due to its end
task automatic age_sweep(output int unsigned cycles);
  longint unsigned due;
  now_step = 3;
  glob_cfg.age_period = 32'd10;
  glob_cfg.age_en = 1'b1;
  while (!u_dut.u_fdb.u_engine.age_pend_q) @(posedge clk);
  due = cycle;
  while (!u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
  glob_cfg.age_en = 1'b0;
  while (u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
  cycles = int'(cycle - due);
endtask

// reads every slot: each learned entry must be a model entry on its own port, the count must
// match the model, and no learned entry may be on a port of avoid_ports
task automatic scan_learned(input port_mask_t avoid_ports);
  tbl_rsp_t rsp;
  fdb_entry_t entry;
  int unsigned found = 0;
  int unsigned expected = 0;
  string name;
  foreach (fdb_model[key]) begin
    if ((fdb_model[key].valid != '0) && !fdb_model[key].is_static) expected++;
  end
  for (int unsigned slot = 0; slot < FDB_ENTRIES; slot++) begin
    command(TBL_FDB, TOP_READ, 1'b1, slot, '0, rsp);
    entry = fdb_entry_t'(rsp.data[$bits(fdb_entry_t)-1:0]);
    if (!rsp.data[TBL_DATA_W-1] || entry.is_static) continue;
    found++;
    name = fdb_name(entry.mac, entry.vid);
    if ((entry.ports & avoid_ports) != '0) begin
      fail($sformatf("slot %0d holds %s on flushed ports %h", slot, name, entry.ports));
    end else if (!fdb_model.exists(name) || fdb_model[name].is_static
                 || (entry.ports != port_bit_of(fdb_model[name].port))) begin
      fail($sformatf("slot %0d holds %s, not in the model", slot, name));
    end
  end
  if (found != expected) begin
    fail($sformatf("%0d learned entries in the table, %0d in the model", found, expected));
  end
endtask

// keeps only the known addresses that are in the model
task automatic prune_known();
  mac_t mac[$];
  vid_t vid[$];
  port_t port[$];
  for (int i = 0; i < known_mac.size(); i++) begin
    if (fdb_model.exists(fdb_name(known_mac[i], known_vid[i]))) begin
      mac.push_back(known_mac[i]);
      vid.push_back(known_vid[i]);
      port.push_back(known_port[i]);
    end
  end
  known_mac  = mac;
  known_vid  = vid;
  known_port = port;
endtask

// A FLUSH of port 7 on a nearly full table while learns on the other ports move entries,
// entries of port 7 among them. No entry of port 7 may be left, and every other entry stays.
task automatic test_flush_chain();
  tbl_rsp_t rsp;
  logic failed;
  int unsigned moves_before = bound_moves;
  int unsigned learns = 0;
  logic done = 1'b0;
  longint unsigned start;

  $display("test_flush_chain");
  cmd_timeout = SWEEP_BOUND;
  start = cycle;
  fork
    begin
      command(TBL_FDB, TOP_FLUSH, 1'b0, 0, fdb_data('0, '0, 8'h80), rsp);
      done = 1'b1;
    end
    begin
      while (!u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
      while (!done) begin
        learn_one({8'h06, 40'({$urandom, $urandom})}, vid_t'($urandom),
                  port_t'($urandom_range(6)), failed);
        learns++;
      end
    end
  join
  cmd_timeout = CMD_TIMEOUT;
  expect_status("FDB flush port 7", rsp, TST_OK);
  $display("flush chain: %0d cycles, %0d learns, %0d moves of port 7 entries while it ran",
           cycle - start, learns, bound_moves - moves_before);
  if (bound_moves == moves_before) fail("no entry of port 7 moved while the flush ran");
  foreach (known_mac[i]) begin
    if (known_port[i] == 3'd7) fdb_model.delete(fdb_name(known_mac[i], known_vid[i]));
  end
  for (int i = 0; i < known_mac.size(); i++) begin
    int age;
    fdb_check(known_mac[i], known_vid[i], age);
  end
  scan_learned(8'h80);
  prune_known();
endtask

// The table is filled again and aged to 1. A fifth of the addresses is left alone and the
// others are refreshed, a sweep brings them to 0 and 2, and the next sweep runs while learns
// move entries. It must remove exactly the addresses at 0 and take every other one down once.
task automatic test_age_chain();
  logic failed = 1'b0;
  logic refreshed[$];
  int unsigned old_count;
  int unsigned moves_before;
  int unsigned sweep_cycles;
  int unsigned learns = 0;
  int unsigned learn_failures = 0;
  logic done = 1'b0;
  int age;

  $display("test_age_chain");
  while (!failed) begin
    learn_one({8'h08, 40'({$urandom, $urandom})}, vid_t'($urandom), port_t'($urandom_range(6)),
              failed);
  end
  old_count = known_mac.size();
  // with nothing else to do, a sweep takes 3 cycles for every row it writes
  for (int sweep = 0; sweep < 2; sweep++) begin
    age_sweep(sweep_cycles);
    $display("age chain: idle sweep of %0d entries took %0d cycles", old_count, sweep_cycles);
    if (sweep_cycles > IDLE_SWEEP_BOUND) fail($sformatf("idle sweep took %0d cycles", sweep_cycles));
  end
  for (int i = 0; i < old_count; i++) begin
    refreshed.push_back($urandom_range(4) != 0);
    if (refreshed[i]) refresh_known(i);
  end
  age_sweep(sweep_cycles);

  moves_before = bound_moves;
  fork
    begin
      age_sweep(sweep_cycles);
      done = 1'b1;
    end
    begin
      while (!u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
      while (!done) begin
        learn_one({8'h0a, 40'({$urandom, $urandom})}, vid_t'($urandom),
                  port_t'($urandom_range(6)), failed);
        learns++;
        if (failed) learn_failures++;
      end
    end
  join
  $display("age chain: %0d learns (%0d failed), %0d moves while the sweep ran", learns,
           learn_failures, bound_moves - moves_before);
  if (bound_moves == moves_before) fail("no entry moved while the aging sweep ran");
  for (int i = 0; i < old_count; i++) begin
    if (!refreshed[i]) fdb_model.delete(fdb_name(known_mac[i], known_vid[i]));
  end
  for (int i = 0; i < old_count; i++) begin
    fdb_check(known_mac[i], known_vid[i], age);
    if (refreshed[i] && (age != 1)) fail($sformatf("refreshed address %0d has age %0d", i, age));
  end
  check_known(2, 3, old_count, known_mac.size());
  scan_learned('0);
  prune_known();
endtask

// With the table full, a new address is offered every cycle while lookups run at full rate.
// An aging sweep, the sync and a FLUSH must each end within the sweep bound.
task automatic test_sweep_flood();
  tbl_rsp_t rsp;
  logic failed;
  int unsigned failures = 0;
  int unsigned flood_failures = 0;
  int unsigned age_cycles;
  longint unsigned start;
  int unsigned flush_cycles;
  logic done = 1'b0;

  $display("test_sweep_flood");
  while (failures < 8) begin
    learn_one({8'h0c, 40'({$urandom, $urandom})}, vid_t'($urandom), port_t'($urandom_range(6)),
              failed);
    if (failed) failures++;
  end
  cmd_timeout = SWEEP_BOUND;
  sync_timeout = SWEEP_BOUND;
  sync_cycles_max = 0;
  gap_max = 0;
  flood_traffic = 1'b1;
  fork
    begin
      fork
        age_sweep(age_cycles);
        begin
          // lookups while the flood runs, during the aging sweep and around it
          fdb_cmd_latency_max = 0;
          for (int i = 0; i < 40; i++) begin
            int unsigned pick = $urandom_range(known_mac.size() - 1);
            command(TBL_FDB, TOP_LOOKUP, 1'b1, 0, fdb_data(known_mac[pick], known_vid[pick], '0),
                    rsp);
            expect_status("FDB lookup under a learning flood", rsp, TST_OK);
            repeat ($urandom_range(3000)) @(posedge clk);
          end
        end
      join
      sync();
      start = cycle;
      command(TBL_FDB, TOP_FLUSH, 1'b0, 0, fdb_data('0, '0, 8'h80), rsp);
      flush_cycles = int'(cycle - start);
      expect_status("FDB flush under a learning flood", rsp, TST_OK);
      done = 1'b1;
    end
    begin
      while (!done) begin
        learn_valid <= 1'b1;
        learn <= '{
            refresh: 1'b0,
            port: port_t'($urandom_range(6)),
            vid: vid_t'($urandom),
            sa: {8'h0e, 40'({$urandom, $urandom})}
        };
        @(posedge clk);
        if (learn_fail != '0) flood_failures++;
      end
      learn_valid <= 1'b0;
    end
  join
  flood_traffic = 1'b0;
  wait_drained();
  cmd_timeout  = CMD_TIMEOUT;
  sync_timeout = SYNC_TIMEOUT;
  $display("flood: aging sweep %0d, sync %0d, flush %0d cycles (bound %0d), %0d failed learns",
           age_cycles, sync_cycles_max, flush_cycles, SWEEP_BOUND, flood_failures);
  $display("flood: longest LOOKUP %0d cycles (bound %0d)", fdb_cmd_latency_max,
           CMD_WAIT_BOUND + LOOKUP_CYCLES);
  if (flood_failures == 0) fail("no learn failed, so the table was not full");
  if (fdb_cmd_latency_max > CMD_WAIT_BOUND + LOOKUP_CYCLES) fail("a LOOKUP waited too long");
  if (age_cycles > SWEEP_BOUND) fail($sformatf("aging sweep took %0d cycles", age_cycles));
  if (sync_cycles_max > SWEEP_BOUND) fail($sformatf("sync took %0d cycles", sync_cycles_max));
  if (flush_cycles > SWEEP_BOUND) fail($sformatf("flush took %0d cycles", flush_cycles));
endtask

// relocations during an aging sweep and a flush: every entry is visited exactly once
task automatic test_learn_sweep();
  localparam int unsigned PRELOAD = FDB_ENTRIES * 3 / 4;
  localparam int unsigned SWEEP_LEARNS = 400;
  logic failed;
  int unsigned old_count;
  int unsigned moves_before;
  tbl_rsp_t rsp;

  $display("test_learn_sweep");
  do_reset();
  known_mac.delete();
  known_vid.delete();
  known_port.delete();
  while (known_mac.size() < PRELOAD) begin
    learn_one({8'h02, 40'({$urandom, $urandom})}, vid_t'($urandom), port_t'($urandom_range(6)),
              failed);
    if (failed) fail("learn failure below three quarters of the table");
  end
  old_count = known_mac.size();

  // one aging sweep while learning moves entries
  moves_before = fdb_moves;
  now_step = 3;
  glob_cfg.age_period = 32'd1;
  glob_cfg.age_en = 1'b1;
  while (!u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
  glob_cfg.age_en = 1'b0;
  for (int i = 0; (i < SWEEP_LEARNS) && u_dut.u_fdb.u_engine.sweep_active_q; i++) begin
    learn_one({8'h02, 40'({$urandom, $urandom})}, vid_t'($urandom), port_t'($urandom_range(6)),
              failed);
  end
  while (u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
  $display("aging sweep: %0d moves while it ran", fdb_moves - moves_before);
  if (fdb_moves == moves_before) fail("no relocation during the aging sweep");
  check_known(2, 2, 0, old_count);
  check_known(2, 3, old_count, known_mac.size());

  // a flush of port 7 while learning on the other ports moves entries
  for (int i = 0; i < 64; i++) begin
    learn_one({8'h04, 40'({$urandom, $urandom})}, vid_t'($urandom), 3'd7, failed);
  end
  moves_before = fdb_moves;
  fork
    command(TBL_FDB, TOP_FLUSH, 1'b0, 0, fdb_data('0, '0, 8'h80), rsp);
    begin
      while (!u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
      while (u_dut.u_fdb.u_engine.sweep_active_q) begin
        learn_one({8'h02, 40'({$urandom, $urandom})}, vid_t'($urandom),
                  port_t'($urandom_range(6)), failed);
      end
    end
  join
  expect_status("FDB flush port 7", rsp, TST_OK);
  $display("flush: %0d moves while it ran", fdb_moves - moves_before);
  for (int i = known_mac.size() - 1; i >= 0; i--) begin
    if (known_port[i] == 3'd7) begin
      fdb_model.delete(fdb_name(known_mac[i], known_vid[i]));
    end
  end
  for (int i = 0; i < known_mac.size(); i++) begin
    int age;
    fdb_check(known_mac[i], known_vid[i], age);
  end
endtask

// no entry may lose age while aging is disabled, nor before the first period after enabling it
task automatic test_aging_disabled();
  localparam int unsigned ENTRIES = 64;
  localparam int unsigned LEARN_GAP = 4;
  localparam int unsigned SETTLE_CYCLES = 4000;
  vid_t vid = 12'd5;
  int age;

  $display("test_aging_disabled");
  glob_cfg.age_en = 1'b0;
  do_reset();
  for (int entry = 0; entry < ENTRIES; entry++) begin
    do_learn(port_t'(entry % NUM_PORTS), 48'h0050_0000_0000 + mac_t'(entry), vid);
    repeat (LEARN_GAP) @(posedge clk);
  end
  repeat (SETTLE_CYCLES) @(posedge clk);
  for (int entry = 0; entry < ENTRIES; entry++) begin
    fdb_check(48'h0050_0000_0000 + mac_t'(entry), vid, age);
    if (age != 3) fail($sformatf("entry %0d aged to %0d with aging disabled", entry, age));
  end

  // enabling aging starts a fresh period, so nothing ages before it ends
  glob_cfg.age_period = 32'd1000;
  glob_cfg.age_en = 1'b1;
  for (int entry = 0; entry < ENTRIES; entry++) begin
    do_learn(port_t'(entry % NUM_PORTS), 48'h0051_0000_0000 + mac_t'(entry), vid);
    repeat (LEARN_GAP) @(posedge clk);
  end
  repeat (SETTLE_CYCLES) @(posedge clk);
  for (int entry = 0; entry < ENTRIES; entry++) begin
    fdb_check(48'h0051_0000_0000 + mac_t'(entry), vid, age);
    if (age != 3) fail($sformatf("entry %0d aged to %0d within the first period", entry, age));
  end
  glob_cfg.age_en = 1'b0;
endtask

localparam int unsigned FDB_ST_MOVE_EVAL = 8;
localparam int unsigned FDB_OP_SWEEP = 2;

// engine time bounds of a request, in cycles
localparam int unsigned LEARN_BOUND = 22;
localparam int unsigned CHAIN_BOUND = 33;
localparam int unsigned ROW_BOUND = 22;
localparam int unsigned LEARN_LATENCY_BOUND = 8800;

typedef struct packed {
  longint unsigned pushed;
  longint unsigned bound_before;
  longint unsigned rows_before;
  logic timed;
} learn_wait_t;

// Every learn request is timed from its push into the learn queue to the end of its engine
// request. A request pushed while latency_check is set must end within the engine bounds of the
// requests still ahead of it, the one in progress included, and its own, plus a row bound for
// every sweep row served meanwhile, and within the learn latency bound.
learn_wait_t learn_waits[$];
logic latency_check = 1'b0;
longint unsigned bound_total = 0;
longint unsigned rows_total = 0;
int unsigned chain_entries = 0;
int unsigned timed_learns = 0;
longint unsigned latency_longest = 0;
longint unsigned latency_longest_bound = 0;
int unsigned chain_longest = 0;
int unsigned ahead_most = 0;

always @(posedge clk) begin
  learn_wait_t waited;
  longint unsigned latency;
  longint unsigned bound;
  if (!rst_n) begin
    learn_waits.delete();
    chain_entries = 0;
  end else begin
    if ((u_dut.u_fdb.u_engine.state_q == FDB_ST_MOVE_EVAL)
        && (u_dut.u_fdb.u_engine.op_q == FDB_OP_LEARN)) begin
      chain_entries++;
    end
    if (u_dut.u_fdb.u_engine.finish && (u_dut.u_fdb.u_engine.op_q == FDB_OP_SWEEP)) rows_total++;
    if (u_dut.u_fdb.u_engine.finish && (u_dut.u_fdb.u_engine.op_q == FDB_OP_LEARN)) begin
      bound_total += LEARN_BOUND + CHAIN_BOUND * chain_entries;
      if (learn_waits.size() == 0) begin
        fail("a learn ended that was never queued");
      end else begin
        waited = learn_waits.pop_front();
        if (waited.timed) begin
          latency = cycle - waited.pushed;
          bound = bound_total - waited.bound_before + ROW_BOUND * (rows_total - waited.rows_before);
          timed_learns++;
          if (chain_entries > chain_longest) chain_longest = chain_entries;
          if (latency > latency_longest) begin
            latency_longest = latency;
            latency_longest_bound = bound;
          end
          if ((latency > bound) || (latency > LEARN_LATENCY_BOUND)) begin
            fail($sformatf("learn applied %0d cycles after its request, bound %0d (chain of %0d)",
                           latency, bound, chain_entries));
          end
        end
      end
      chain_entries = 0;
    end
    if (u_dut.u_fdb.lq_push) begin
      if (latency_check && (learn_waits.size() > ahead_most)) ahead_most = learn_waits.size();
      learn_waits.push_back('{
          pushed: cycle,
          bound_before: bound_total,
          rows_before: rows_total,
          timed: latency_check
      });
    end
  end
end

function automatic logic fdb_candidate(input mac_t mac, input vid_t vid, input int unsigned slot);
  for (int unsigned way = 0; way < FDB_WAYS; way++) begin
    if (fdb_slot(mac, vid, way) == slot) return 1'b1;
  end
  return 1'b0;
endfunction

int unsigned scan_seen[string];
string scan_pending = "";
port_t scan_pending_port;

// reads every slot of the operational view; each learned entry must be in the model, or be the
// learn in progress, on its own port and in one of its own candidate slots
task automatic read_scan();
  tbl_rsp_t rsp;
  fdb_entry_t entry;
  string name;
  scan_seen.delete();
  for (int unsigned slot = 0; slot < FDB_ENTRIES; slot++) begin
    command(TBL_FDB, TOP_READ, 1'b1, slot, '0, rsp);
    expect_status("FDB read", rsp, TST_OK);
    entry = fdb_entry_t'(rsp.data[$bits(fdb_entry_t)-1:0]);
    if (!rsp.data[TBL_DATA_W-1] || entry.is_static) continue;
    name = fdb_name(entry.mac, entry.vid);
    if (!fdb_candidate(entry.mac, entry.vid, slot)) begin
      fail($sformatf("slot %0d holds %s, which is not one of its candidates", slot, name));
    end else if (fdb_model.exists(name) && !fdb_model[name].is_static
                 && (fdb_model[name].valid != '0)) begin
      if (entry.ports != port_bit_of(fdb_model[name].port)) begin
        fail($sformatf("slot %0d holds %s on ports %h", slot, name, entry.ports));
      end
    end else if ((name != scan_pending) || (entry.ports != port_bit_of(scan_pending_port))) begin
      fail($sformatf("slot %0d holds %s, not in the model", slot, name));
    end
    if (scan_seen.exists(name)) scan_seen[name]++;
    else scan_seen[name] = 1;
  end
endtask

task automatic learn_during_scan(input mac_t mac, input vid_t vid, input port_t port,
                                 output logic failed);
  scan_pending = fdb_name(mac, vid);
  scan_pending_port = port;
  learn_one(mac, vid, port, failed);
  scan_pending = "";
endtask

// A scan by READ while learns move entries may miss a key or return it twice, while LOOKUP
// finds every key. A burst of learns must drain within the learn latency bound, and a scan
// after it returns every key exactly once.
task automatic test_read_scan();
  localparam int unsigned BURST = 64;
  localparam int unsigned LEARN_GAP = 200;
  logic failed;
  logic done;
  int unsigned learns = 0;
  int unsigned moves_before;
  int unsigned missed = 0;
  int unsigned doubled = 0;
  int unsigned looked_up;
  int unsigned burst_failed = 0;
  int unsigned burst_learned = 0;
  int unsigned expected = 0;
  longint unsigned last_offer;
  longint unsigned drained;
  string present[$];
  mac_t burst_mac[BURST];
  vid_t burst_vid[BURST];
  port_t burst_port[BURST];
  tbl_rsp_t rsp;
  fdb_entry_t entry;

  $display("test_read_scan");
  prune_known();
  foreach (fdb_model[name]) begin
    if (!fdb_model[name].is_static && (fdb_model[name].valid != '0)) present.push_back(name);
  end
  known_traffic = 1'b1;
  gap_max = 0;

  // scan while learning
  moves_before = fdb_moves;
  done = 1'b0;
  fork
    begin
      read_scan();
      done = 1'b1;
    end
    begin
      while (!done) begin
        learn_during_scan({8'h12, 40'({$urandom, $urandom})}, vid_t'($urandom),
                          port_t'($urandom_range(6)), failed);
        learns++;
        repeat ($urandom_range(LEARN_GAP)) @(posedge clk);
      end
    end
  join
  foreach (present[i]) begin
    if (!scan_seen.exists(present[i])) missed++;
  end
  foreach (scan_seen[name]) begin
    if (scan_seen[name] > 1) doubled++;
  end
  $display("read scan: %0d learns and %0d moves while it ran, %0d keys missed, %0d read twice",
           learns, fdb_moves - moves_before, missed, doubled);
  if (fdb_moves == moves_before) fail("no entry moved during the scan");

  // LOOKUP of every key while learning
  looked_up = known_mac.size();
  done = 1'b0;
  fork
    begin
      for (int i = 0; i < looked_up; i++) begin
        command(TBL_FDB, TOP_LOOKUP, 1'b1, 0, fdb_data(known_mac[i], known_vid[i], '0), rsp);
        expect_status("FDB lookup while learns move entries", rsp, TST_OK);
        entry = fdb_entry_t'(rsp.data[$bits(fdb_entry_t)-1:0]);
        if ((rsp.status == TST_OK) && ((entry.ports != port_bit_of(known_port[i]))
            || !fdb_candidate(known_mac[i], known_vid[i], rsp.index))) begin
          fail($sformatf("lookup of %s: ports %h in slot %0d",
                         fdb_name(known_mac[i], known_vid[i]), entry.ports, rsp.index));
        end
      end
      done = 1'b1;
    end
    begin
      while (!done) begin
        learn_one({8'h12, 40'({$urandom, $urandom})}, vid_t'($urandom), port_t'($urandom_range(6)),
                  failed);
        repeat ($urandom_range(LEARN_GAP)) @(posedge clk);
      end
    end
  join
  known_traffic = 1'b0;
  wait_drained();

  // a burst that fills the queue, then no more learning
  for (int i = 0; i < BURST; i++) begin
    burst_mac[i]  = {8'h14, 40'({$urandom, $urandom})};
    burst_vid[i]  = vid_t'($urandom);
    burst_port[i] = port_t'($urandom_range(6));
    learn_valid <= 1'b1;
    learn <= '{refresh: 1'b0, port: burst_port[i], vid: burst_vid[i], sa: burst_mac[i]};
    @(posedge clk);
    burst_failed += $countones(learn_fail);
  end
  learn_valid <= 1'b0;
  last_offer = cycle;
  repeat (2) begin
    @(posedge clk);
    burst_failed += $countones(learn_fail);
  end
  while (((u_dut.u_fdb.lq_count_q != '0) || ((u_dut.u_fdb.u_engine.op_q == FDB_OP_LEARN)
         && (u_dut.u_fdb.u_engine.state_q != FDB_ST_IDLE)))
         && (cycle - last_offer <= LEARN_LATENCY_BOUND)) begin
    @(posedge clk);
    burst_failed += $countones(learn_fail);
  end
  drained = cycle - last_offer;
  if (drained > LEARN_LATENCY_BOUND) fail("the learn queue did not drain within the bound");
  repeat (4) begin
    @(posedge clk);
    burst_failed += $countones(learn_fail);
  end
  for (int i = 0; i < BURST; i++) begin
    string name = fdb_name(burst_mac[i], burst_vid[i]);
    command(TBL_FDB, TOP_LOOKUP, 1'b1, 0, fdb_data(burst_mac[i], burst_vid[i], '0), rsp);
    if (rsp.status != TST_OK) continue;
    burst_learned++;
    known_mac.push_back(burst_mac[i]);
    known_vid.push_back(burst_vid[i]);
    known_port.push_back(burst_port[i]);
    fdb_model[name] = '0;
    fdb_model[name].valid = '1;
    fdb_model[name].port = burst_port[i];
  end
  $display("read scan: burst of %0d drained %0d cycles after its last learn, %0d learned",
           BURST, drained, burst_learned);
  if (burst_learned + burst_failed != BURST) begin
    fail("a learn of the burst was neither made nor failed");
  end

  // exact scan
  read_scan();
  foreach (fdb_model[name]) begin
    if (fdb_model[name].is_static || (fdb_model[name].valid == '0)) continue;
    expected++;
    if (!scan_seen.exists(name)) fail($sformatf("scan without learning missed %s", name));
    else if (scan_seen[name] != 1) fail($sformatf("scan without learning read %s twice", name));
  end
  $display("read scan: %0d learned keys, each read once with learning stopped", expected);
endtask

// Learns one at a time with lookups at full rate, up to and past the first failure, then a new
// address every cycle, at first with no sweep and then with an aging sweep waiting and running.
task automatic test_learn_latency();
  localparam int unsigned SINGLE_LEARNS = 400;
  localparam int unsigned FLOOD_CYCLES = 20000;
  logic failed;
  logic done;
  int unsigned single_failures = 0;
  int unsigned timed_before;

  $display("test_learn_latency");
  timed_learns = 0;
  latency_longest = 0;
  chain_longest = 0;
  latency_check = 1'b1;
  known_traffic = 1'b1;
  gap_max = 0;
  for (int i = 0; i < SINGLE_LEARNS; i++) begin
    learn_one({8'h16, 40'({$urandom, $urandom})}, vid_t'($urandom), port_t'($urandom_range(6)),
              failed);
    if (failed) single_failures++;
  end
  known_traffic = 1'b0;
  wait_drained();
  $display("learn latency: %0d single learns (%0d failed), longest %0d cycles (bound %0d)",
           timed_learns, single_failures, latency_longest, latency_longest_bound);
  $display("learn latency: longest chain %0d", chain_longest);
  if (chain_longest == 0) fail("no single learn searched a relocation chain");

  // flood
  timed_before = timed_learns;
  latency_longest = 0;
  chain_longest = 0;
  ahead_most = 0;
  flood_traffic = 1'b1;
  done = 1'b0;
  fork
    begin
      repeat (FLOOD_CYCLES) @(posedge clk);
      now_step = 3;
      glob_cfg.age_period = 32'd10;
      glob_cfg.age_en = 1'b1;
      while (!u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
      glob_cfg.age_en = 1'b0;
      repeat (FLOOD_CYCLES) @(posedge clk);
      done = 1'b1;
    end
    begin
      while (!done) begin
        learn_valid <= 1'b1;
        learn <= '{
            refresh: 1'b0,
            port: port_t'($urandom_range(6)),
            vid: vid_t'($urandom),
            sa: {8'h18, 40'({$urandom, $urandom})}
        };
        @(posedge clk);
      end
      learn_valid <= 1'b0;
    end
  join
  flood_traffic = 1'b0;
  while (u_dut.u_fdb.u_engine.sweep_active_q || (u_dut.u_fdb.lq_count_q != '0)
         || (u_dut.u_fdb.u_engine.state_q != FDB_ST_IDLE)) begin
    @(posedge clk);
  end
  wait_drained();
  latency_check = 1'b0;
  $display("learn latency: %0d requests of a flood, longest %0d cycles (bound %0d)",
           timed_learns - timed_before, latency_longest, latency_longest_bound);
  $display("learn latency: longest chain %0d, at most %0d requests ahead", chain_longest,
           ahead_most);
  if (timed_learns == timed_before) fail("no request of the flood was timed");
endtask

localparam int unsigned HASH_BITS = FDB_WAYS * FDB_ROW_W;

// Loops with constant bounds are unrolled and calls inlined when the testbench is built, which
// made the elimination below one C++ function that took many minutes to compile. These bounds
// are variables to keep the loops rolled.
int unsigned key_bits = FDB_KEY_W;
int unsigned hash_bits = HASH_BITS;

// the candidate rows of each key bit alone, all ways side by side
logic [HASH_BITS-1:0] bit_rows[FDB_KEY_W];
logic bit_rows_ready = 1'b0;

function automatic logic [HASH_BITS-1:0] fdb_rows(input logic [FDB_KEY_W-1:0] key);
  logic [HASH_BITS-1:0] rows = '0;
  if (!bit_rows_ready) begin
    for (int unsigned index = 0; index < key_bits; index++) begin
      for (int unsigned way = 0; way < FDB_WAYS; way++) begin
        bit_rows[index][way*FDB_ROW_W+:FDB_ROW_W] = FDB_ROW_W'(ref_hash(
            512'(1) << index, FDB_KEY_W, FDB_ROW_W, FDB_SEED[way]));
      end
    end
    bit_rows_ready = 1'b1;
  end
  for (int unsigned index = 0; index < key_bits; index++) begin
    if (key[index]) rows ^= bit_rows[index];
  end
  return rows;
endfunction

// A key whose candidate in way_a is in row row_a and in way_b in row_b. The hash is linear in
// the key bits, so the key is solved by elimination from a random start that keeps mac bits
// 47:40. Any two ways can be chosen, but the four rows of a key span only 32 bits.
task automatic key_with(input int unsigned way_a, input int unsigned row_a,
                        input int unsigned way_b, input int unsigned row_b,
                        input logic [7:0] prefix, output mac_t mac, output vid_t vid);
  logic [HASH_BITS-1:0] pivot_rows[HASH_BITS];
  logic [FDB_KEY_W-1:0] pivot_key[HASH_BITS];
  logic [HASH_BITS-1:0] has_pivot = '0;
  logic [HASH_BITS-1:0] mask = '0;
  logic [HASH_BITS-1:0] want = '0;
  logic [HASH_BITS-1:0] vector;
  logic [FDB_KEY_W-1:0] combination;
  logic [FDB_KEY_W-1:0] key;
  key = {12'($urandom), prefix, 40'({$urandom, $urandom})};
  mask[way_a*FDB_ROW_W+:FDB_ROW_W] = '1;
  mask[way_b*FDB_ROW_W+:FDB_ROW_W] = '1;
  want[way_a*FDB_ROW_W+:FDB_ROW_W] = FDB_ROW_W'(row_a);
  want[way_b*FDB_ROW_W+:FDB_ROW_W] = FDB_ROW_W'(row_b);
  want = (want ^ fdb_rows(key)) & mask;
  for (int unsigned index = 0; index < key_bits; index++) begin
    if ((index >= 40) && (index < 48)) continue;
    combination = FDB_KEY_W'(1) << index;
    vector = bit_rows[index] & mask;
    for (int top = int'(hash_bits) - 1; top >= 0; top--) begin
      if (!vector[top]) continue;
      if (!has_pivot[top]) begin
        has_pivot[top]  = 1'b1;
        pivot_rows[top] = vector;
        pivot_key[top]  = combination;
        break;
      end
      vector ^= pivot_rows[top];
      combination ^= pivot_key[top];
    end
  end
  for (int top = int'(hash_bits) - 1; top >= 0; top--) begin
    if (want[top] && has_pivot[top]) begin
      want ^= pivot_rows[top];
      key ^= pivot_key[top];
    end
  end
  mac = key[47:0];
  vid = key[59:48];
  if ((fdb_slot(mac, vid, way_a) != way_a * FDB_ROWS + row_a)
      || (fdb_slot(mac, vid, way_b) != way_b * FDB_ROWS + row_b)) begin
    fail($sformatf("no key has row %0d in way %0d and row %0d in way %0d", row_a, way_a, row_b,
                   way_b));
  end
endtask

// inserts a static entry and checks the slot it takes
task automatic static_at(input mac_t mac, input vid_t vid, input int unsigned slot);
  tbl_rsp_t rsp;
  fdb_insert(mac, vid, 8'h01);
  command(TBL_FDB, TOP_LOOKUP, 1'b0, 0, fdb_data(mac, vid, '0), rsp);
  expect_status("FDB lookup of a static entry", rsp, TST_OK);
  if (rsp.index != slot) fail($sformatf("static entry in slot %0d, expected %0d", rsp.index, slot));
endtask

// slot of a key in the operational view, and its age
task automatic fdb_where(input mac_t mac, input vid_t vid, output int slot, output int age);
  tbl_rsp_t rsp;
  command(TBL_FDB, TOP_LOOKUP, 1'b1, 0, fdb_data(mac, vid, '0), rsp);
  slot = (rsp.status == TST_OK) ? int'(rsp.index) : -1;
  age  = int'(rsp.data[$bits(fdb_entry_t)+:FDB_AGE_W]);
endtask

localparam int unsigned ANCHOR_ROW = 1000;

// slots that hold a static entry, and slots that must stay free
logic fdb_statics[int];
logic fdb_keep_free[int];

// a static key for a slot whose other candidates in lower ways can all be filled
task automatic static_key(input int unsigned slot, output mac_t mac, output vid_t vid);
  int unsigned way = slot / FDB_ROWS;
  int unsigned row = slot % FDB_ROWS;
  logic clear;
  do begin
    key_with(0, (way == 0) ? row : ANCHOR_ROW, way, row, 8'h20, mac, vid);
    clear = 1'b1;
    for (int unsigned lower = 1; lower < way; lower++) begin
      if (fdb_keep_free.exists(fdb_slot(mac, vid, lower))) clear = 1'b0;
    end
  end while (!clear);
endtask

// Fills a slot with a static entry. A new key takes its lowest free way, so the key's
// candidates in the lower ways are filled first, way 0 always by the entry in ANCHOR_ROW.
task automatic place_static(input int unsigned slot);
  int unsigned pending[$];
  mac_t pending_mac[$];
  vid_t pending_vid[$];
  mac_t mac;
  vid_t vid;
  int unsigned lower_slot;
  logic lower_free;
  if (fdb_statics.exists(slot)) return;
  static_key(slot, mac, vid);
  pending.push_back(slot);
  pending_mac.push_back(mac);
  pending_vid.push_back(vid);
  while (pending.size() != 0) begin
    lower_free = 1'b0;
    for (int unsigned lower = 1; lower < pending[$] / FDB_ROWS; lower++) begin
      lower_slot = fdb_slot(pending_mac[$], pending_vid[$], lower);
      if (!fdb_statics.exists(lower_slot)) begin
        lower_free = 1'b1;
        break;
      end
    end
    if (lower_free) begin
      static_key(lower_slot, mac, vid);
      pending.push_back(lower_slot);
      pending_mac.push_back(mac);
      pending_vid.push_back(vid);
    end else begin
      static_at(pending_mac[$], pending_vid[$], pending[$]);
      fdb_statics[pending[$]] = 1'b1;
      void'(pending.pop_back());
      void'(pending_mac.pop_back());
      void'(pending_vid.pop_back());
    end
  end
endtask

// The lower aging bound at its worst: entry A is refreshed just before a sweep reaches its row
// near the end of the table, and is then moved by relocation into a row near the start, where
// the later sweeps reach it early. It must age out at the fourth visit after the refresh, and
// no earlier than three periods less one sweep bound after it.
task automatic test_age_lower_bound();
  // three periods less the sweep bound must exceed two periods for the bound to tell
  localparam int unsigned PERIOD_US = 2200;
  localparam longint unsigned NS_PER_CYCLE = 3;
  localparam longint unsigned PERIOD_CYCLES = longint'(PERIOD_US) * 1000 / NS_PER_CYCLE;
  localparam longint unsigned THREE_PERIODS = 3 * longint'(PERIOD_US) * 1000 / NS_PER_CYCLE;
  localparam longint unsigned LOWER_BOUND = THREE_PERIODS - SWEEP_BOUND;
  localparam int unsigned HIGH_ROW = 2040;
  localparam int unsigned LOW_ROW = 3;
  localparam int unsigned LEAD_ROWS = 30;
  localparam int unsigned POLL_CYCLES = 64;
  mac_t mac_a;
  mac_t mac_b;
  vid_t vid_a;
  vid_t vid_b;
  logic failed;
  int slot;
  int age;
  int last_age;
  int unsigned guard = 0;
  longint unsigned refreshed_at;
  longint unsigned removed_at = 0;

  $display("test_age_lower_bound");
  do_reset();
  glob_cfg.age_en = 1'b0;
  now_step = 3;
  fdb_statics.delete();
  fdb_keep_free.delete();
  fdb_keep_free[HIGH_ROW] = 1'b1;
  fdb_keep_free[FDB_ROWS + LOW_ROW] = 1'b1;

  // Statics fill every other candidate of A and of B, so the learn of B can only move A, and
  // only into A's free slot in row LOW_ROW.
  key_with(0, HIGH_ROW, 1, LOW_ROW, 8'h22, mac_a, vid_a);
  do key_with(0, HIGH_ROW, 0, HIGH_ROW, 8'h24, mac_b, vid_b);
  while (fdb_slot(mac_b, vid_b, 1) == FDB_ROWS + LOW_ROW);
  place_static(ANCHOR_ROW);
  for (int unsigned way = 2; way < FDB_WAYS; way++) place_static(fdb_slot(mac_a, vid_a, way));
  for (int unsigned way = 1; way < FDB_WAYS; way++) place_static(fdb_slot(mac_b, vid_b, way));
  learn_one(mac_a, vid_a, 3'd2, failed);
  fdb_where(mac_a, vid_a, slot, age);
  if (failed || (slot != HIGH_ROW)) fail($sformatf("entry A learned into slot %0d", slot));

  // refresh just ahead of the first sweep
  glob_cfg.age_period = PERIOD_US;
  glob_cfg.age_en = 1'b1;
  while (!u_dut.u_fdb.u_engine.sweep_active_q
         || (int'(u_dut.u_fdb.u_engine.sweep_row_q) < HIGH_ROW - LEAD_ROWS)) begin
    @(posedge clk);
  end
  learn_valid <= 1'b1;
  learn <= '{refresh: 1'b1, port: 3'd2, vid: vid_a, sa: mac_a};
  @(posedge clk);
  learn_valid <= 1'b0;
  do begin
    @(posedge clk);
    guard++;
  end while ((guard < 3) || (u_dut.u_fdb.lq_count_q != '0)
             || ((u_dut.u_fdb.u_engine.op_q == FDB_OP_LEARN)
             && (u_dut.u_fdb.u_engine.state_q != FDB_ST_IDLE)));
  refreshed_at = cycle;
  while (u_dut.u_fdb.u_engine.sweep_active_q) @(posedge clk);
  fdb_where(mac_a, vid_a, slot, age);
  if (age != 2) fail($sformatf("entry A has age %0d after the sweep after its refresh", age));

  // relocation into the low row between sweeps
  learn_one(mac_b, vid_b, 3'd4, failed);
  if (failed) fail("learn of B failed");
  fdb_where(mac_a, vid_a, slot, age);
  if ((slot != FDB_ROWS + LOW_ROW) || (age != 2)) begin
    fail($sformatf("entry A in slot %0d with age %0d after the learn of B", slot, age));
  end
  fdb_where(mac_b, vid_b, slot, age);
  if (slot != HIGH_ROW) fail($sformatf("entry B learned into slot %0d", slot));

  // one step of age a visit, and removal at the visit after age 0
  last_age = 2;
  while ((removed_at == 0) && (cycle - refreshed_at < 5 * PERIOD_CYCLES)) begin
    repeat (POLL_CYCLES) @(posedge clk);
    fdb_where(mac_a, vid_a, slot, age);
    if (slot >= 0) begin
      if ((age > last_age) || (age < last_age - 1)) begin
        fail($sformatf("age of entry A went from %0d to %0d", last_age, age));
      end
      last_age = age;
    end else begin
      removed_at = cycle;
      if (last_age != 0) fail($sformatf("entry A removed at age %0d", last_age));
    end
  end
  glob_cfg.age_en = 1'b0;
  if (removed_at == 0) begin
    fail("entry A never aged out");
  end else begin
    $display("age bound: removed %0d cycles after the refresh, three periods less %0d (bound %0d)",
             removed_at - refreshed_at, THREE_PERIODS - (removed_at - refreshed_at), LOWER_BOUND);
    if (removed_at - refreshed_at < LOWER_BOUND) fail("entry A aged out below the lower bound");
  end
endtask
