module tb_ct_regs_h;
  import ct_pkg::*;

  import "DPI-C" function int hdr_reg_count();
  import "DPI-C" function void hdr_reg(
    input  int i,
    output int addr,
    output int reset,
    output int mask,
    output int access,
    output int port,
    output int index
  );
  import "DPI-C" function int hdr_enum_size(input int group);
  import "DPI-C" function int hdr_enum_value(
    input int group,
    input string name
  );
  import "DPI-C" function int hdr_field_count();
  import "DPI-C" function void hdr_field(
    input int i,
    output string entry,
    output string name,
    output int offset,
    output int width
  );
  import "DPI-C" function int hdr_reg_field_count();
  import "DPI-C" function void hdr_reg_field(
    input int i,
    output string name,
    output int offset,
    output int shift,
    output int mask
  );
  import "DPI-C" function int hdr_addr(input string name);
  import "DPI-C" function int hdr_prio_map_shift(input int prio);
  import "DPI-C" function int hdr_preempt_shift(input int tc);
  import "DPI-C" function int hdr_port_base(input int port);
  import "DPI-C" function int hdr_port_oper();
  import "DPI-C" function int hdr_commit_lead();
  import "DPI-C" function int hdr_adv_max();
  import "DPI-C" function int hdr_tbl_words();
  import "DPI-C" function int hdr_valid_bit();
  import "DPI-C" function int hdr_num_ports();
  import "DPI-C" function int hdr_cnt_num();
  import "DPI-C" function int hdr_view_oper();
  import "DPI-C" function int hdr_fdb_age_offset();
  import "DPI-C" function int hdr_fdb_age_width();

  localparam int unsigned CNT_IDX_W = $clog2(NUM_PORT_CNT);
  localparam logic [APB_DW-1:0] COUNTER_TAG = 32'h5a00_0000;
  localparam int unsigned SWEEP_END = 'h2800;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_WO,
    ACC_VOLATILE,
    ACC_COUNTER,
    ACC_CLASS_COUNTER
  } access_e;

  typedef enum int {
    GROUP_TABLE,
    GROUP_OP,
    GROUP_STATUS,
    GROUP_COUNTER,
    GROUP_SPEED,
    GROUP_METHOD
  } group_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  logic [APB_AW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DW-1:0] pwdata = '0;
  logic [APB_DW/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  time_t now = 64'd5_000_000;
  logic init_done = 1'b0;
  logic ready;
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  port_cfg_t [1:0][NUM_PORTS-1:0] port_cfg_bank;
  glob_cfg_t glob_cfg;
  logic ver;
  logic flip;
  logic sync_req;
  logic sync_done = 1'b0;
  bit sync_hold = 0;
  logic check_busy = 1'b0;
  logic refuse = 1'b0;
  port_mask_t refuse_ports = '0;
  logic tbl_req_valid;
  tbl_req_t tbl_req;
  logic tbl_req_ready = 1'b0;
  bit tbl_hold = 0;
  logic tbl_rsp_valid = 1'b0;
  tbl_rsp_t tbl_rsp = '0;
  tbl_req_t tbl_seen;
  tbl_status_e answer_status = TST_OK;
  logic [TBL_INDEX_W-1:0] answer_index = '0;
  cell_cnt_t free_count = '1;
  logic cnt_rd_en;
  logic [PORT_W+CNT_IDX_W:0] cnt_rd_addr;
  cnt_t cnt_rd_data = '0;

  always #5 clk = !clk;

  time_t now_next;
  assign now_next = now + 64'd3;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now_next;
  end

  ct_cfg dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .now_i          (now),
      .now_next_i     (now_next),
      .time_step_i    (1'b0),
      .init_done_i    (init_done),
      .ready_o        (ready),
      .port_cfg_o     (port_cfg),
      .port_cfg_bank_o(port_cfg_bank),
      .glob_cfg_o     (glob_cfg),
      .ver_o          (ver),
      .flip_o         (flip),
      .commit_pending_o(),
      .commit_eff_o    (),
      .check_o         (),
      .check_busy_i    ({NUM_PORTS{check_busy}}),
      .refuse_i        (refuse),
      .refuse_ports_i  (refuse_ports),
      .latent_error_i  (1'b0),
      .ver_busy_i     (2'b00),
      .sync_req_o     (sync_req),
      .sync_done_i    (sync_done),
      .tbl_req_valid_o(tbl_req_valid),
      .tbl_req_o      (tbl_req),
      .tbl_req_ready_i(tbl_req_ready),
      .tbl_rsp_valid_i(tbl_rsp_valid),
      .tbl_rsp_i      (tbl_rsp),
      .free_count_i   (free_count),
      .cnt_rd_en_o    (cnt_rd_en),
      .cnt_rd_addr_o  (cnt_rd_addr),
      .cnt_rd_data_i  (cnt_rd_data)
  );

  `include "cfg_tb_apb.svh"

  always @(posedge clk) begin
    if (cnt_rd_en) begin
      cnt_rd_data <= COUNTER_TAG | APB_DW'(cnt_rd_addr);
    end
  end

  // table unit: accepts unless held and answers in the cycle it accepts
  always @(negedge clk) begin
    tbl_rsp_valid = 1'b0;
    tbl_req_ready = !tbl_hold;
    if (tbl_req_valid && tbl_req_ready) begin
      tbl_seen = tbl_req;
      tbl_rsp_valid = 1'b1;
      tbl_rsp = '{status: answer_status, index: answer_index, data: '0};
    end
  end

  // sync answers unless held
  always @(negedge clk) begin
    if (sync_req) begin
      wait (!sync_hold);
      @(negedge clk);
      sync_done = 1'b1;
      @(negedge clk);
      sync_done = 1'b0;
    end
  end

  // header register fields by name
  int field_offset[string];
  int field_shift [string];
  int field_mask  [string];
  bit field_used  [string];

  function automatic logic [APB_DW-1:0] put(input string name, input logic [APB_DW-1:0] value);
    if (!field_mask.exists(name)) begin
      $fatal(1, "header lacks field %s", name);
    end
    field_used[name] = 1;
    return (value << field_shift[name]) & field_mask[name];
  endfunction

  function automatic logic [APB_DW-1:0] get(input string name, input logic [APB_DW-1:0] word);
    field_used[name] = 1;
    return (word & field_mask[name]) >> field_shift[name];
  endfunction

  function automatic logic [APB_AW-1:0] port_reg(input int unsigned port, input string name);
    return APB_AW'(hdr_port_base(port) + field_offset[name]);
  endfunction

  task automatic load_fields();
    string name;
    int offset;
    int shift;
    int mask;
    for (int i = 0; i < hdr_reg_field_count(); i++) begin
      hdr_reg_field(i, name, offset, shift, mask);
      field_offset[name] = offset;
      field_shift[name]  = shift;
      field_mask[name]   = mask;
      if ((mask >> shift) << shift != mask || mask == 0) begin
        $error("header field %s: mask 0x%08h does not start at shift %0d", name, mask, shift);
        errors++;
      end
    end
  endtask

  // enumerations: every package value under the same name and value in the header
  task automatic check_enum_value(input group_e group, input string prefix, input string name,
                                  input int value);
    string short_name;
    int header_value;
    short_name   = name.substr(prefix.len(), name.len() - 1);
    header_value = hdr_enum_value(group, short_name);
    if (header_value != value) begin
      $error("header enum %s%s = %0d, package %s = %0d", prefix, short_name, header_value, name,
             value);
      errors++;
    end
  endtask

  `define CHECK_ENUM(TYPE, GROUP, PREFIX) \
    begin \
      TYPE item; \
      int count; \
      item = item.first(); \
      count = 0; \
      forever begin \
        check_enum_value(GROUP, PREFIX, item.name(), int'(item)); \
        count++; \
        if (item == item.last()) break; \
        item = item.next(); \
      end \
      check(count == hdr_enum_size(GROUP), {"enum size of ", PREFIX}); \
    end

  task automatic test_enums();
    `CHECK_ENUM(tbl_id_e, GROUP_TABLE, "TBL_")
    `CHECK_ENUM(tbl_op_e, GROUP_OP, "TOP_")
    `CHECK_ENUM(tbl_status_e, GROUP_STATUS, "TST_")
    `CHECK_ENUM(port_cnt_e, GROUP_COUNTER, "CNT_")
    `CHECK_ENUM(speed_e, GROUP_SPEED, "SPEED_")
    `CHECK_ENUM(sid_method_e, GROUP_METHOD, "SID_METHOD_")
  endtask

  // entry layouts from the package structs
  function automatic tbl_data_t entry_field(input string entry, input string name);
    sid_entry_t  sid;
    fdb_entry_t  fdb;
    vlan_entry_t vlan;
    stream_cfg_t stream;
    sid = '0;
    fdb = '0;
    vlan = '0;
    stream = '0;
    case ({
      entry, ".", name
    })
      "SID.DST_PORT": sid.key.dst_port = '1;
      "SID.SRC_PORT": sid.key.src_port = '1;
      "SID.PROTOCOL": sid.key.protocol = '1;
      "SID.DSCP": sid.key.dscp = '1;
      "SID.DST_IP": sid.key.dst_ip = '1;
      "SID.SRC_IP": sid.key.src_ip = '1;
      "SID.IPV6": sid.key.ipv6 = '1;
      "SID.VID": sid.key.vid = '1;
      "SID.MAC": sid.key.mac = '1;
      "SID.METHOD": sid.key.method = sid_method_e'('1);
      "SID.KEY": sid.key = '1;
      "SID.STREAM": sid.stream = '1;
      "FDB.MAC": fdb.mac = '1;
      "FDB.VID": fdb.vid = '1;
      "FDB.PORTS": fdb.ports = '1;
      "FDB.STATIC": fdb.is_static = '1;
      "VLAN.MEMBER": vlan.member = '1;
      "VLAN.UNTAGGED": vlan.untagged = '1;
      "STREAM.MAX_SDU": stream.max_sdu = '1;
      "STREAM.OVERSIZE_BLOCK": stream.oversize_block_en = '1;
      "STREAM.GATE_EN": stream.gate_en = '1;
      "STREAM.GATE": stream.gate = '1;
      "STREAM.METER_EN": stream.meter_en = '1;
      "STREAM.METER": stream.meter = '1;
      "STREAM.REWRITE_EN": stream.rewrite_en = '1;
      "STREAM.RW_DA": stream.rw_da = '1;
      "STREAM.RW_VID": stream.rw_vid = '1;
      "STREAM.RW_PCP": stream.rw_pcp = '1;
      "STREAM.SEQ_GEN_EN": stream.seq_gen_en = '1;
      "STREAM.SEQ_RCVY_EN": stream.seq_rcvy_en = '1;
      "STREAM.SPLIT_EN": stream.split_en = '1;
      "STREAM.SPLIT_PORTS": stream.split_ports = '1;
      "STREAM.RTAG_PORTS": stream.rtag_ports = '1;
      default: $fatal(1, "no package field for %s.%s", entry, name);
    endcase
    case (entry)
      "SID":   return tbl_data_t'(sid);
      "FDB":   return tbl_data_t'(fdb);
      "VLAN":  return tbl_data_t'(vlan);
      default: return tbl_data_t'(stream);
    endcase
  endfunction

  task automatic test_entry_layouts();
    string entry;
    string name;
    int offset;
    int width;
    tbl_data_t bits;
    int low;
    for (int i = 0; i < hdr_field_count(); i++) begin
      hdr_field(i, entry, name, offset, width);
      bits = entry_field(entry, name);
      low  = -1;
      for (int bit_index = TBL_DATA_W - 1; bit_index >= 0; bit_index--) begin
        if (bits[bit_index]) begin
          low = bit_index;
        end
      end
      if ((low != offset) || ($countones(
              bits
          ) != width) || (bits != (((tbl_data_t'(1) << width) - 1) << offset))) begin
        $error("header %s.%s at %0d width %0d, package at %0d width %0d", entry, name, offset,
               width, low, $countones(bits));
        errors++;
      end
    end
    check(hdr_valid_bit() == TBL_DATA_W - 1, "entry valid bit is the last data bit");
    check(hdr_tbl_words() == TBL_WORDS, "table data words");
    check(hdr_view_oper() == 1, "operational view value");
    check(hdr_fdb_age_offset() == $bits(fdb_entry_t), "forwarding entry age right above the entry");
    check(hdr_fdb_age_width() == FDB_AGE_W, "forwarding entry age width");
  endtask

  task automatic test_constants();
    check(hdr_commit_lead() == COMMIT_LEAD_NS, "commit lead");
    check(hdr_adv_max() == 640, "advance bound");
    check(hdr_num_ports() == NUM_PORTS, "port count");
    check(hdr_cnt_num() == NUM_PORT_CNT, "counter count");
    for (int prio = 0; prio < NUM_TC; prio++) begin
      check(hdr_prio_map_shift(prio) == TC_W * prio, "priority map shift");
      check(hdr_preempt_shift(prio) == prio, "preemption class shift");
    end
  endtask

  // every header register against the RTL, and nothing else mapped
  bit mapped[int unsigned];

  task automatic test_registers();
    int addr;
    int reset;
    int mask;
    int access;
    int port;
    int index;
    logic [APB_DW-1:0] data;
    logic [APB_DW-1:0] value;
    logic [APB_DW-1:0] ones;
    for (int i = 0; i < hdr_reg_count(); i++) begin
      hdr_reg(i, addr, reset, mask, access, port, index);
      if (mapped.exists(addr)) begin
        $error("header maps 0x%04h twice", addr);
        errors++;
      end
      mapped[addr] = 1;
      case (access_e'(access))
        ACC_RW: begin
          // the start bit of the table command would launch a command
          ones = (APB_AW'(addr) == reg_addr("TBL_CMD")) ? ~put("TBL_CMD.START", 1) : '1;
          apb_expect(APB_AW'(addr), reset);
          apb_write(APB_AW'(addr), ones);
          apb_expect(APB_AW'(addr), mask);
          value = $urandom & ones;
          apb_write(APB_AW'(addr), value);
          apb_expect(APB_AW'(addr), value & mask);
          apb_write(APB_AW'(addr), reset);
        end
        ACC_RO: begin
          apb_expect(APB_AW'(addr), reset);
          apb_write(APB_AW'(addr), ~reset, 1'b1);
          apb_expect(APB_AW'(addr), reset);
        end
        ACC_W1C: begin
          apb_expect(APB_AW'(addr), reset);
          apb_write(APB_AW'(addr), mask);
          apb_expect(APB_AW'(addr), '0);
        end
        ACC_WO: begin
          apb_expect(APB_AW'(addr), '0);
        end
        ACC_VOLATILE: begin
          apb_read(APB_AW'(addr), data);
          check((data & ~mask) == '0, "volatile register within its mask");
          apb_write(APB_AW'(addr), '0, 1'b1);
        end
        ACC_CLASS_COUNTER: begin
          apb_expect(APB_AW'(addr), COUNTER_TAG | APB_DW'({1'b1, port_t'(port), CNT_IDX_W'(index)}));
          apb_write(APB_AW'(addr), '0, 1'b1);
        end
        default: begin
          apb_expect(APB_AW'(addr), COUNTER_TAG | APB_DW'({port_t'(port), CNT_IDX_W'(index)}));
          apb_write(APB_AW'(addr), '0, 1'b1);
        end
      endcase
    end

    for (int unsigned sweep = 0; sweep < SWEEP_END; sweep += 4) begin
      if (!mapped.exists(sweep)) begin
        apb_read(APB_AW'(sweep), data, 1'b1);
      end
    end
  endtask

  function automatic logic [APB_AW-1:0] reg_addr(input string name);
    int addr;
    addr = hdr_addr(name);
    if (addr < 0) begin
      $fatal(1, "header lacks register %s", name);
    end
    return APB_AW'(addr);
  endfunction

  task automatic arm(input time_t target, input logic [APB_DW-1:0] period);
    apb_write(reg_addr("COMMIT_TIME_LO"), target[31:0]);
    apb_write(reg_addr("COMMIT_TIME_HI"), target[63:32]);
    apb_write(reg_addr("COMMIT_CYCLE"), period);
    apb_write(reg_addr("COMMIT_CTRL"), put("COMMIT_CTRL.ARM", 1));
  endtask

  task automatic commit();
    arm(now + 64'd6000, '0);
    wait (flip);
    repeat (20) @(negedge clk);
  endtask

  // register fields against the configuration outputs and the table request
  task automatic test_fields();
    int unsigned port;
    logic [APB_DW-1:0] word;
    logic [APB_DW-1:0] value;
    logic [NUM_TC-1:0][TC_W-1:0] prio_map;
    logic [NUM_TC-1:0] preempt;
    vid_t pvid;
    pcp_t pcp;
    logic filter;
    logic learn;
    speed_e speed;
    cell_cnt_t queue_limit;
    cell_cnt_t port_limit;
    len_t max_len;
    tbl_id_e tbl;
    tbl_op_e op;
    logic view;
    logic [TBL_INDEX_W-1:0] index;

    port = $urandom_range(NUM_PORTS - 1);
    pvid = vid_t'($urandom);
    pcp = pcp_t'($urandom);
    filter = 1'b1;
    learn = 1'b0;
    speed = SPEED_2G5;
    queue_limit = cell_cnt_t'($urandom);
    port_limit = cell_cnt_t'($urandom);
    max_len = len_t'($urandom);
    for (int prio = 0; prio < NUM_TC; prio++) begin
      prio_map[prio] = tc_t'($urandom);
      preempt[prio]  = 1'($urandom);
    end
    apb_write(port_reg(port, "PORT_VLAN.PVID"), put("PORT_VLAN.PVID", pvid) | put(
              "PORT_VLAN.PCP", pcp) | put("PORT_VLAN.FILTER", filter) | put("PORT_VLAN.LEARN", learn
              ));
    apb_write(port_reg(port, "PORT_SPEED.VALUE"), put("PORT_SPEED.VALUE", speed));
    apb_write(port_reg(port, "PORT_QUEUE_LIMIT.CELLS"), put("PORT_QUEUE_LIMIT.CELLS", queue_limit));
    apb_write(port_reg(port, "PORT_LIMIT.CELLS"), put("PORT_LIMIT.CELLS", port_limit));
    word  = '0;
    value = '0;
    for (int prio = 0; prio < NUM_TC; prio++) begin
      word |= APB_DW'(prio_map[prio]) << hdr_prio_map_shift(prio);
      value |= APB_DW'(preempt[prio]) << hdr_preempt_shift(prio);
    end
    apb_write(APB_AW'(hdr_port_base(port)) + reg_addr("PORT_PRIO_MAP"), word);
    apb_write(APB_AW'(hdr_port_base(port)) + reg_addr("PORT_PREEMPT"), value);
    apb_write(APB_AW'(field_offset["MAX_FRAME_LEN.BYTES"]), put("MAX_FRAME_LEN.BYTES", max_len));
    apb_write(APB_AW'(field_offset["AGE_CTRL.ENABLE"]), put("AGE_CTRL.ENABLE", 1));
    apb_write(APB_AW'(field_offset["AGE_PERIOD.US"]), put("AGE_PERIOD.US", 32'h1234_5678));
    check(glob_cfg.age_en == 1'b1 && glob_cfg.age_period == 32'h1234_5678, "aging fields");

    commit();
    check(port_cfg[port].pvid == pvid, "PORT_VLAN.PVID");
    check(port_cfg[port].default_pcp == pcp, "PORT_VLAN.PCP");
    check(port_cfg[port].vlan_filter_en == filter, "PORT_VLAN.FILTER");
    check(port_cfg[port].learn_en == learn, "PORT_VLAN.LEARN");
    check(port_cfg[port].speed == speed, "PORT_SPEED.VALUE");
    check(port_cfg[port].queue_limit == queue_limit, "PORT_QUEUE_LIMIT.CELLS");
    check(port_cfg[port].port_limit == port_limit, "PORT_LIMIT.CELLS");
    check(port_cfg[port].prio_map == prio_map, "PORT_PRIO_MAP");
    check(port_cfg[port].tc_preempt == preempt, "PORT_PREEMPT");
    check(glob_cfg.max_frame_len == max_len, "MAX_FRAME_LEN.BYTES");
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.DONE"]), word);
    check(get("COMMIT_STATUS.DONE", word) == 1, "COMMIT_STATUS.DONE");
    apb_read(APB_AW'(field_offset["IRQ.COMMIT_DONE"]), word);
    check(get("IRQ.COMMIT_DONE", word) == 1, "IRQ.COMMIT_DONE");

    // table command fields reach the request, status fields come back
    tbl = TBL_FDB;
    op = TOP_LOOKUP;
    view = 1'b1;
    index = 16'hbeef;
    answer_status = TST_BAD_INDEX;
    answer_index = 16'h1357;
    tbl_hold = 1;
    apb_write(APB_AW'(field_offset["TBL_INDEX.VALUE"]), put("TBL_INDEX.VALUE", index));
    apb_write(APB_AW'(field_offset["TBL_CMD.START"]), put("TBL_CMD.TABLE", tbl) | put(
              "TBL_CMD.OP", op) | put("TBL_CMD.VIEW", view) | put("TBL_CMD.START", 1));
    apb_read(APB_AW'(field_offset["TBL_STATUS.BUSY"]), word);
    check(get("TBL_STATUS.BUSY", word) == 1, "TBL_STATUS.BUSY");
    apb_read(APB_AW'(field_offset["STATUS.TABLE_BUSY"]), word);
    check(get("STATUS.TABLE_BUSY", word) == 1, "STATUS.TABLE_BUSY");
    check(get("STATUS.READY", word) == 1, "STATUS.READY");
    tbl_hold = 0;
    repeat (5) @(negedge clk);
    check(
        tbl_seen.tbl == tbl && tbl_seen.op == op && tbl_seen.view == view
          && tbl_seen.index == index,
        "table request fields");
    apb_read(APB_AW'(field_offset["TBL_STATUS.CODE"]), word);
    check(get("TBL_STATUS.CODE", word) == 32'(TST_BAD_INDEX), "TBL_STATUS.CODE");
    check(get("TBL_STATUS.INDEX", word) == 32'h1357, "TBL_STATUS.INDEX");
    apb_read(APB_AW'(field_offset["IRQ.TABLE_DONE"]), word);
    check(get("IRQ.TABLE_DONE", word) == 1, "IRQ.TABLE_DONE");

    // commit status while armed and syncing, then an arm error and a cancel
    sync_hold = 1;
    arm(now + 64'd6000, '0);
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.ARMED"]), word);
    check(get("COMMIT_STATUS.ARMED", word) == 1, "COMMIT_STATUS.ARMED");
    apb_read(APB_AW'(field_offset["STATUS.ARMED"]), word);
    check(get("STATUS.ARMED", word) == 1, "STATUS.ARMED");
    wait (flip);
    repeat (10) @(negedge clk);
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.SYNCING"]), word);
    check(get("COMMIT_STATUS.SYNCING", word) == 1, "COMMIT_STATUS.SYNCING");
    apb_read(APB_AW'(field_offset["STATUS.SYNCING"]), word);
    check(get("STATUS.SYNCING", word) == 1, "STATUS.SYNCING");
    sync_hold = 0;
    repeat (10) @(negedge clk);

    arm(64'd0, '0);
    repeat (5) @(negedge clk);
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.ERROR"]), word);
    check(get("COMMIT_STATUS.ERROR", word) == 1, "COMMIT_STATUS.ERROR");
    apb_read(APB_AW'(field_offset["IRQ.COMMIT_ERROR"]), word);
    check(get("IRQ.COMMIT_ERROR", word) == 1, "IRQ.COMMIT_ERROR");

    arm(64'hffff_0000_0000_0000, '0);
    apb_write(reg_addr("COMMIT_CTRL"), put("COMMIT_CTRL.CANCEL", 1));
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.ARMED"]), word);
    check(get("COMMIT_STATUS.ARMED", word) == 0, "COMMIT_CTRL.CANCEL");

    // an advance above the bound fails the arm and names its port, one at the bound does not
    apb_write(port_reg(port, "PORT_REL_ADV.NS"), put("PORT_REL_ADV.NS", hdr_adv_max() + 1));
    apb_write(port_reg(port, "PORT_HOLD_ADV.NS"), put("PORT_HOLD_ADV.NS", hdr_adv_max()));
    arm(now + 64'd6000, '0);
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.ADV_REFUSED"]), word);
    check(get("COMMIT_STATUS.ADV_REFUSED", word) == 1, "COMMIT_STATUS.ADV_REFUSED");
    check(get("COMMIT_STATUS.PORTS", word) == 32'(1 << port), "COMMIT_STATUS.PORTS");
    check(get("COMMIT_STATUS.ERROR", word) == 1 && get("COMMIT_STATUS.ARMED", word) == 0
          && get("COMMIT_STATUS.LIST_REFUSED", word) == 0, "advance refusal is an arm error");
    apb_write(port_reg(port, "PORT_REL_ADV.NS"), put("PORT_REL_ADV.NS", hdr_adv_max()));

    // a refusal by the list check while armed
    arm(now + 64'd6000, '0);
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.ADV_REFUSED"]), word);
    check(get("COMMIT_STATUS.ADV_REFUSED", word) == 0 && get("COMMIT_STATUS.PORTS", word) == 0
          && get("COMMIT_STATUS.ARMED", word) == 1, "advances at the bound arm");
    @(negedge clk);
    check_busy = 1'b1;
    @(negedge clk);
    refuse = 1'b1;
    refuse_ports = port_mask_t'(1 << port);
    @(negedge clk);
    refuse = 1'b0;
    check_busy = 1'b0;
    apb_read(APB_AW'(field_offset["COMMIT_STATUS.LIST_REFUSED"]), word);
    check(get("COMMIT_STATUS.LIST_REFUSED", word) == 1 && get("COMMIT_STATUS.ERROR", word) == 1
          && get("COMMIT_STATUS.ARMED", word) == 0 && get("COMMIT_STATUS.ADV_REFUSED", word) == 0,
          "COMMIT_STATUS.LIST_REFUSED");
    check(get("COMMIT_STATUS.PORTS", word) == 32'(1 << port), "COMMIT_STATUS.PORTS of a list");

    free_count = 13'h0a5a;
    apb_read(APB_AW'(field_offset["FREE_CELLS.COUNT"]), word);
    check(get("FREE_CELLS.COUNT", word) == 32'h0a5a, "FREE_CELLS.COUNT");

    foreach (field_mask[name]) begin
      check(field_used.exists(name), {"field exercised: ", name});
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    #1 rst_n = 1'b0;
    #20 rst_n = 1'b1;
    init_done = 1'b1;
    repeat (3) @(negedge clk);
    load_fields();
    test_enums();
    test_entry_layouts();
    test_constants();
    test_registers();
    test_fields();
    if (errors == 0) begin
      $display("PASS tb_ct_regs_h (%0d registers)", hdr_reg_count());
    end else begin
      $display("FAIL tb_ct_regs_h: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL tb_ct_regs_h: timeout");
    $finish;
  end

endmodule
