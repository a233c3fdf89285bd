module ct_model_selftest;
  import ct_pkg::*;
  import ct_model_pkg::*;

  localparam mac_t MacA = 48'h02_00_00_00_00_0a;
  localparam mac_t MacB = 48'h02_00_00_00_00_0b;
  localparam mac_t MacC = 48'h02_00_00_00_00_0c;
  localparam mac_t MacD = 48'h02_00_00_00_00_0d;
  localparam mac_t MacRw = 48'h02_00_00_00_00_ee;
  localparam mac_t MacGroup = 48'h01_00_5e_00_00_01;
  localparam mac_t MacUnknown = 48'h02_00_00_00_99_99;
  localparam mac_t MacAged = 48'h02_00_00_00_00_a9;
  localparam vid_t VidA = 12'd10;
  localparam vid_t VidRw = 12'd20;
  localparam logic [31:0] IpSrc = 32'hc0a8_0001;
  localparam logic [31:0] IpDst = 32'hc0a8_0002;
  localparam longint StepNs = 10_000;

  ct_model model;
  ct_scoreboard sb;
  longint now;
  int failures;
  int checks;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic void tick();
    now += StepNs;
    model.advance_time(now);
  endfunction

  function automatic void wr(logic [15:0] addr, logic [31:0] data, bit error = 0);
    check(model.apb_write(addr, data, 4'hF, now, error), $sformatf("write 0x%04x", addr));
  endfunction

  function automatic void rd(logic [15:0] addr, logic [31:0] data, bit expect_ok = 1);
    bit ok;
    int kept;
    kept = model.error_count();
    ok   = model.apb_read(addr, now, data, 0);
    check(ok == expect_ok, $sformatf(
          "read 0x%04x = 0x%08x %s", addr, data, expect_ok ? "accepted" : "refused"));
    if (!expect_ok) while (model.errors.size() > kept) void'(model.errors.pop_back());
  endfunction

  // one table command, answered as a correct design would
  function automatic void table_cmd(tbl_id_e tbl, tbl_op_e op, int index, tbl_data_t data,
                                    tbl_status_e status, logic [15:0] result_index, bit view = 0);
    for (int i = 0; i < TBL_WORDS; i++) wr(REG_TBL_DATA + 16'(4 * i), data[32*i+:32]);
    wr(REG_TBL_INDEX, 32'(index));
    wr(REG_TBL_CMD, {1'b1, 23'd0, view, 3'(op), 4'(tbl)});
    rd(REG_TBL_STATUS, {result_index, 12'd0, status, 1'b0});
  endfunction

  function automatic void vlan_write(vid_t vid, port_mask_t member, port_mask_t untagged);
    tbl_data_t data;
    data                          = '0;
    data[$bits(vlan_entry_t)-1:0] = vlan_entry_t'{untagged: untagged, member: member};
    table_cmd(TBL_VLAN, TOP_WRITE, int'(vid), data, TST_OK, 16'(vid));
  endfunction

  function automatic void sid_insert(sid_key_t key, stream_t stream, logic [15:0] slot);
    tbl_data_t data;
    data                         = '0;
    data[$bits(sid_entry_t)-1:0] = sid_entry_t'{stream: stream, key: key};
    table_cmd(TBL_SID, TOP_INSERT, 0, data, TST_OK, slot);
  endfunction

  function automatic void stream_write(stream_t stream, stream_cfg_t cfg);
    tbl_data_t data;
    data                          = '0;
    data[$bits(stream_cfg_t)-1:0] = cfg;
    table_cmd(TBL_STREAM, TOP_WRITE, int'(stream), data, TST_OK, 16'(stream));
  endfunction

  function automatic sid_key_t key(sid_method_e method, mac_t mac, vid_t vid);
    sid_key_t k;
    k        = '0;
    k.method = method;
    k.mac    = mac;
    k.vid    = vid;
    return k;
  endfunction

  // past the time an arm takes to settle, well short of any commit lead
  function automatic void settle();
    now += 1000;
    model.advance_time(now);
  endfunction

  // commit at a time well ahead and step past it
  function automatic void commit();
    logic [63:0] at;
    at = 64'(now + 2 * COMMIT_LEAD_NS);
    wr(REG_COMMIT_TIME_LO, at[31:0]);
    wr(REG_COMMIT_TIME_HI, at[63:32]);
    wr(REG_COMMIT_CYCLE, 0);
    wr(REG_COMMIT_CTRL, 1);
    settle();
    rd(REG_COMMIT_EFF_LO, at[31:0]);
    now = longint'(at);
    model.advance_time(now);
    rd(REG_COMMIT_STATUS, 32'h0000_0002);
    rd(REG_COMMIT_STATUS, 32'h0000_0004);
    rd(REG_IRQ_STATUS, 32'h0000_0009);
    wr(REG_IRQ_STATUS, 32'h0000_0009);
    tick();
  endfunction

  function automatic void port_wr(port_t port, logic [15:0] offset, logic [31:0] data);
    wr(REG_PORT_BASE + 16'(port) * REG_PORT_STRIDE + offset, data);
  endfunction

  function automatic void gcl_entry_write(int port, int index, logic [NUM_TC-1:0] gates,
                                          logic [31:0] interval);
    tbl_data_t data;
    gcl_entry_t entry;
    entry.op = GCL_SET_GATES;
    entry.gates = gates;
    entry.interval = interval;
    data = '0;
    data[$bits(gcl_entry_t)-1:0] = entry;
    table_cmd(TBL_GCL, TOP_WRITE, port * GCL_DEPTH + index, data, TST_OK,
              16'(port * GCL_DEPTH + index));
  endfunction

  // a list of n entries of interval_ns each, the last one running to the cycle end
  function automatic void gcl_list_write(int port, int n, logic [31:0] interval_ns,
                                         logic [31:0] cycle_ns);
    for (int i = 0; i < n; i++) gcl_entry_write(port, i, NUM_TC'(1) << (i % NUM_TC), interval_ns);
    port_wr(port_t'(port), REG_PORT_GCL_LEN, 32'(n));
    port_wr(port_t'(port), REG_PORT_CYCLE_TIME, cycle_ns);
  endfunction

  function automatic void arm_at(logic [63:0] at);
    wr(REG_COMMIT_TIME_LO, at[31:0]);
    wr(REG_COMMIT_TIME_HI, at[63:32]);
    wr(REG_COMMIT_CYCLE, 0);
    wr(REG_COMMIT_CTRL, 1);
  endfunction

  // An advance above 640 ns fails the ARM at once and clears the done bit of the last commit. A
  // short segment or thirteen empty entries in a row are refused by the list check, which may
  // read as armed for 800 cycles and keeps the effective time. Neither flips, and the staged
  // lists are taken by the next commit.
  function automatic void commit_refusals();
    logic [63:0] at;
    int unsigned count;
    count = model.commit_count;
    wr(REG_IRQ_STATUS, 32'h0000_000f);
    port_wr(3, REG_PORT_HOLD_ADV, 641);
    port_wr(5, REG_PORT_REL_ADV, 700);
    port_wr(6, REG_PORT_HOLD_ADV, 640);
    port_wr(6, REG_PORT_REL_ADV, 640);
    arm_at(64'(now + 2 * COMMIT_LEAD_NS));
    settle();
    rd(REG_COMMIT_STATUS, 32'h0000_2828);
    rd(REG_STATUS, 32'h0000_0001);
    rd(REG_IRQ_STATUS, 32'h0000_0002);
    wr(REG_IRQ_STATUS, 32'h0000_0002);
    port_wr(3, REG_PORT_HOLD_ADV, 640);
    port_wr(5, REG_PORT_REL_ADV, 0);

    // port 4 has a 100 ns entry, port 6 twelve empty ones in a row, port 7 thirteen
    gcl_list_write(4, 3, 1_000, 3_000);
    gcl_entry_write(4, 1, 8'h02, 100);
    for (int port = 6; port < 8; port++) begin
      gcl_list_write(port, 8 + port, 0, 4_000);
      gcl_entry_write(port, 0, 8'h01, 1_000);
      gcl_entry_write(port, 7 + port, 8'h04, 3_000);
    end
    wr(REG_IRQ_STATUS, 32'h0000_0008);
    at = 64'(now + 2 * COMMIT_LEAD_NS);
    arm_at(at);
    settle();
    rd(REG_COMMIT_STATUS, 32'h0000_0001);
    rd(REG_COMMIT_STATUS, 32'h0000_9018);
    now += 2 * StepNs;
    model.advance_time(now);
    rd(REG_COMMIT_STATUS, 32'h0000_9018);
    rd(REG_COMMIT_STATUS, 32'h0000_9019, 0);
    rd(REG_COMMIT_EFF_LO, at[31:0]);
    rd(REG_IRQ_STATUS, 32'h0000_0002);
    rd(REG_COMMIT_COUNT, count);
    check(!model.armed && model.commit_count == count, "refused commit never flips");
    check(model.gcl_written == 8'hd0, "written lists stay staged");
    wr(REG_IRQ_STATUS, 32'h0000_0002);

    // the lists fixed, the next commit is accepted and clears the refusal bits
    gcl_entry_write(4, 1, 8'h02, 128);
    gcl_entry_write(7, 1, 8'h02, 128);
    commit();
    rd(REG_COMMIT_COUNT, count + 1);
    check(model.gcl_list(model.oper(), 4).entry[1].interval == 128, "fixed list in force");
  endfunction

  function automatic ct_prediction send(int port, byte_q_t f, bit error = 0);
    ct_prediction p;
    p = sb.rx_frame(port, f, error, now, now + 100);
    tick();
    return p;
  endfunction

  // every copy of a prediction, in port order
  function automatic void expect_copies(ct_prediction p, port_mask_t ports,
                                        byte_q_t bytes[NUM_PORTS], string what);
    port_mask_t seen;
    seen = '0;
    check(!p.dropped(), {what, ": passes"});
    foreach (p.copies[i]) begin
      int q;
      q       = p.copies[i].out_port;
      seen[q] = 1'b1;
      check(ct_frame::equal(p.copies[i].bytes, bytes[q]), $sformatf(
            "%s: port %0d bytes %s, expected %s",
            what,
            q,
            ct_frame::hex(
                p.copies[i].bytes
            ),
            ct_frame::hex(
                bytes[q]
            )
            ));
    end
    check(seen == ports, $sformatf("%s: ports %08b, expected %08b", what, seen, ports));
  endfunction

  // deliver every predicted copy so the scoreboard queues drain
  function automatic void deliver(ct_prediction p);
    foreach (p.copies[i]) begin
      check(sb.tx_frame(p.copies[i].out_port, p.copies[i].preempt, p.copies[i].bytes, now),
            $sformatf("deliver frame %0d to port %0d", p.frame_id, p.copies[i].out_port));
    end
  endfunction

  function automatic void expect_counter(int port, port_cnt_e idx, longint value);
    longint lo;
    longint hi;
    model.counter_range(port, idx, lo, hi);
    check(lo == value && hi == value, $sformatf(
          "port %0d %s = %0d..%0d, expected %0d", port, idx.name(), lo, hi, value));
  endfunction

  initial begin
    ct_prediction p;
    byte_q_t f;
    byte_q_t body;
    byte_q_t exp[NUM_PORTS];
    byte_q_t frames[$];
    longint unsigned stamps[$];
    ct_pcap_writer writer;
    stream_cfg_t scfg;
    sid_key_t ip_key;
    tbl_data_t data;
    int n;
    byte_q_t none;

    model    = new();
    sb       = new(model);
    now      = 1_000_000;
    failures = 0;
    checks   = 0;
    body     = ct_frame::payload(46, 1);

    // registers after reset
    rd(REG_ID, 32'h4354_0100);
    rd(REG_STATUS, 32'h0000_0000);
    rd(REG_STATUS, 32'h0000_0001);
    rd(REG_STATUS, 32'h0000_0000, 0);
    rd(REG_IRQ_ENABLE, 32'h0);
    wr(REG_IRQ_ENABLE, 32'hffff_ffff);
    rd(REG_IRQ_ENABLE, 32'h0000_000f);
    rd(REG_PORT_BASE + REG_PORT_PRIO_MAP, 32'h00FA_C688);
    rd(REG_PORT_BASE + REG_PORT_VLAN, 32'h0002_0001);
    rd(REG_PORT_BASE + 2 * REG_PORT_STRIDE + REG_PORT_SPEED, 32'd1);
    rd(REG_MAX_FRAME_LEN, 32'd1522);
    rd(REG_ID, 32'h4354_0101, 0);
    wr(REG_ID, 32'h0, 1);
    wr(16'h0002, 32'h0, 1);
    wr(16'h0ffc, 32'h0, 1);
    check(!model.apb_write(REG_ID, 32'h0, 4'hF, now, 0), "write to ID without pslverr is caught");
    model.errors.delete();

    // reset fragments
    for (int port = 0; port < NUM_PORTS; port++) model.rx_abort(port, 8);

    // flooding of an unknown unicast address, untagged in and out
    f = ct_frame::eth(MacUnknown, MacA, 16'h88b5, body);
    p = send(0, f);
    foreach (exp[q]) exp[q] = f;
    expect_copies(p, 8'hfe, exp, "flood");
    check(p.copies[0].tc == 0 && !p.copies[0].preempt, "flood class 0 express");
    deliver(p);

    // learning, then unicast to the learned port
    tick();
    f = ct_frame::eth(MacA, MacB, 16'h88b5, body);
    p = send(3, f);
    exp[0] = f;
    expect_copies(p, 8'h01, exp, "unicast to learned port 0");
    deliver(p);

    // a lookup that races the learn may still flood: optional copies
    f = ct_frame::eth(MacC, MacD, 16'h88b5, body);
    p = sb.rx_frame(5, f, 0, now, now + 100);
    f = ct_frame::eth(MacD, MacC, 16'h88b5, body);
    p = sb.rx_frame(6, f, 0, now + 150, now + 250);
    check(p.copies.size() == 7 && p.dest[5], "racing lookup sees learned port");
    n = 0;
    foreach (p.copies[i]) n += int'(p.copies[i].optional);
    check(n == 6, $sformatf("racing lookup: %0d optional copies, expected 6", n));
    tick();

    // drain the racing pair: the flood of MacC goes everywhere, the race resolves to unicast
    f = ct_frame::eth(MacC, MacD, 16'h88b5, body);
    for (int q = 0; q < NUM_PORTS; q++) if (q != 5) check(sb.tx_frame(q, 0, f, now), "drain flood");
    f = ct_frame::eth(MacD, MacC, 16'h88b5, body);
    check(sb.tx_frame(5, 0, f, now), "race resolved unicast");
    check(sb.outstanding() == 6, "optional copies still queued");

    // vlan 10: ports 0 to 3 and 5, port 0 untagged
    vlan_write(VidA, 8'h2f, 8'h01);
    rd(REG_TBL_DATA, 32'h0000_012f);
    table_cmd(TBL_VLAN, TOP_READ, int'(VidA), '0, TST_OK, 16'(VidA), 1);
    rd(REG_TBL_DATA, 32'h0000_0000);
    table_cmd(TBL_VLAN, TOP_READ, int'(VidA), '0, TST_OK, 16'(VidA));
    rd(REG_TBL_DATA, 32'h0000_012f);
    table_cmd(TBL_VLAN, TOP_READ, 4096, '0, TST_BAD_INDEX, 0);

    // port 2: pvid 10, default pcp 3; port 4: vlan filter on
    wr(REG_PORT_BASE + 2 * REG_PORT_STRIDE + REG_PORT_VLAN, 32'h0002_300a);
    wr(REG_PORT_BASE + 4 * REG_PORT_STRIDE + REG_PORT_VLAN, 32'h0003_0001);
    rd(REG_PORT_BASE + 2 * REG_PORT_STRIDE + REG_OPER_OFFSET + REG_PORT_VLAN, 32'h0002_0001);

    // staged, not yet in force: tagged vlan 10 frame floods under vlan 10 of the old view
    f = ct_frame::add_vlan(ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd5,
                           1'b0, VidA);
    p = send(1, f);
    check(p.reason == DROP_NO_DEST, "vlan 10 empty before commit");

    commit();
    rd(REG_PORT_BASE + 2 * REG_PORT_STRIDE + REG_OPER_OFFSET + REG_PORT_VLAN, 32'h0002_300a);
    rd(REG_COMMIT_COUNT, 32'd1);
    table_cmd(TBL_VLAN, TOP_READ, int'(VidA), '0, TST_OK, 16'(VidA), 1);
    rd(REG_TBL_DATA, 32'h0000_012f);

    // tagged in: removed on the untagged port, kept elsewhere, class from pcp 5
    p = send(1, f);
    exp[0] = ct_frame::eth(MacUnknown, MacA, 16'h88b5, body);
    exp[2] = f;
    exp[3] = f;
    exp[5] = f;
    expect_copies(p, 8'h2d, exp, "vlan 10 tagged");
    check(p.copies[1].tc == 5, "class from pcp 5");
    deliver(p);

    // untagged in on port 2: pvid 10 and pcp 3 inserted with tpid 0x8100
    f = ct_frame::eth(MacUnknown, MacA, 16'h88b5, body);
    p = send(2, f);
    exp[0] = f;
    exp[1] = ct_frame::add_vlan(f, ETH_TPID_CTAG, 3'd3, 1'b0, VidA);
    exp[3] = exp[1];
    exp[5] = exp[1];
    expect_copies(p, 8'h2b, exp, "tag insert");
    deliver(p);

    // priority tag with an s-tag tpid: vid filled in place, tpid and dei kept
    f = ct_frame::add_vlan(ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), ETH_TPID_STAG, 3'd6,
                           1'b1, 12'd0);
    p = send(2, f);
    exp[0] = ct_frame::eth(MacUnknown, MacA, 16'h88b5, body);
    exp[1] = ct_frame::add_vlan(exp[0], ETH_TPID_STAG, 3'd6, 1'b1, VidA);
    exp[3] = exp[1];
    exp[5] = exp[1];
    expect_copies(p, 8'h2b, exp, "priority tag");
    deliver(p);

    // double tag: outer removed on port 0, inner kept everywhere
    f = ct_frame::add_vlan(
        ct_frame::add_vlan(
            ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd1, 1'b0, 12'd77
        ),
        ETH_TPID_STAG,
        3'd2,
        1'b0,
        VidA
    );
    p = send(3, f);
    exp[0] = ct_frame::add_vlan(ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), ETH_TPID_CTAG,
                                3'd1, 1'b0, 12'd77);
    exp[1] = f;
    exp[2] = f;
    exp[5] = f;
    expect_copies(p, 8'h27, exp, "double tag");
    deliver(p);

    // vlan filter on port 4, which is not a member of vlan 10
    f = ct_frame::add_vlan(ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd0,
                           1'b0, VidA);
    p = send(4, f);
    check(p.reason == DROP_VLAN_FILTER, "vlan filter");

    // without the filter, port 4 still forwards to vlan 10's members
    p = send(6, f);
    check(!p.dropped() && p.dest == 8'h2f, "no filter on port 6");
    foreach (p.copies[i]) void'(sb.tx_frame(p.copies[i].out_port, 0, p.copies[i].bytes, now));

    // length and error drops
    f = ct_frame::payload(13, 2);
    p = send(1, f);
    check(p.reason == DROP_LENGTH, "13 bytes too short");
    f = ct_frame::pad_to(ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), 1523);
    p = send(1, f);
    check(p.reason == DROP_LENGTH, "1523 bytes too long");
    f = ct_frame::pad_to(ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), 1522);
    p = send(1, f);
    check(!p.dropped() && p.copies.size() == 7, "1522 bytes pass");
    deliver(p);
    p = send(1, f, 1);
    check(p.reason == DROP_MAC_ERROR, "mac error");
    f = ct_frame::payload(10, 3);
    p = send(1, f, 1);
    check(p.reason == DROP_MAC_ERROR, "mac error ahead of length");

    // stream identification: ip over dest over source
    ip_key          = key(SID_METHOD_IP, MacC, VidA);
    ip_key.src_ip   = 128'(IpSrc);
    ip_key.dst_ip   = 128'(IpDst);
    ip_key.dscp     = 6'd46;
    ip_key.protocol = 8'd17;
    ip_key.src_port = 16'd1000;
    ip_key.dst_port = 16'd2000;
    sid_insert(ip_key, 10'd7, 3);
    sid_insert(key(SID_METHOD_DEST, MacC, VidA), 10'd5, 600);
    sid_insert(key(SID_METHOD_SOURCE, MacB, VidA), 10'd6, 1100);
    table_cmd(TBL_SID, TOP_INSERT, 0, {137'd0, 10'd9, key(SID_METHOD_SOURCE, MacB, VidA)}, TST_OK,
              1100);
    sid_insert(key(SID_METHOD_SOURCE, MacB, VidA), 10'd6, 1100);
    table_cmd(TBL_SID, TOP_READ, 600, '0, TST_OK, 600);
    rd(REG_TBL_DATA + 16'(4 * 15), 32'h8000_0000);
    table_cmd(TBL_SID, TOP_READ, 7, '0, TST_OK, 7);
    rd(REG_TBL_DATA + 16'(4 * 15), 32'h0000_0000);
    table_cmd(TBL_SID, TOP_READ, 2056, '0, TST_BAD_INDEX, 0);
    data = '0;
    data[$bits(sid_entry_t)-1:0] =
        sid_entry_t'{stream: 10'd6, key: key(SID_METHOD_SOURCE, MacB, VidA)};
    for (int i = 0; i < TBL_WORDS; i++) wr(REG_TBL_DATA + 16'(4 * i), data[32*i+:32]);
    wr(REG_TBL_CMD, {1'b1, 23'd0, 1'b0, 3'(TOP_INSERT), 4'(TBL_SID)});
    rd(REG_TBL_STATUS, {16'd1101, 12'd0, TST_OK, 1'b0}, 0);
    sid_insert(key(SID_METHOD_SOURCE, MacB, VidA), 10'd6, 1100);
    scfg            = '0;
    scfg.rewrite_en = 1'b1;
    scfg.rw_da      = MacRw;
    scfg.rw_vid     = VidRw;
    scfg.rw_pcp     = 3'd6;
    stream_write(10'd5, scfg);
    scfg            = '0;
    scfg.rtag_ports = 8'h08;
    stream_write(10'd6, scfg);
    scfg         = '0;
    scfg.max_sdu = 12'd100;
    stream_write(10'd7, scfg);

    // locked while armed
    wr(REG_COMMIT_TIME_LO, 32'(now + 100_000));
    wr(REG_COMMIT_TIME_HI, 32'((now + 100_000) >> 32));
    wr(REG_COMMIT_CTRL, 1);
    wr(REG_COMMIT_CTRL, 1, 1);
    wr(REG_PORT_BASE + REG_PORT_PREEMPT, 32'hff, 1);
    table_cmd(TBL_VLAN, TOP_WRITE, 30, '0, TST_LOCKED, 16'd30);
    wr(REG_COMMIT_CTRL, 2);
    rd(REG_COMMIT_STATUS, 32'h0);

    // a past time without a cycle fails the arm, which reads armed until it settles
    wr(REG_COMMIT_TIME_LO, 32'd100);
    wr(REG_COMMIT_TIME_HI, 32'd0);
    wr(REG_COMMIT_CYCLE, 32'd0);
    wr(REG_COMMIT_CTRL, 1);
    rd(REG_COMMIT_STATUS, 32'h0000_0001);
    settle();
    rd(REG_COMMIT_STATUS, 32'h0000_0008);
    rd(REG_COMMIT_STATUS, 32'h0000_0001, 0);
    rd(REG_IRQ_STATUS, 32'h0000_000a);
    wr(REG_IRQ_STATUS, 32'h0000_0002);

    // past commit time rolls to the next cycle boundary
    wr(REG_COMMIT_TIME_LO, 32'd100);
    wr(REG_COMMIT_TIME_HI, 32'd0);
    wr(REG_COMMIT_CYCLE, 32'd1000);
    wr(REG_COMMIT_CTRL, 1);
    begin
      longint armed_at;
      armed_at = now;
      settle();
      rd(REG_COMMIT_EFF_LO,
         32'(((armed_at + longint'(COMMIT_LEAD_NS) - 100 + 999) / 1000) * 1000 + 100));
    end
    now = longint'(model.effective);
    model.advance_time(now);
    rd(REG_COMMIT_STATUS, 32'h0000_0004);
    wr(REG_IRQ_STATUS, 32'h0000_0009);
    tick();
    table_cmd(TBL_SID, TOP_LOOKUP, 0, {147'd0, key(SID_METHOD_DEST, MacC, VidA)}, TST_OK, 600, 1);
    rd(REG_TBL_DATA + 16'(4 * 11), {9'd0, 10'd5, 13'(key(SID_METHOD_DEST, MacC, VidA) >> 352)});
    rd(REG_TBL_DATA + 16'(4 * 15), 32'h8000_0000);

    // ip key wins: udp frame over the stream's max sdu is dropped, a short one passes
    f = ct_frame::add_vlan(
        ct_frame::eth(
            MacC,
            MacB,
            ETH_TYPE_IPV4,
            ct_frame::ipv4(
                IpSrc,
                IpDst,
                8'd17,
                6'd46,
                ct_frame::udp(
                    16'd1000, 16'd2000, ct_frame::payload(150, 4)))
        ),
        ETH_TPID_CTAG,
        3'd0,
        1'b0,
        VidA
    );
    p = send(1, f);
    check(p.stream_valid && p.stream == 7 && p.method == SID_METHOD_IP, "ip key first");
    check(p.reason == DROP_SDU, "max sdu");
    p = send(4, f);
    check(p.reason == DROP_VLAN_FILTER, "vlan filter ahead of max sdu");

    // an ip header with another version is not ip, so dest identification applies
    f[18] = 8'h55;
    p = send(1, f);
    check(p.stream == 5 && p.method == SID_METHOD_DEST, "ipv4 needs version 4");
    deliver(p);
    f = ct_frame::add_vlan(
        ct_frame::eth(
            MacC,
            MacB,
            ETH_TYPE_IPV4,
            ct_frame::ipv4(
                IpSrc,
                IpDst,
                8'd17,
                6'd46,
                ct_frame::udp(
                    16'd1000, 16'd2000, ct_frame::payload(20, 4)))
        ),
        ETH_TPID_CTAG,
        3'd0,
        1'b0,
        VidA
    );
    p = send(1, f);
    check(p.stream == 7 && !p.dropped(), "max sdu passes a short frame");
    deliver(p);

    // ip options move the ports, so the ip key misses and dest identification applies
    body = ct_frame::ipv4(
        IpSrc,
        IpDst,
        8'd17,
        6'd46,
        ct_frame::udp(
            16'd1000, 16'd2001, ct_frame::payload(20, 4)
        ),
        '{8'h01, 8'h01, 8'h01, 8'h00}
    );
    f = ct_frame::add_vlan(ct_frame::eth(MacC, MacB, ETH_TYPE_IPV4, body), ETH_TPID_CTAG, 3'd0,
                           1'b0, VidA);
    p = send(1, f);
    check(p.stream == 5 && p.method == SID_METHOD_DEST, "dest key second");

    // active destination: da, vid and pcp rewritten, forwarding by the received da
    exp[0] = ct_frame::eth(MacRw, MacB, ETH_TYPE_IPV4, body);
    exp[2] = ct_frame::add_vlan(exp[0], ETH_TPID_CTAG, 3'd6, 1'b0, VidRw);
    exp[3] = exp[2];
    exp[5] = exp[2];
    check(p.dest == 8'h2d, $sformatf("active destination forwards by received da: %08b", p.dest));
    expect_copies(p, 8'h2d, exp, "active destination");
    deliver(p);

    body = ct_frame::payload(46, 1);

    // source identification and r-tag insertion on port 3 only
    f = ct_frame::add_vlan(ct_frame::eth(MacUnknown, MacB, 16'h88b5, body), ETH_TPID_CTAG, 3'd2,
                           1'b0, VidA);
    p = send(0, f);
    check(p.stream == 6 && p.method == SID_METHOD_SOURCE, "source key last");
    exp[1] = f;
    exp[2] = f;
    exp[3] = ct_frame::add_rtag(f, 16'd0);
    exp[5] = f;
    expect_copies(p, 8'h2e, exp, "r-tag insert");
    deliver(p);

    // a received r-tag is removed where the stream has no r-tag port, kept on port 3
    f = ct_frame::add_rtag(
        ct_frame::add_vlan(
            ct_frame::eth(MacUnknown, MacB, 16'h88b5, body), ETH_TPID_CTAG, 3'd2, 1'b0, VidA
        ),
        16'h1234
    );
    p = send(0, f);
    exp[1] = ct_frame::add_vlan(ct_frame::eth(MacUnknown, MacB, 16'h88b5, body), ETH_TPID_CTAG,
                                3'd2, 1'b0, VidA);
    exp[2] = exp[1];
    exp[3] = f;
    exp[5] = exp[1];
    expect_copies(p, 8'h2e, exp, "r-tag keep and remove");
    deliver(p);

    // without a stream a received r-tag stays, also where the tag is removed
    f = ct_frame::add_rtag(
        ct_frame::add_vlan(
            ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd2, 1'b0, VidA
        ),
        16'h0042
    );
    p = send(1, f);
    check(!p.stream_valid, "no stream for MacA");
    exp[0] = ct_frame::add_rtag(ct_frame::eth(MacUnknown, MacA, 16'h88b5, body), 16'h0042);
    exp[2] = f;
    exp[3] = f;
    exp[5] = f;
    expect_copies(p, 8'h2d, exp, "r-tag kept without a stream");
    deliver(p);

    // static forwarding entries
    data = '0;
    data[$bits(fdb_entry_t)-1:0] =
        fdb_entry_t'{is_static: 1'b1, ports: 8'h08, vid: VidA, mac: MacGroup};
    table_cmd(TBL_FDB, TOP_INSERT, 0, data, TST_OK, 2050);
    data[$bits(fdb_entry_t)-1:0] =
        fdb_entry_t'{is_static: 1'b1, ports: 8'h02, vid: VidA, mac: MacD};
    table_cmd(TBL_FDB, TOP_INSERT, 0, data, TST_OK, 4100);
    f = ct_frame::add_vlan(ct_frame::eth(MacGroup, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd7, 1'b0,
                           VidA);
    p = send(1, f);
    check(p.dest == 8'h2d, "static entry not in force before commit: group floods");
    foreach (p.copies[i]) void'(sb.tx_frame(p.copies[i].out_port, 0, p.copies[i].bytes, now));
    commit();
    p = send(1, f);
    check(p.dest == 8'h08 && p.copies.size() == 1 && p.copies[0].tc == 7, "static group entry");
    deliver(p);
    f = ct_frame::add_vlan(ct_frame::eth(MacD, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd0, 1'b0,
                           VidA);
    p = send(1, f);
    check(p.reason == DROP_NO_DEST, "static entry to the ingress port only");
    table_cmd(TBL_FDB, TOP_LOOKUP, 0, data, TST_OK, 4100, 1);
    rd(REG_TBL_DATA + 16'(4 * 1), {4'h2, VidA, MacD[47:32]});
    table_cmd(TBL_FDB, TOP_DELETE, 0, data, TST_OK, 16'hffff);
    table_cmd(TBL_FDB, TOP_DELETE, 0, data, TST_NOT_FOUND, 16'hffff);

    // preemptable class and class map through the port registers
    wr(REG_PORT_BASE + 3 * REG_PORT_STRIDE + REG_PORT_PREEMPT, 32'h01);
    wr(REG_PORT_BASE + 3 * REG_PORT_STRIDE + REG_PORT_PRIO_MAP, 32'h00FA_C681);
    commit();
    f = ct_frame::add_vlan(ct_frame::eth(MacGroup, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd7, 1'b0,
                           VidA);
    p = send(1, f);
    check(p.copies[0].tc == 7 && !p.copies[0].preempt, "class 7 express");
    deliver(p);
    f = ct_frame::add_vlan(ct_frame::eth(MacGroup, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd0, 1'b0,
                           VidA);
    p = send(1, f);
    check(p.copies[0].tc == 1 && !p.copies[0].preempt, "pcp 0 mapped to class 1");
    deliver(p);
    f = ct_frame::add_vlan(ct_frame::eth(MacGroup, MacA, 16'h88b5, body), ETH_TPID_CTAG, 3'd1, 1'b0,
                           VidA);
    p = send(1, f);
    check(p.copies[0].tc == 0 && p.copies[0].preempt, "pcp 1 mapped to preemptable class 0");
    check(!sb.tx_frame(3, 0, p.copies[0].bytes, now), "wrong stream is caught");
    sb.errors.delete();

    // the scoreboard keeps order per flow and catches a stray frame
    f = ct_frame::add_vlan(
        ct_frame::eth(
            MacGroup, MacA, 16'h88b5, ct_frame::payload(46, 8)
        ),
        ETH_TPID_CTAG,
        3'd7,
        1'b0,
        VidA
    );
    p = send(1, f);
    f = ct_frame::add_vlan(
        ct_frame::eth(
            MacGroup, MacA, 16'h88b5, ct_frame::payload(46, 9)
        ),
        ETH_TPID_CTAG,
        3'd7,
        1'b0,
        VidA
    );
    void'(send(1, f));
    check(!sb.tx_frame(3, 0, f, now), "out-of-order frame in one flow is caught");
    check(!sb.tx_frame(3, 0, ct_frame::payload(60, 9), now), "stray frame is caught");
    check(sb.unexpected == 2, "two unexpected frames");
    check(sb.errors.size() == 3, "the overtaken head is reported once");
    check(sb.outstanding_certain() == 0, "the flow is resynchronized");
    sb.errors.delete();

    // the overtaken copy stays counted as enqueued, as a design that lost it would show
    model.count(3, CNT_TX_ENQUEUED, -1, -1);

    // a refused copy is accounted as queue full
    model.may_drop_ports = 8'h08;
    p = send(1, f);
    model.may_drop_ports = '0;
    check(p.copies[0].may_drop, "may-drop copy");

    // counters so far, hand counted
    check(sb.final_check() == 0, "no scoreboard errors left");
    expect_counter(0, CNT_DROP_ABORTED, 1);
    expect_counter(4, CNT_DROP_VLAN_FILTER, 2);
    expect_counter(1, CNT_DROP_LENGTH, 2);
    expect_counter(1, CNT_DROP_MAC_ERROR, 2);
    expect_counter(1, CNT_DROP_SDU, 1);
    expect_counter(1, CNT_DROP_NO_DEST, 2);
    expect_counter(3, CNT_DROP_QUEUE_FULL, 1);
    expect_counter(3, CNT_TX_PREEMPT, 0);
    rd(REG_CNT_BASE + 16'(4 * CNT_DROP_ABORTED), 32'd1);
    rd(REG_CNT_BASE + 4 * REG_CNT_STRIDE + 16'(4 * CNT_DROP_VLAN_FILTER), 32'd2);
    rd(REG_CNT_BASE + 4 * REG_CNT_STRIDE + 16'(4 * CNT_DROP_VLAN_FILTER), 32'd0, 0);
    for (int q = 0; q < NUM_PORTS; q++) begin
      longint lo;
      longint hi;
      longint sum;
      model.counter_range(q, CNT_TX_ENQUEUED, lo, hi);
      sum = model.cnt_lo[q][CNT_TX_EXPRESS] + model.cnt_lo[q][CNT_TX_PREEMPT];
      check(lo == hi && lo == sum, $sformatf("port %0d enqueued %0d equals sent %0d", q, lo, sum));
      model.counter_range(q, CNT_RX_FRAMES, lo, hi);
      sum = model.cnt_lo[q][CNT_RX_PASSED];
      for (int i = int'(CNT_DROP_ABORTED); i <= int'(CNT_DROP_SEQ_DISCARD); i++)
      sum += model.cnt_lo[q][i];
      check(lo == sum, $sformatf("port %0d frames %0d equal passed plus drops %0d", q, lo, sum));
    end

    // a frame that may find no free cell: every copy optional, counted either way
    model.may_lack_buffer = 1;
    f = ct_frame::eth(MacUnknown, MacA, 16'h88b5, body);
    p = send(7, f);
    model.may_lack_buffer = 0;
    n = 0;
    foreach (p.copies[i]) n += int'(p.copies[i].optional);
    check(n == 7 && p.copies.size() == 7, "copies of a frame that may lack a buffer are optional");
    begin
      longint lo;
      longint hi;
      model.counter_range(7, CNT_DROP_NO_BUFFER, lo, hi);
      check(lo == 0 && hi == 1, "no-buffer drop counted 0..1");
      model.counter_range(7, CNT_RX_PASSED, lo, hi);
      check(hi == lo + 1, "passed counted either way");
    end
    check(sb.tx_frame(2, 0, f, now), "one copy of it appears");
    check(sb.final_check() == 0, "the other copies may be missing");

    // aging: kept for three periods, gone after four, either in between
    wr(REG_AGE_PERIOD, 32'd10);
    wr(REG_AGE_CTRL, 32'd1);
    f = ct_frame::eth(MacUnknown, MacAged, 16'h88b5, body);
    p = sb.rx_frame(6, f, 0, now, now + 100);
    void'(sb.final_check());
    sb.errors.delete();
    f = ct_frame::eth(MacAged, MacUnknown, 16'h88b5, body);
    p = sb.rx_frame(7, f, 0, now + 25_000, now + 25_100);
    check(p.dest == 8'h40 && !p.copies[0].optional, "aging: kept after two and a half periods");
    p = sb.rx_frame(7, f, 0, now + 35_000, now + 35_100);
    n = 0;
    foreach (p.copies[i]) n += int'(p.copies[i].optional);
    check(p.dest == 8'h7f && n == 6, $sformatf(
          "aging: either way after three and a half periods (%0d)", n));
    p = sb.rx_frame(7, f, 0, now + 45_000, now + 45_100);
    n = 0;
    foreach (p.copies[i]) n += int'(p.copies[i].optional);
    check(p.dest == 8'h7f && n == 0, "aging: flooded after four and a half periods");
    void'(sb.final_check());
    sb.errors.delete();
    model.errors.delete();
    wr(REG_AGE_CTRL, 32'd0);
    now += 50_000;

    // more new addresses at once than the learn queue holds may fail
    begin
      longint lo;
      longint hi;
      longint before_hi;
      model.counter_range(5, CNT_LEARN_FAIL, lo, before_hi);
      for (int i = 0; i < 10; i++) begin
        f = ct_frame::eth(MacUnknown, 48'h02_00_00_00_b0_00 + 48'(i), 16'h88b5, body);
        p = sb.rx_frame(5, f, 0, now + 10 * i, now + 10 * i + 50);
      end
      model.counter_range(5, CNT_LEARN_FAIL, lo, hi);
      check(lo == 0 && hi == before_hi + 6, $sformatf("learn burst: fail 0..%0d", hi));
      f = ct_frame::eth(48'h02_00_00_00_b0_09, MacUnknown, 16'h88b5, body);
      p = sb.rx_frame(6, f, 0, now + 5000, now + 5100);
      n = 0;
      foreach (p.copies[i]) n += int'(p.copies[i].optional);
      check(p.dest == 8'hbf && n == 6, "a learn that may have failed leaves flooding open");
      void'(sb.final_check());
      sb.errors.delete();
      now += 10_000;
    end

    // a first beat in the flip cycle binds the old version, one cycle later the new one
    begin
      logic [63:0] at;
      wr(REG_PORT_BASE + 6 * REG_PORT_STRIDE + REG_PORT_VLAN, 32'h0002_0028);
      at = 64'(now + 2 * COMMIT_LEAD_NS);
      wr(REG_COMMIT_TIME_LO, at[31:0]);
      wr(REG_COMMIT_TIME_HI, at[63:32]);
      wr(REG_COMMIT_CYCLE, 0);
      wr(REG_COMMIT_CTRL, 1);
      // block time advances by 3 ns a cycle here, so the flip cycle reads at + 1
      for (longint t = now; t < longint'(at) + 10; t += 3) model.advance_time(t);
      f = ct_frame::eth(MacUnknown, MacA, 16'h88b5, body);
      p = sb.rx_frame(6, f, 0, longint'(at) + 1, longint'(at) + 100);
      check(p.vid == 12'd1, $sformatf("flip cycle binds the old pvid (%0d)", p.vid));
      p = sb.rx_frame(6, f, 0, longint'(at) + 4, longint'(at) + 100);
      check(p.vid == 12'd40, $sformatf("next cycle binds the new pvid (%0d)", p.vid));
      now = longint'(at) + 10;
      rd(REG_COMMIT_STATUS, 32'h0000_0004);
      wr(REG_IRQ_STATUS, 32'h0000_000f);
      void'(sb.final_check());
      sb.errors.delete();
    end

    // header parser
    f = ct_frame::add_rtag(
        ct_frame::add_vlan(
            ct_frame::eth(
                MacC,
                MacB,
                ETH_TYPE_IPV6,
                ct_frame::ipv6(
                    {
                      64'h2001_0db8_0000_0000, 64'h1
                    },
                    128'h2,
                    8'd6,
                    6'd34,
                    ct_frame::tcp(
                        16'd80, 16'd443, body))
            ),
            ETH_TPID_CTAG,
            3'd4,
            1'b1,
            12'd99
        ),
        16'hbeef
    );
    begin
      ct_hdr_t h;
      h = ct_frame::parse(f);
      check(h.tags == 1 && h.vid[0] == 99 && h.pcp[0] == 4 && h.dei[0], "parse tag");
      check(h.rtag && h.rtag_seq == 16'hbeef && h.type_offset == 22, "parse r-tag");
      check(h.ip_valid && h.ipv6 && h.dscp == 34 && h.protocol == 6, "parse ipv6");
      check(h.src_ip == {64'h2001_0db8_0000_0000, 64'h1} && h.dst_ip == 128'h2,
            "parse ipv6 addresses");
      check(h.l4_valid && h.src_port == 80 && h.dst_port == 443, "parse tcp ports");
    end
    f = ct_frame::eth(
        MacC,
        MacB,
        ETH_TYPE_IPV4,
        ct_frame::ipv4(
            IpSrc, IpDst, 8'd17, 6'd10, ct_frame::udp(16'd5, 16'd6, body), none, 13'd8)
    );
    begin
      ct_hdr_t h;
      h = ct_frame::parse(f);
      check(h.ip_valid && !h.l4_valid && h.src_ip == 128'(IpSrc), "fragment has no ports");
      check(ct_frame::checksum(f, 14, 20) == 16'h0000, "ipv4 header checksum");
    end

    // pcap round trip
    writer = new();
    check(writer.open("ct_model_selftest.pcap"), "pcap open");
    writer.write(f, 64'd1_500_000_123);
    f = ct_frame::payload(61, 5);
    writer.write(f, 64'd2_000_000_000);
    writer.close();
    n = ct_pcap::read("ct_model_selftest.pcap", frames, stamps);
    check(n == 2 && stamps[0] == 1_500_000_123, "pcap read back");
    if (n == 2) begin
      body = frames[1];
      check(ct_frame::equal(body, f), "pcap frame bytes");
    end

    commit_refusals();

    sb.report();
    $display("model selftest: %0d checks, %0d failures", checks, failures + model.error_count());
    if (failures + model.error_count() == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
