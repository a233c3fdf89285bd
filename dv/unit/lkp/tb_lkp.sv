`timescale 1ns / 1ps

module tb_lkp;
  import ct_pkg::*;

  localparam int unsigned SID_KEY_W = $bits(sid_key_t);
  localparam int unsigned FDB_KEY_W = 60;
  localparam int unsigned CMD_TIMEOUT = 20000;
  localparam int unsigned SYNC_TIMEOUT = 100000;
  localparam int unsigned IDLE_LATENCY = 8;

  // hash seeds of the ways, as specified
  localparam logic [31:0] SID_SEED[SID_WAYS] = '{
      32'h1f83_d9ab,
      32'h3c6e_f372,
      32'hbb67_ae85,
      32'h6a09_e667
  };
  localparam logic [31:0] FDB_SEED[FDB_WAYS] = '{
      32'h9b05_688c,
      32'h510e_527f,
      32'ha54f_f53a,
      32'h3c6e_f372
  };

  logic clk;
  logic rst_n;
  time_t now;
  logic ver;
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  glob_cfg_t glob_cfg;
  logic [NUM_PORTS-1:0] lkp_valid;
  lkp_req_t [NUM_PORTS-1:0] lkp;
  logic [NUM_PORTS-1:0] lkp_ready;
  logic [NUM_PORTS-1:0] cls_valid;
  class_t cls;
  logic gate_query_valid;
  gate_t gate_query_gate;
  time_t gate_query_time;
  gate_state_t gate_state;
  logic learn_valid;
  learn_req_t learn;
  logic [NUM_PORTS-1:0] learn_fail;
  logic tbl_req_valid;
  tbl_req_t tbl_req;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  tbl_rsp_t tbl_rsp;
  logic sync_req;
  logic sync_done;
  logic init_done;

  ct_classify u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .now_i             (now),
      .ver_i             (ver),
      .port_cfg_i        (port_cfg),
      .glob_cfg_i        (glob_cfg),
      .lkp_valid_i       (lkp_valid),
      .lkp_i             (lkp),
      .lkp_ready_o       (lkp_ready),
      .cls_valid_o       (cls_valid),
      .cls_o             (cls),
      .gate_query_valid_o(gate_query_valid),
      .gate_query_gate_o (gate_query_gate),
      .gate_query_time_o (gate_query_time),
      .gate_state_i      (gate_state),
      .learn_valid_i     (learn_valid),
      .learn_i           (learn),
      .learn_fail_o      (learn_fail),
      .tbl_req_valid_i   (tbl_req_valid),
      .tbl_req_i         (tbl_req),
      .tbl_req_ready_o   (tbl_req_ready),
      .tbl_rsp_valid_o   (tbl_rsp_valid),
      .tbl_rsp_o         (tbl_rsp),
      .sync_req_i        (sync_req),
      .sync_done_o       (sync_done),
      .init_done_o       (init_done)
  );

  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned now_step = 3;

  longint now_jump = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + time_t'(now_step) + time_t'(now_jump);
    now_jump = 0;
  end

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL too many errors");
      $finish;
    end
  endtask

  // reference hash, written from its definition: row = XOR of the matrix rows selected by
  // the key bits, matrix row i = low bits of the (i+1)-th xorshift32 state from the seed
  function automatic int unsigned ref_hash(input logic [511:0] key, input int unsigned key_w,
                                           input int unsigned hash_w, input logic [31:0] seed);
    logic [31:0] state;
    logic [31:0] hash;
    state = seed;
    hash  = '0;
    for (int unsigned i = 0; i < key_w; i++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      if (key[i]) hash = hash ^ state;
    end
    return hash & ((32'd1 << hash_w) - 1);
  endfunction

  function automatic int unsigned sid_slot(input sid_key_t key, input int unsigned way);
    return way * SID_ROWS + ref_hash(512'(key), SID_KEY_W, SID_ROW_W, SID_SEED[way]);
  endfunction

  function automatic int unsigned fdb_slot(input mac_t mac, input vid_t vid,
                                           input int unsigned way);
    return way * FDB_ROWS + ref_hash(512'({vid, mac}), FDB_KEY_W, FDB_ROW_W, FDB_SEED[way]);
  endfunction

  // table model: per bank contents, admin bank = !ver
  typedef struct packed {
    logic [1:0] valid;
    logic [1:0][STREAM_W-1:0] result;
  } sid_model_t;

  typedef struct packed {
    logic [1:0] valid;
    logic is_static;
    port_t port;
    logic [1:0][NUM_PORTS-1:0] ports;
  } fdb_model_t;

  sid_model_t sid_model[string];
  fdb_model_t fdb_model[string];
  vlan_entry_t vlan_model[2][NUM_VLANS];
  stream_cfg_t scfg_model[2][NUM_STREAMS];

  function automatic string sid_name(input sid_key_t key);
    return $sformatf("%h", key);
  endfunction

  function automatic string fdb_name(input mac_t mac, input vid_t vid);
    return $sformatf("%h_%h", vid, mac);
  endfunction

  task automatic model_clear();
    sid_model.delete();
    fdb_model.delete();
    for (int bank = 0; bank < 2; bank++) begin
      for (int vid = 0; vid < NUM_VLANS; vid++) vlan_model[bank][vid] = '0;
      vlan_model[bank][1] = '{untagged: '1, member: '1};
      for (int stream = 0; stream < NUM_STREAMS; stream++) scfg_model[bank][stream] = '0;
    end
  endtask

  function automatic logic sid_lookup(input sid_key_t key, input logic bank,
                                      output stream_t stream);
    string name = sid_name(key);
    stream = '0;
    if (!sid_model.exists(name)) return 1'b0;
    if (!sid_model[name].valid[bank]) return 1'b0;
    stream = sid_model[name].result[bank];
    return 1'b1;
  endfunction

  function automatic logic fdb_lookup(input mac_t mac, input vid_t vid, input logic bank,
                                      output port_mask_t ports);
    string name = fdb_name(mac, vid);
    ports = '0;
    if (!fdb_model.exists(name)) return 1'b0;
    if (!fdb_model[name].valid[bank]) return 1'b0;
    ports = fdb_model[name].is_static ? fdb_model[name].ports[bank]
                                      : port_mask_t'(1) << fdb_model[name].port;
    return 1'b1;
  endfunction

  // gate answer used by the responder and by the prediction
  function automatic gate_state_t gate_answer(input gate_t gate, input time_t first_time);
    gate_state_t state;
    state.open = ^{gate[3:0], first_time[7:0]};
    state.ipv_valid = ^{gate[7:4], first_time[15:8]};
    state.ipv = gate[2:0] ^ first_time[18:16];
    return state;
  endfunction

  function automatic sid_key_t dest_key(input mac_t mac, input vid_t vid);
    sid_key_t key = '0;
    key.method = SID_METHOD_DEST;
    key.mac = mac;
    key.vid = vid;
    return key;
  endfunction

  function automatic sid_key_t source_key(input mac_t mac, input vid_t vid);
    sid_key_t key = '0;
    key.method = SID_METHOD_SOURCE;
    key.mac = mac;
    key.vid = vid;
    return key;
  endfunction

  function automatic vid_t class_vid(input port_t port, input lkp_req_t req);
    return req.vid;
  endfunction

  function automatic sid_key_t ip_key(input port_t port, input lkp_req_t req);
    sid_key_t key = '0;
    key.method = SID_METHOD_IP;
    key.mac = req.da;
    key.vid = class_vid(port, req);
    key.ipv6 = req.ipv6;
    key.src_ip = req.src_ip;
    key.dst_ip = req.dst_ip;
    key.dscp = req.dscp;
    key.protocol = req.protocol;
    if (req.l4_valid) begin
      key.src_port = req.src_port;
      key.dst_port = req.dst_port;
    end
    return key;
  endfunction

  // expected classification of a frame (req carries the L2 and the IP fields)
  function automatic class_t predict(input port_t port, input lkp_req_t req);
    class_t expect_cls;
    stream_t stream;
    vid_t vid;
    gate_state_t state;
    logic bank;
    bank = req.ver;
    vid = class_vid(port, req);
    expect_cls = '0;
    expect_cls.vid = vid;
    expect_cls.pcp = req.pcp;
    expect_cls.dei = req.dei;
    if (req.ip_valid && sid_lookup(ip_key(port, req), bank, stream)) begin
      expect_cls.stream_valid = 1'b1;
      expect_cls.stream = stream;
      expect_cls.method = SID_METHOD_IP;
    end else if (sid_lookup(dest_key(req.da, vid), bank, stream)) begin
      expect_cls.stream_valid = 1'b1;
      expect_cls.stream = stream;
      expect_cls.method = SID_METHOD_DEST;
    end else if (sid_lookup(source_key(req.sa, vid), bank, stream)) begin
      expect_cls.stream_valid = 1'b1;
      expect_cls.stream = stream;
      expect_cls.method = SID_METHOD_SOURCE;
    end
    if (expect_cls.stream_valid) expect_cls.scfg = scfg_model[bank][expect_cls.stream];
    expect_cls.gate_open = 1'b1;
    if (expect_cls.stream_valid && expect_cls.scfg.gate_en) begin
      state = gate_answer(expect_cls.scfg.gate, req.first_time);
      expect_cls.gate_open = state.open;
      expect_cls.ipv_valid = state.ipv_valid;
      expect_cls.ipv = state.ipv;
    end
    expect_cls.da_hit = fdb_lookup(req.da, vid, bank, expect_cls.da_ports);
    expect_cls.sa_hit = fdb_lookup(req.sa, vid, bank, expect_cls.sa_ports);
    expect_cls.vlan   = vlan_model[bank][vid];
    return expect_cls;
  endfunction

  // stream gate responder: answers exactly GATE_LAT cycles after the query, noise otherwise
  logic gq_valid_q;
  gate_t gq_gate_q;
  time_t gq_time_q;
  int unsigned gate_queries = 0;

  always @(posedge clk) begin
    gq_valid_q <= gate_query_valid;
    gq_gate_q  <= gate_query_gate;
    gq_time_q  <= gate_query_time;
    if (gq_valid_q) begin
      gate_state   <= gate_answer(gq_gate_q, gq_time_q);
      gate_queries <= gate_queries + 1;
    end else begin
      gate_state <= gate_state_t'($urandom);
    end
  end

  // lookup drivers, one per port, and the result checker
  lkp_req_t frame_q[NUM_PORTS][$];
  class_t expect_q[NUM_PORTS][$];
  longint unsigned accept_q[NUM_PORTS][$];
  logic [NUM_PORTS-1:0] sending_ip;
  int unsigned gap_max = 0;
  int unsigned gap_left[NUM_PORTS];
  int unsigned results = 0;
  int unsigned latency_min = '1;
  int unsigned latency_max = 0;
  int unsigned stream_hits[3];

  function automatic lkp_req_t as_request(input lkp_req_t frame, input logic ip);
    lkp_req_t req = frame;
    req.kind = ip ? LKP_IP : LKP_L2;
    if (ip) begin
      // the IP request needs only its own fields, so the others carry noise
      req.da = mac_t'({$urandom, $urandom});
      req.sa = mac_t'({$urandom, $urandom});
      req.vid = vid_t'($urandom);
      req.pcp = pcp_t'($urandom);
      req.dei = 1'($urandom);
      req.first_time = time_t'({$urandom, $urandom});
      if (!req.l4_valid) begin
        req.src_port = 16'($urandom);
        req.dst_port = 16'($urandom);
      end
    end else begin
      req.src_ip = ip_addr_t'({$urandom, $urandom, $urandom, $urandom});
      req.dscp   = 6'($urandom);
    end
    return req;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lkp_valid <= '0;
      sending_ip = '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic free;
        free = !lkp_valid[port];
        if (lkp_valid[port] && lkp_ready[port]) begin
          free = 1'b1;
          if (sending_ip[port]) begin
            accept_q[port].push_back(cycle);
            void'(frame_q[port].pop_front());
          end
          sending_ip[port] = !sending_ip[port];
          gap_left[port]   = (gap_max == 0) ? 0 : $urandom_range(gap_max);
        end
        if (free) begin
          if (gap_left[port] != 0) begin
            gap_left[port]--;
            lkp_valid[port] <= 1'b0;
          end else if (frame_q[port].size() != 0) begin
            lkp_valid[port] <= 1'b1;
            lkp[port] <= as_request(frame_q[port][0], sending_ip[port]);
          end else begin
            lkp_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (cls_valid[port]) begin
          if (expect_q[port].size() == 0) begin
            fail($sformatf("port %0d: result without a request", port));
          end else begin
            class_t expect_cls;
            longint unsigned latency;
            expect_cls = expect_q[port].pop_front();
            latency = cycle - accept_q[port].pop_front();
            if (latency < latency_min) latency_min = int'(latency);
            if (latency > latency_max) latency_max = int'(latency);
            results++;
            if (expect_cls.stream_valid) stream_hits[expect_cls.method]++;
            if (cls !== expect_cls) begin
              fail($sformatf("port %0d: class\n  got    %p\n  expect %p", port, cls, expect_cls));
            end
          end
        end
      end
    end
  end

  // relocations of the stream table, seen from its engine
  int unsigned relocations = 0;
  always @(posedge clk) begin
    if (u_dut.u_sid_table.place_d && !u_dut.u_sid_table.place_q) relocations++;
  end

  // deadline order: a 1G port is never served while a 10G port requests
  int unsigned gate_expected = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slow = 0; slow < NUM_PORTS; slow++) begin
        for (int quick = 0; quick < NUM_PORTS; quick++) begin
          if (lkp_ready[slow] && (port_cfg[slow].speed != SPEED_10G) && lkp_valid[quick]
              && (port_cfg[quick].speed == SPEED_10G)) begin
            fail($sformatf("port %0d served ahead of 10G port %0d", slow, quick));
          end
        end
      end
    end
  end

  // every gated frame made exactly one query since the last reset
  int unsigned gate_total = 0;
  task automatic check_gates();
    if (gate_queries != gate_expected) begin
      fail($sformatf("%0d gate queries, %0d gated frames", gate_queries, gate_expected));
    end
    gate_total += gate_queries;
    gate_queries  = 0;
    gate_expected = 0;
  endtask

  task automatic send_frame(input port_t port, input lkp_req_t frame);
    class_t expect_cls = predict(port, frame);
    frame_q[port].push_back(frame);
    expect_q[port].push_back(expect_cls);
    if (expect_cls.stream_valid && expect_cls.scfg.gate_en) gate_expected++;
  endtask

  task automatic wait_drained();
    int unsigned guard = 0;
    forever begin
      logic empty = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if ((frame_q[port].size() != 0) || (expect_q[port].size() != 0)) empty = 1'b0;
      end
      if (empty) break;
      @(posedge clk);
      guard++;
      if (guard > 200000) begin
        fail("lookups did not drain");
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // table commands
  int unsigned cmd_latency_max = 0;
  // raised by tests that wait on a sweep under load
  int unsigned cmd_timeout = CMD_TIMEOUT;
  int unsigned sync_timeout = SYNC_TIMEOUT;

  task automatic command(input tbl_id_e tbl, input tbl_op_e op, input logic view,
                         input int unsigned index, input tbl_data_t data, output tbl_rsp_t rsp);
    int unsigned waited = 0;
    tbl_req_valid <= 1'b1;
    tbl_req <= '{tbl: tbl, op: op, view: view, index: TBL_INDEX_W'(index), data: data};
    do begin
      @(posedge clk);
      waited++;
    end while (!tbl_req_ready);
    tbl_req_valid <= 1'b0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > cmd_timeout) begin
        fail($sformatf("command %s %s got no response", tbl.name(), op.name()));
        rsp = '0;
        return;
      end
    end while (!tbl_rsp_valid);
    rsp = tbl_rsp;
    if (waited > cmd_latency_max) cmd_latency_max = waited;
  endtask

  function automatic tbl_data_t sid_data(input sid_key_t key, input stream_t stream);
    tbl_data_t data = '0;
    data[$bits(sid_entry_t)-1:0] = {stream, key};
    return data;
  endfunction

  function automatic tbl_data_t fdb_data(input mac_t mac, input vid_t vid, input port_mask_t ports);
    tbl_data_t  data = '0;
    fdb_entry_t entry;
    entry = '{is_static: 1'b1, ports: ports, vid: vid, mac: mac};
    data[$bits(fdb_entry_t)-1:0] = entry;
    return data;
  endfunction

  function automatic logic is_sid_candidate(input sid_key_t key, input int unsigned index);
    for (int unsigned way = 0; way < SID_WAYS; way++) begin
      if (sid_slot(key, way) == index) return 1'b1;
    end
    return (index >= SID_ENTRIES) && (index < SID_ENTRIES + SID_STASH);
  endfunction

  // insert into the admin view and update the model; returns the status
  task automatic sid_insert(input sid_key_t key, input stream_t stream, output tbl_status_e status,
                            output int unsigned index);
    tbl_rsp_t rsp;
    string name = sid_name(key);
    command(TBL_SID, TOP_INSERT, 1'b0, 0, sid_data(key, stream), rsp);
    status = rsp.status;
    index  = rsp.index;
    if (rsp.status == TST_OK) begin
      if (!sid_model.exists(name)) sid_model[name] = '0;
      sid_model[name].valid[!ver]  = 1'b1;
      sid_model[name].result[!ver] = stream;
      // a relocation may have moved another key, so only check the new key's own slot
      if (!is_sid_candidate(key, index)) begin
        fail($sformatf("SID insert placed key in slot %0d, not a candidate", index));
      end
    end
  endtask

  task automatic sid_check(input sid_key_t key, input logic view);
    tbl_rsp_t rsp;
    tbl_rsp_t read_rsp;
    string name = sid_name(key);
    logic bank = view ? ver : !ver;
    logic expect_valid = sid_model.exists(name) && sid_model[name].valid[bank];
    command(TBL_SID, TOP_LOOKUP, view, 0, sid_data(key, '0), rsp);
    if (!expect_valid) begin
      if (rsp.status != TST_NOT_FOUND)
        fail($sformatf("SID lookup: expected NOT_FOUND, got %s", rsp.status.name()));
      return;
    end
    if (rsp.status != TST_OK) begin
      fail($sformatf("SID lookup view %0d: status %s", view, rsp.status.name()));
      return;
    end
    if ((rsp.data[$bits(
            sid_entry_t
        )-1:0] != {sid_model[name].result[bank], key}) || !rsp.data[TBL_DATA_W-1]) begin
      fail("SID lookup: wrong entry data");
    end
    if (!is_sid_candidate(key, rsp.index)) fail("SID lookup: slot is not a candidate");
    command(TBL_SID, TOP_READ, view, rsp.index, '0, read_rsp);
    if ((read_rsp.status != TST_OK) || (read_rsp.data != rsp.data)) begin
      fail($sformatf("SID read of slot %0d differs from lookup", rsp.index));
    end
  endtask

  task automatic flip();
    @(posedge clk);
    ver <= !ver;
    @(posedge clk);
  endtask

  int unsigned sync_cycles_max = 0;

  // sync copies the operational bank into the admin bank
  task automatic sync();
    int unsigned guard = 0;
    logic oper = ver;
    sync_req <= 1'b1;
    @(posedge clk);
    sync_req <= 1'b0;
    do begin
      @(posedge clk);
      guard++;
    end while (!sync_done && (guard < sync_timeout));
    if (!sync_done) fail("sync did not finish");
    if (guard > sync_cycles_max) sync_cycles_max = guard;
    foreach (sid_model[name]) begin
      sid_model[name].valid[!oper]  = sid_model[name].valid[oper];
      sid_model[name].result[!oper] = sid_model[name].result[oper];
    end
    foreach (fdb_model[name]) begin
      fdb_model[name].valid[!oper] = fdb_model[name].valid[oper];
      fdb_model[name].ports[!oper] = fdb_model[name].ports[oper];
    end
    for (int vid = 0; vid < NUM_VLANS; vid++) vlan_model[!oper][vid] = vlan_model[oper][vid];
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      scfg_model[!oper][stream] = scfg_model[oper][stream];
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    lkp_valid <= '0;
    tbl_req_valid <= 1'b0;
    learn_valid <= 1'b0;
    sync_req <= 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      frame_q[port].delete();
      expect_q[port].delete();
      accept_q[port].delete();
      gap_left[port] = 0;
    end
    repeat (3) @(posedge clk);
    check_gates();
    rst_n <= 1'b1;
    model_clear();
    repeat (2) @(posedge clk);
    if (tbl_req_ready || init_done) fail("table port ready during initialization");
    while (!init_done) @(posedge clk);
    @(posedge clk);
  endtask

  function automatic sid_key_t random_key();
    sid_key_t key = '0;
    key.mac = mac_t'({$urandom, $urandom});
    key.vid = vid_t'($urandom);
    unique case ($urandom_range(
        3
    ))
      0: key.method = SID_METHOD_DEST;
      1: key.method = SID_METHOD_SOURCE;
      default: begin
        key.method = SID_METHOD_IP;
        key.ipv6   = $urandom_range(1);
        key.dst_ip = {$urandom, $urandom, $urandom, $urandom};
        key.src_ip = {$urandom, $urandom, $urandom, $urandom};
        if (!key.ipv6) begin
          key.dst_ip[127:32] = '0;
          key.src_ip[127:32] = '0;
        end
        key.dscp = 6'($urandom);
        key.protocol = 8'($urandom);
        key.src_port = 16'($urandom);
        key.dst_port = 16'($urandom);
      end
    endcase
    return key;
  endfunction

  `include "tb_lkp_tests.svh"

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    now = time_t'(64'd1_000_000);
    ver = 1'b0;
    glob_cfg = '0;
    glob_cfg.age_period = 32'd1000;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_cfg[port] = '0;
      port_cfg[port].speed = (port < 2) ? SPEED_10G : SPEED_1G;
      port_cfg[port].pvid = vid_t'(1);
      port_cfg[port].learn_en = 1'b1;
    end
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    learn_valid = 1'b0;
    learn = '0;
    sync_req = 1'b0;
    lkp_valid = '0;
    lkp = '0;
    gate_state = '0;

    test_basic();
    test_sid_bank();
    test_fdb();
    test_insert_delete();
    test_aging();
    test_aging_disabled();
    test_traffic();
    test_stress();
    test_capacity();
    test_learn_full();
    test_flush_chain();
    test_age_chain();
    test_sweep_flood();
    test_learn_sweep();
    test_read_scan();
    test_learn_latency();
    // about three million cycles, and only its keys depend on the seed
    if (seed == 1) test_age_lower_bound();

    check_gates();
    $display("results checked %0d (IP %0d, DEST %0d, SOURCE %0d), gate queries %0d", results,
             stream_hits[0], stream_hits[1], stream_hits[2], gate_total);
    $display("latency request to result min %0d max %0d, longest command %0d cycles", latency_min,
             latency_max, cmd_latency_max);
    $display("stream table relocations %0d, longest sync %0d cycles", relocations, sync_cycles_max);
    if (relocations == 0) fail("no relocation exercised");
    if (errors == 0) $display("PASS tb_lkp seed %0d", seed);
    else $display("FAIL tb_lkp: %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL timeout");
    $finish;
  end

endmodule
