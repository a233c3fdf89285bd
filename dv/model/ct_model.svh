// register map
localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_STATUS = 16'h0004;
localparam logic [15:0] REG_IRQ_STATUS = 16'h0008;
localparam logic [15:0] REG_IRQ_ENABLE = 16'h000C;
localparam logic [15:0] REG_TIME_LO = 16'h0010;
localparam logic [15:0] REG_TIME_HI = 16'h0014;
localparam logic [15:0] REG_FREE_CELLS = 16'h0018;
localparam logic [15:0] REG_AGE_CTRL = 16'h0020;
localparam logic [15:0] REG_AGE_PERIOD = 16'h0024;
localparam logic [15:0] REG_COMMIT_TIME_LO = 16'h0040;
localparam logic [15:0] REG_COMMIT_TIME_HI = 16'h0044;
localparam logic [15:0] REG_COMMIT_CYCLE = 16'h0048;
localparam logic [15:0] REG_COMMIT_CTRL = 16'h004C;
localparam logic [15:0] REG_COMMIT_STATUS = 16'h0050;
localparam logic [15:0] REG_COMMIT_EFF_LO = 16'h0054;
localparam logic [15:0] REG_COMMIT_EFF_HI = 16'h0058;
localparam logic [15:0] REG_COMMIT_COUNT = 16'h005C;
localparam logic [15:0] REG_TBL_CMD = 16'h0080;
localparam logic [15:0] REG_TBL_INDEX = 16'h0084;
localparam logic [15:0] REG_TBL_STATUS = 16'h0088;
localparam logic [15:0] REG_TBL_DATA = 16'h00C0;
localparam logic [15:0] REG_MAX_FRAME_LEN = 16'h0200;
localparam logic [15:0] REG_OPER_OFFSET = 16'h0080;
localparam logic [15:0] REG_PORT_BASE = 16'h1000;
localparam logic [15:0] REG_PORT_STRIDE = 16'h0100;
localparam logic [15:0] REG_PORT_VLAN = 16'h0000;
localparam logic [15:0] REG_PORT_SPEED = 16'h0004;
localparam logic [15:0] REG_PORT_PRIO_MAP = 16'h0008;
localparam logic [15:0] REG_PORT_PREEMPT = 16'h000C;
localparam logic [15:0] REG_PORT_QUEUE_LIMIT = 16'h0010;
localparam logic [15:0] REG_PORT_LIMIT = 16'h0014;
localparam logic [15:0] REG_CNT_BASE = 16'h2000;
localparam logic [15:0] REG_CNT_STRIDE = 16'h0080;
localparam logic [31:0] CT_ID_VALUE = 32'h4354_0100;
localparam int unsigned AGE_PERIOD_RESET_US = 1_000_000;

localparam int unsigned IRQ_COMMIT_DONE = 0;
localparam int unsigned IRQ_COMMIT_ERROR = 1;
localparam int unsigned IRQ_LATENT_ERROR = 2;
localparam int unsigned IRQ_TABLE_DONE = 3;
localparam logic [31:0] IRQ_MASK = 32'h0000_000f;
localparam longint NEVER_NS = 64'h7fff_ffff_ffff_ffff;
localparam int unsigned TBL_START_BIT = 31;
localparam int unsigned TBL_VALID_BIT = TBL_DATA_W - 1;
localparam int unsigned SID_SLOTS = SID_ENTRIES + SID_STASH;

// three-valued expectation
typedef enum int {
  EXP_NO  = 0,
  EXP_YES = 1,
  EXP_ANY = 2
} expect_e;

// one predicted egress copy
class ct_copy;
  int unsigned frame_id;
  int          in_port;
  int          out_port;
  tc_t         tc;
  logic        preempt;
  byte_q_t     bytes;
  longint      digest;
  bit          may_drop;
  bit          optional;
  bit          may_discard;
  longint      first_ns;

  // header fields the copy must show, for the independent decoder
  mac_t        da;
  mac_t        sa;
  int          tags;
  vid_t        vid;
  pcp_t        pcp;
  logic        dei;
  bit          rtag;
  seq_t        seq;

  function string describe();
    string s;
    s = $sformatf("frame %0d port %0d->%0d tc %0d len %0d first byte %0d ns", frame_id, in_port,
                  out_port, tc, bytes.size(), first_ns);
    s = {s, preempt ? string'(" preemptable") : string'(" express")};
    if (may_drop) s = {s, " may-drop"};
    if (optional) s = {s, " optional"};
    if (may_discard) s = {s, " may-discard"};
    return s;
  endfunction
endclass

// fate of one received frame
class ct_prediction;
  int unsigned  frame_id;
  int           in_port;
  drop_reason_e reason;
  bit           pass_uncertain;
  bit           no_buffer;
  bit           stream_valid;
  stream_t      stream;
  sid_method_e  method;
  vid_t         vid;
  pcp_t         pcp;
  port_mask_t   dest;
  ct_copy       copies         [$];
  bit           learned;

  function bit dropped();
    return reason != DROP_NONE;
  endfunction

  function string describe();
    string s;
    s = $sformatf("frame %0d in %0d: ", frame_id, in_port);
    if (reason != DROP_NONE) return {s, "drop ", reason.name()};
    s = {s, $sformatf("dest %08b vid %0d pcp %0d", dest, vid, pcp)};
    if (stream_valid) s = {s, $sformatf(" stream %0d by %s", stream, method.name())};
    return s;
  endfunction
endclass

// learned forwarding entry, with the state it replaced for lookups that may race it
typedef struct {
  port_t  port;
  longint since_ns;
  longint visible_ns;
  longint refresh_ns;
  longint sure_ns;
  bit     prev_valid;
  port_t  prev_port;
} learn_entry_t;

// table command waiting for its completion to be seen
typedef struct {
  bit          active;
  tbl_id_e     tbl;
  tbl_op_e     op;
  logic        view;
  int unsigned index;
  tbl_data_t   data;
  expect_e     locked;
} tbl_cmd_t;

class ct_model;

  // timing windows of the lookup and learning paths, in ns
  longint              lookup_window_ns;
  longint              learn_latency_ns;
  int unsigned         learn_capacity;
  int unsigned         sid_capacity;

  // configuration
  ct_model_cfg         admin;
  ct_model_cfg         oper_cfg          [        $];
  longint              oper_from_ns      [        $];

  // global registers
  logic         [31:0] irq_status;
  expect_e             irq_done_exp;
  expect_e             irq_table_exp;
  logic         [31:0] irq_enable;
  bit                  ready_seen;
  logic                age_en;
  logic         [31:0] age_period_us;
  logic         [63:0] commit_time;
  logic         [31:0] commit_cycle;
  bit                  armed;
  logic         [63:0] effective;
  expect_e             syncing;
  expect_e             last_done;
  bit                  last_arm_error;
  bit                  list_refused;
  bit                  advance_refused;
  bit                  effective_kept;
  port_mask_t          refused_ports;
  bit                  list_refusing;
  bit                  refusal_unknown;
  bit                  irq_error_unknown;
  longint              list_check_ns;
  int unsigned         commit_count;
  longint              arm_ns;
  longint              flip_ns;
  bit                  arm_failed;
  longint              arm_settle_ns;
  longint              now_ns;

  // table access
  logic         [31:0] tbl_cmd_reg;
  logic         [15:0] tbl_index_reg;
  logic         [31:0] tbl_data_reg      [TBL_WORDS];
  logic         [31:0] tbl_data_mask     [TBL_WORDS];
  tbl_cmd_t            pending;
  expect_e             tbl_busy;
  tbl_status_e         rsp_status;
  int                  rsp_index;
  int                  sid_slot          [sid_key_t];
  bit                  slots_complete;
  int                  fdb_slot          [fdb_key_t];

  // dynamic state
  learn_entry_t        learned           [fdb_key_t];
  port_mask_t          may_drop_ports;
  bit                  refresh_may_drop;
  int unsigned         learn_queue_depth;
  longint              learn_burst_ns;
  longint              recent_learns     [        $];
  bit                  may_lack_buffer;
  port_mask_t          gcl_written;
  bit                  gcl_built;
  int unsigned         frame_count;

  // counters as a range of possible values
  longint              cnt_lo            [NUM_PORTS] [NUM_PORT_CNT];
  longint              cnt_hi            [NUM_PORTS] [NUM_PORT_CNT];
  longint              class_lo          [NUM_PORTS] [NUM_CLASS_CNT];
  longint              class_hi          [NUM_PORTS] [NUM_CLASS_CNT];

  string               errors            [        $];
  ct_model_tsn         tsn;

  function new();
    lookup_window_ns  = 400;
    learn_latency_ns  = 1000;
    learn_capacity    = 512;
    sid_capacity      = 1024;
    arm_settle_ns     = 400;
    list_check_ns     = 2_600;
    refresh_may_drop  = 0;
    learn_queue_depth = 4;
    learn_burst_ns    = 100;
    gcl_built         = 1;
    admin             = new();
    tsn               = new();
    reset();
  endfunction

  function void reset();
    ct_model_cfg first;
    admin.reset();
    first = admin.copy();
    oper_cfg.delete();
    oper_from_ns.delete();
    oper_cfg.push_back(first);
    oper_from_ns.push_back(0);
    irq_status     = '0;
    irq_done_exp   = EXP_NO;
    irq_table_exp  = EXP_NO;
    irq_enable     = '0;
    ready_seen     = 0;
    age_en         = 1'b0;
    age_period_us  = AGE_PERIOD_RESET_US;
    commit_time    = '0;
    commit_cycle   = '0;
    armed          = 0;
    effective      = '0;
    syncing        = EXP_NO;
    last_done      = EXP_NO;
    last_arm_error = 0;
    list_refused   = 0;
    advance_refused = 0;
    effective_kept = 0;
    refused_ports  = '0;
    list_refusing  = 0;
    refusal_unknown = 0;
    irq_error_unknown = 0;
    commit_count   = 0;
    arm_ns         = -1_000_000;
    flip_ns        = -1_000_000;
    arm_failed     = 0;
    now_ns         = 0;
    tbl_cmd_reg    = '0;
    tbl_index_reg  = '0;
    foreach (tbl_data_reg[i]) begin
      tbl_data_reg[i]  = '0;
      tbl_data_mask[i] = '1;
    end
    pending    = '{default: 0, tbl: TBL_NONE, op: TOP_READ, locked: EXP_NO};
    tbl_busy   = EXP_NO;
    rsp_status = TST_OK;
    rsp_index  = 0;
    sid_slot.delete();
    slots_complete = 1;
    fdb_slot.delete();
    learned.delete();
    may_drop_ports = '0;
    recent_learns.delete();
    may_lack_buffer = 0;
    gcl_written    = '0;
    frame_count    = 0;
    tsn.reset(now_ns);
    foreach (cnt_lo[p, i]) begin
      cnt_lo[p][i] = 0;
      cnt_hi[p][i] = 0;
    end
    foreach (class_lo[p, i]) begin
      class_lo[p][i] = 0;
      class_hi[p][i] = 0;
    end
  endfunction

  function void fail(string msg);
    errors.push_back(msg);
    $display("[model] mismatch: %s", msg);
  endfunction

  function void count(int port, port_cnt_e idx, longint lo, longint hi);
    cnt_lo[port][idx] += lo;
    cnt_hi[port][idx] += hi;
  endfunction

  // operational view bound by a frame whose first byte arrived at first_ns
  function ct_model_cfg cfg_at(longint first_ns);
    for (int i = oper_cfg.size() - 1; i >= 0; i--) begin
      if (first_ns >= oper_from_ns[i]) return oper_cfg[i];
    end
    return oper_cfg[0];
  endfunction

  function ct_model_cfg oper();
    return oper_cfg[oper_cfg.size()-1];
  endfunction

  // the stream a class uses is scheduling state, so a copy queued across a flip may take either
  function bit preempt_allowed(int port, tc_t tc, longint first_ns, bit preempt);
    for (int i = 0; i < oper_cfg.size(); i++) begin
      if (i + 1 < oper_cfg.size() && oper_from_ns[i+1] <= first_ns) continue;
      if (oper_cfg[i].port[port].tc_preempt[tc] == preempt) return 1;
    end
    return 0;
  endfunction

  // time and commit
  function void advance_time(longint now);
    if (now > now_ns) now_ns = now;
    if (armed && 64'(now_ns) >= effective) flip();
    tsn.advance(now_ns);
  endfunction

  // the flip takes effect at the end of the first cycle whose block time reaches the effective
  // time, so a first beat in that very cycle still binds the old version
  function void flip();
    oper_cfg.push_back(admin.copy());
    oper_from_ns.push_back(now_ns + 1);
    if (oper_cfg.size() > 4) begin
      void'(oper_cfg.pop_front());
      void'(oper_from_ns.pop_front());
    end
    armed        = 0;
    syncing      = EXP_ANY;
    last_done    = EXP_ANY;
    irq_done_exp = EXP_ANY;
    commit_count++;
    flip_ns = now_ns;
    // a past commit time takes 67 cycles to resolve before the gate engine knows it
    tsn.flip(now_ns + 1, longint'(effective), arm_ns + (effective == commit_time ? 0 : 210),
             admin.stream);
  endfunction

  // the commit completed, as seen through a status read
  function void sync_seen_done();
    if (syncing == EXP_NO) return;
    syncing                     = EXP_NO;
    gcl_written                 = '0;
    last_done                   = EXP_YES;
    irq_done_exp                = EXP_YES;
    irq_status[IRQ_COMMIT_DONE] = 1'b1;
  endfunction

  // The engine needs up to a hundred cycles to settle an arm, and reads as armed meanwhile. A
  // commit that the list check refuses stays armed for up to 800 cycles.
  function bit arm_settling();
    return now_ns < arm_ns + (list_refusing ? list_check_ns : arm_settle_ns);
  endfunction

  // ports with a hold or release advance above the limit, which refuse an ARM at once
  function port_mask_t advance_refusals();
    port_mask_t ports;
    ports = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (longint'(admin.sched[p].hold_adv) > HOLD_ADV_LIMIT_NS ||
          longint'(admin.sched[p].rel_adv) > HOLD_ADV_LIMIT_NS)
        ports[p] = 1'b1;
    end
    return ports;
  endfunction

  // written ports whose list fails the check at ARM
  function port_mask_t list_refusals();
    port_mask_t ports;
    ports = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (gcl_written[p] && ct_window::refused(gcl_list(admin, p))) ports[p] = 1'b1;
    end
    return ports;
  endfunction

  // A CANCEL stops the list check without a refusal. The check may already have ended, so
  // the refusal bits are left open until the next ARM.
  function void cancel_check();
    list_refusing = 0;
    effective_kept = 0;
    refusal_unknown = 1;
    irq_error_unknown = 1;
  endfunction

  function void fail_arm(port_mask_t ports);
    last_arm_error = 1;
    refused_ports = ports;
    arm_failed = 1;
    irq_status[IRQ_COMMIT_ERROR] = 1'b1;
  endfunction

  // COMMIT_TIME and the block time are unsigned, so a base time written below zero reads as a
  // time far in the future
  function void arm(longint now);
    logic [63:0] target;
    logic [63:0] steps;
    arm_ns          = now;
    arm_failed      = 0;
    list_refusing   = 0;
    refusal_unknown = 0;
    last_arm_error  = 0;
    list_refused    = 0;
    advance_refused = 0;
    effective_kept  = 0;
    refused_ports   = '0;
    last_done       = EXP_NO;
    target          = 64'(now) + 64'(COMMIT_LEAD_NS);
    if (advance_refusals() != 0) begin
      fail_arm(advance_refusals());
      advance_refused = 1;
      return;
    end
    if (commit_time >= target) begin
      effective = commit_time;
    end else if (commit_cycle == 0) begin
      fail_arm('0);
      return;
    end else begin
      steps     = (target - commit_time + 64'(commit_cycle) - 1) / 64'(commit_cycle);
      effective = commit_time + steps * 64'(commit_cycle);
    end
    last_done = EXP_NO;

    // the ARM is taken and then withdrawn once the list check has seen a bad list
    if (list_refusals() != 0) begin
      fail_arm(list_refusals());
      list_refused = 1;
      list_refusing = 1;
      effective_kept = 1;
      return;
    end
    armed = 1;
  endfunction

  // register helpers
  static function bit port_reg(logic [15:0] addr, output int port, output logic [15:0] offset,
                               output bit oper_copy);
    int unsigned rel;
    port      = 0;
    offset    = '0;
    oper_copy = 0;
    rel       = 32'(addr) - 32'(REG_PORT_BASE);
    if (addr < REG_PORT_BASE || rel >= NUM_PORTS * 32'(REG_PORT_STRIDE)) return 0;
    port      = int'(rel / 32'(REG_PORT_STRIDE));
    offset    = 16'(rel % 32'(REG_PORT_STRIDE));
    oper_copy = offset >= REG_OPER_OFFSET;
    if (oper_copy) offset -= REG_OPER_OFFSET;
    return offset <= REG_PORT_LIMIT || is_sched_reg(offset) || is_class_reg(offset);
  endfunction

  static function bit cnt_reg(logic [15:0] addr, output int port, output port_cnt_e idx);
    int unsigned rel;
    int unsigned word;
    port = 0;
    idx  = CNT_RX_FRAMES;
    rel  = 32'(addr) - 32'(REG_CNT_BASE);
    if (addr < REG_CNT_BASE || rel >= NUM_PORTS * 32'(REG_CNT_STRIDE)) return 0;
    port = int'(rel / 32'(REG_CNT_STRIDE));
    word = (rel % 32'(REG_CNT_STRIDE)) / 4;
    idx  = port_cnt_e'(word);
    return word < NUM_PORT_CNT;
  endfunction

  // word of TBL_DATA at an address, or -1
  static function int data_word(logic [15:0] addr);
    int unsigned rel;
    rel = 32'(addr) - 32'(REG_TBL_DATA);
    if (addr < REG_TBL_DATA || rel >= 4 * TBL_WORDS) return -1;
    return int'(rel / 4);
  endfunction

  static function logic [31:0] port_reg_value(port_cfg_t c, logic [15:0] offset);
    logic [31:0] v;
    v = '0;
    case (offset)
      REG_PORT_VLAN: v = {14'd0, c.learn_en, c.vlan_filter_en, 1'b0, c.default_pcp, c.pvid};
      REG_PORT_SPEED: v = {30'd0, c.speed};
      REG_PORT_PRIO_MAP: v = {8'd0, c.prio_map};
      REG_PORT_PREEMPT: v = {24'd0, c.tc_preempt};
      REG_PORT_QUEUE_LIMIT: v = 32'(c.queue_limit);
      REG_PORT_LIMIT: v = 32'(c.port_limit);
      default: v = '0;
    endcase
    return v;
  endfunction

  static function void port_reg_write(ref port_cfg_t c, input logic [15:0] offset,
                                      input logic [31:0] v);
    case (offset)
      REG_PORT_VLAN: begin
        c.pvid           = v[11:0];
        c.default_pcp    = v[14:12];
        c.vlan_filter_en = v[16];
        c.learn_en       = v[17];
      end
      REG_PORT_SPEED: c.speed = speed_e'(v[1:0]);
      REG_PORT_PRIO_MAP: c.prio_map = v[23:0];
      REG_PORT_PREEMPT: c.tc_preempt = v[7:0];
      REG_PORT_QUEUE_LIMIT: c.queue_limit = v[CELL_CNT_W-1:0];
      REG_PORT_LIMIT: c.port_limit = v[CELL_CNT_W-1:0];
      default: ;
    endcase
  endfunction

  // kind of a register: 0 unmapped, 1 read-write, 2 read-only, 3 write-only
  function int reg_kind(logic [15:0] addr, output bit banked);
    int port;
    port_cnt_e idx;
    logic [15:0] offset;
    bit oper_copy;
    banked = 0;
    if (port_reg(addr, port, offset, oper_copy)) begin
      if (is_sched_reg(offset) && !gcl_built) return 0;
      banked = !oper_copy;
      return oper_copy ? 2 : 1;
    end
    if (cnt_reg(addr, port, idx)) return 2;
    if (class_cnt_reg(addr, port, offset)) return 2;
    if (data_word(addr) >= 0) return 1;
    case (addr)
      REG_ID, REG_STATUS, REG_TIME_LO, REG_TIME_HI, REG_FREE_CELLS, REG_COMMIT_STATUS,
      REG_COMMIT_EFF_LO, REG_COMMIT_EFF_HI, REG_COMMIT_COUNT, REG_TBL_STATUS,
      REG_MAX_FRAME_LEN + REG_OPER_OFFSET:
      return 2;
      REG_COMMIT_CTRL: return 3;
      REG_MAX_FRAME_LEN, REG_COMMIT_TIME_LO, REG_COMMIT_TIME_HI, REG_COMMIT_CYCLE: begin
        banked = 1;
        return 1;
      end
      REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_AGE_CTRL, REG_AGE_PERIOD, REG_TBL_CMD, REG_TBL_INDEX:
      return 1;
      default: return 0;
    endcase
  endfunction

  // an APB write as seen on the bus; returns 0 on a mismatch
  function bit apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, longint now,
                         bit observed_error);
    expect_e exp;
    bit banked;
    int kind;
    int port;
    logic [15:0] offset;
    bit oper_copy;
    bit table_access;
    bit ok;
    advance_time(now);
    kind         = reg_kind(addr, banked);
    table_access = addr == REG_TBL_CMD || data_word(addr) >= 0;
    exp          = EXP_NO;
    if (kind == 0 || kind == 2 || addr[1:0] != 2'b00 || strb != 4'hF) exp = EXP_YES;
    else if (banked && armed) exp = EXP_YES;
    else if (addr == REG_COMMIT_CTRL && data[0] && armed) exp = EXP_YES;
    else if (banked && arm_failed && arm_settling()) exp = EXP_ANY;
    else if (addr == REG_COMMIT_CTRL && data[0] && arm_failed && arm_settling()) exp = EXP_ANY;
    else if (banked && syncing == EXP_ANY) exp = EXP_ANY;
    else if (addr == REG_COMMIT_CTRL && data[0] && syncing == EXP_ANY) exp = EXP_ANY;
    else if (table_access && tbl_busy == EXP_YES) exp = EXP_YES;
    else if (table_access && tbl_busy == EXP_ANY) exp = EXP_ANY;
    ok = 1;
    if (exp != EXP_ANY && observed_error != (exp == EXP_YES)) begin
      fail($sformatf(
           "write 0x%04x data 0x%08x: pslverr %0d, expected %0d",
           addr,
           data,
           observed_error,
           exp == EXP_YES
           ));
      ok = 0;
    end
    if (observed_error) return ok;

    // a write that went through
    if (table_access) tbl_busy = EXP_NO;
    if (port_reg(addr, port, offset, oper_copy)) begin
      if (is_sched_reg(offset)) sched_reg_write(port, offset, data);
      else if (is_class_reg(offset)) class_reg_write(admin.cls[port], offset, data);
      else port_reg_write(admin.port[port], offset, data);
      return ok;
    end
    if (data_word(addr) >= 0) begin
      tbl_data_reg[data_word(addr)]  = data;
      tbl_data_mask[data_word(addr)] = entry_mask(data_word(addr));
      return ok;
    end
    case (addr)
      REG_IRQ_STATUS: begin
        irq_status &= ~data;
        if (data[IRQ_COMMIT_ERROR]) irq_error_unknown = 0;
        if (data[IRQ_COMMIT_DONE] && irq_done_exp == EXP_YES) irq_done_exp = EXP_NO;
        if (data[IRQ_TABLE_DONE] && irq_table_exp == EXP_YES) irq_table_exp = EXP_NO;
        if (data[IRQ_LATENT_ERROR]) tsn.latent_irq = ALARM_NO;
      end
      REG_IRQ_ENABLE: irq_enable = data & IRQ_MASK;
      REG_AGE_CTRL: age_en = data[0];
      REG_AGE_PERIOD: age_period_us = data;
      REG_COMMIT_TIME_LO: commit_time[31:0] = data;
      REG_COMMIT_TIME_HI: commit_time[63:32] = data;
      REG_COMMIT_CYCLE: commit_cycle = data;
      REG_COMMIT_CTRL: begin
        if (data[0] && !armed) begin
          if (syncing == EXP_ANY) sync_seen_done();
          arm(now);
        end else if (data[1] && armed) begin
          armed = 0;
        end else if (data[1] && list_refusing && arm_settling()) begin
          cancel_check();
        end
      end
      REG_TBL_CMD: begin
        tbl_cmd_reg = data;
        if (data[TBL_START_BIT]) start_table();
      end
      REG_TBL_INDEX: tbl_index_reg = data[15:0];
      REG_MAX_FRAME_LEN: admin.max_frame_len = data[LEN_W-1:0];
      default: ;
    endcase
    return ok;
  endfunction

  // an APB read as seen on the bus; returns 0 on a mismatch
  function bit apb_read(logic [15:0] addr, longint now, logic [31:0] observed, bit observed_error);
    logic [31:0] exp;
    logic [31:0] mask;
    bit banked;
    int kind;
    int port;
    port_cnt_e idx;
    logic [15:0] offset;
    bit oper_copy;
    bit near_flip;
    ct_model_cfg view;
    advance_time(now);
    kind      = reg_kind(addr, banked);
    // the bench time runs three cycles ahead of the block time, so the design flips a little
    // after the model
    near_flip = (armed && effective < 64'(now + lookup_window_ns)) ||
        now - flip_ns < lookup_window_ns;
    if (kind == 0 || addr[1:0] != 2'b00) begin
      if (!observed_error) begin
        fail($sformatf("read 0x%04x: no pslverr on an unmapped address", addr));
        return 0;
      end
      return 1;
    end
    if (observed_error) begin
      fail($sformatf("read 0x%04x: unexpected pslverr", addr));
      return 0;
    end
    exp  = '0;
    mask = '1;

    if (cnt_reg(addr, port, idx)) return check_counter(port, idx, observed);
    if (class_cnt_reg(addr, port, offset)) return check_class_counter(port, int'(offset), observed);
    if (port_reg(addr, port, offset, oper_copy)) begin
      view = oper_copy ? oper() : admin;
      if (is_sched_reg(offset)) exp = sched_reg_value(view.sched[port], offset);
      else if (is_class_reg(offset)) exp = class_reg_value(view.cls[port], offset);
      else exp = port_reg_value(view.port[port], offset);
      if (oper_copy && near_flip) mask = '0;
    end else if (data_word(addr) >= 0) begin
      if (tbl_busy != EXP_NO) mask = '0;
      else begin
        exp  = tbl_data_reg[data_word(addr)];
        mask = tbl_data_mask[data_word(addr)];
      end
    end else begin
      case (addr)
        REG_ID: exp = CT_ID_VALUE;
        REG_STATUS: begin
          exp = {28'd0, tbl_busy == EXP_YES, syncing == EXP_YES, armed, 1'b1};
          mask = {
            28'hfffffff,
            tbl_busy != EXP_ANY,
            syncing != EXP_ANY,
            !near_flip && !(arm_failed && arm_settling()),
            ready_seen
          };
          if (observed[0]) ready_seen = 1;
        end
        REG_IRQ_STATUS: begin
          exp = irq_status;
          exp[IRQ_COMMIT_DONE] = irq_done_exp == EXP_YES;
          exp[IRQ_TABLE_DONE] = irq_table_exp == EXP_YES;
          mask[IRQ_COMMIT_DONE] = irq_done_exp != EXP_ANY;
          mask[IRQ_TABLE_DONE] = irq_table_exp != EXP_ANY;
          exp[IRQ_LATENT_ERROR] = tsn.latent_irq == ALARM_YES;
          mask[IRQ_LATENT_ERROR] = tsn.latent_irq == ALARM_YES ||
              (tsn.latent_irq == ALARM_NO && !tsn.latent_test_open());
          if (observed[IRQ_LATENT_ERROR] && tsn.latent_irq == ALARM_MAYBE) tsn.latent_irq = ALARM_YES;
          if (arm_settling() || irq_error_unknown) mask[IRQ_COMMIT_ERROR] = 1'b0;
          mask[31:4] = '0;
          if (observed[IRQ_COMMIT_DONE] && irq_done_exp == EXP_ANY) sync_seen_done();
          if (observed[IRQ_TABLE_DONE] && irq_table_exp == EXP_ANY) irq_table_exp = EXP_YES;
        end
        REG_IRQ_ENABLE: exp = irq_enable;
        REG_TIME_LO, REG_TIME_HI, REG_FREE_CELLS: mask = '0;
        REG_AGE_CTRL: exp = {31'd0, age_en};
        REG_AGE_PERIOD: exp = age_period_us;
        REG_COMMIT_TIME_LO: exp = commit_time[31:0];
        REG_COMMIT_TIME_HI: exp = commit_time[63:32];
        REG_COMMIT_CYCLE: exp = commit_cycle;
        REG_COMMIT_CTRL: exp = '0;
        REG_COMMIT_STATUS: begin
          exp = {16'd0, refused_ports, 2'd0, advance_refused, list_refused, last_arm_error,
                 last_done == EXP_YES, syncing == EXP_YES, armed};
          mask = {
            16'hffff,
            (arm_settling() || refusal_unknown) ? 8'h00 : 8'hff,
            2'b11,
            !arm_settling(),
            !arm_settling() && !refusal_unknown,
            !arm_settling() && !refusal_unknown,
            last_done != EXP_ANY,
            syncing != EXP_ANY,
            !near_flip && !(arm_failed && arm_settling())
          };
          if (syncing == EXP_ANY && observed[2] && !observed[1]) sync_seen_done();
        end
        REG_COMMIT_EFF_LO: begin
          exp = effective[31:0];
          if ((!armed && !effective_kept) || near_flip || arm_settling()) mask = '0;
        end
        REG_COMMIT_EFF_HI: begin
          exp = effective[63:32];
          if ((!armed && !effective_kept) || near_flip || arm_settling()) mask = '0;
        end
        REG_COMMIT_COUNT: begin
          exp = commit_count;
          if (near_flip) mask = '0;
        end
        REG_TBL_CMD: begin
          exp  = {tbl_busy == EXP_YES, tbl_cmd_reg[30:0]};
          mask = {tbl_busy != EXP_ANY, 23'd0, 8'hff};
          if (tbl_busy == EXP_ANY && !observed[TBL_START_BIT]) complete_table(rsp_status, -1);
        end
        REG_TBL_INDEX: exp = {16'd0, tbl_index_reg};
        REG_TBL_STATUS: begin
          if (tbl_busy == EXP_ANY && !observed[0])
            complete_table(tbl_status_e'(observed[3:1]), int'(observed[31:16]));
          if (tbl_busy == EXP_ANY) mask = '0;
          else begin
            exp  = {16'(rsp_index), 12'd0, rsp_status, 1'b0};
            mask = {(rsp_index >= 0) ? 16'hffff : 16'h0000, 12'd0, 3'b111, 1'b1};
          end
        end
        REG_MAX_FRAME_LEN: exp = 32'(admin.max_frame_len);
        REG_MAX_FRAME_LEN + REG_OPER_OFFSET: begin
          exp = 32'(oper().max_frame_len);
          if (near_flip) mask = '0;
        end
        default: mask = '0;
      endcase
    end
    if (((observed ^ exp) & mask) != 0) begin
      fail($sformatf(
           "read 0x%04x: 0x%08x, expected 0x%08x under mask 0x%08x", addr, observed, exp, mask));
      return 0;
    end
    return 1;
  endfunction

  // table commands
  function void start_table();
    pending.active = 1;
    pending.tbl    = tbl_id_e'(tbl_cmd_reg[3:0]);
    pending.op     = tbl_op_e'(tbl_cmd_reg[6:4]);
    pending.view   = tbl_cmd_reg[7];
    pending.index  = 32'(tbl_index_reg);
    for (int i = 0; i < TBL_WORDS; i++) pending.data[32*i+:32] = tbl_data_reg[i];
    pending.locked = armed ? EXP_YES :
        (syncing == EXP_ANY || (arm_failed && arm_settling())) ? EXP_ANY : EXP_NO;
    tbl_busy = EXP_ANY;
    irq_table_exp = EXP_ANY;
  endfunction

  // bits of a data word that every entry layout keeps; the rest depend on the next command
  static function logic [31:0] entry_mask(int word);
    logic [TBL_DATA_W-1:0] bits;
    bits = '0;
    bits[$bits(sid_entry_t)-1:0] = '1;
    return bits[32*word+:32];
  endfunction

  function void set_rsp_data(tbl_data_t data, tbl_data_t mask);
    for (int i = 0; i < TBL_WORDS; i++) begin
      tbl_data_reg[i]  = data[32*i+:32];
      tbl_data_mask[i] = mask[32*i+:32];
    end
  endfunction

  // check a slot the design reported and remember it for reads by index
  function void note_slot(bit is_sid, sid_key_t skey, fdb_key_t fkey, int index, bit held);
    int limit;
    int previous;
    limit = is_sid ? SID_SLOTS : FDB_ENTRIES;
    if (index < 0) return;
    previous = is_sid ? (sid_slot.exists(skey) ? sid_slot[skey] : -1) :
        (fdb_slot.exists(fkey) ? fdb_slot[fkey] : -1);
    if (held && previous >= 0 && previous != index) begin
      fail(
          $sformatf(
          "%s insert of a held key: slot %0d, expected %0d", is_sid ? "SID" : "FDB", index, previous
          ));
      return;
    end
    if (index >= limit)
      fail($sformatf("table %s: slot %0d out of range", is_sid ? "SID" : "FDB", index));
    // an insert may relocate one resident to another of its candidate slots and take its place
    if (is_sid) begin
      sid_key_t moved[$];
      foreach (sid_slot[k]) if (sid_slot[k] == index && k != skey) moved.push_back(k);
      foreach (moved[i]) sid_slot.delete(moved[i]);
      if (moved.size() != 0) slots_complete = 0;
      sid_slot[skey] = index;
    end else begin
      fdb_key_t moved[$];
      foreach (fdb_slot[k]) if (fdb_slot[k] == index && k != fkey) moved.push_back(k);
      foreach (moved[i]) fdb_slot.delete(moved[i]);
      fdb_slot[fkey] = index;
    end
  endfunction

  // apply the pending command; obs_status and obs_index come from the design when known
  function void complete_table(tbl_status_e obs_status, int obs_index);
    tbl_status_e st;
    tbl_data_t data;
    tbl_data_t mask;
    sid_entry_t sentry;
    fdb_entry_t fentry;
    ct_model_cfg view_cfg;
    fdb_key_t fkey;
    bit full_allowed;
    bit known;
    bit held;
    if (!pending.active) return;
    pending.active             = 0;
    tbl_busy                   = EXP_NO;
    irq_table_exp              = EXP_YES;
    irq_status[IRQ_TABLE_DONE] = 1'b1;
    known                      = obs_index >= 0;
    st                         = TST_OK;
    rsp_index                  = -1;
    data                       = '0;
    mask                       = '0;
    view_cfg                   = pending.view ? oper() : admin;
    sentry                     = pending.data[$bits(sid_entry_t)-1:0];
    fentry                     = pending.data[$bits(fdb_entry_t)-1:0];
    fkey                       = fdb_key(fentry.mac, fentry.vid);
    full_allowed               = 0;

    if (pending.op inside {TOP_WRITE, TOP_INSERT, TOP_DELETE, TOP_FLUSH} &&
        (pending.tbl inside {TBL_SID, TBL_FDB, TBL_VLAN, TBL_STREAM, TBL_GATE, TBL_GATE_LIST,
                             TBL_METER, TBL_RCVY} ||
         (pending.tbl == TBL_GCL && gcl_built)) &&
        pending.locked != EXP_NO) begin
      if (pending.locked == EXP_YES || (known && obs_status == TST_LOCKED)) begin
        finish_rsp(TST_LOCKED, obs_status, known, int'(pending.index), data, mask);
        return;
      end
    end

    case (pending.tbl)
      TBL_SID: begin
        case (pending.op)
          TOP_INSERT: begin
            if (!admin.sid.exists(sentry.key) && admin.sid.size() >= sid_capacity) full_allowed = 1;
            if (known && obs_status == TST_FULL && full_allowed) st = TST_FULL;
            else begin
              held = admin.sid.exists(sentry.key) || oper().sid.exists(sentry.key);
              admin.sid[sentry.key] = sentry.stream;
              if (known) note_slot(1, sentry.key, '0, obs_index, held);
              else slots_complete = 0;
              rsp_index = sid_slot.exists(sentry.key) ? sid_slot[sentry.key] : -1;
            end
          end
          TOP_DELETE: begin
            if (admin.sid.exists(sentry.key)) admin.sid.delete(sentry.key);
            else st = TST_NOT_FOUND;
          end
          TOP_LOOKUP: begin
            if (view_cfg.sid.exists(sentry.key)) begin
              sentry.stream = view_cfg.sid[sentry.key];
              data[$bits(sid_entry_t)-1:0] = sentry;
              mask[$bits(sid_entry_t)-1:0] = '1;
              rsp_index = sid_slot.exists(sentry.key) ? sid_slot[sentry.key] : -1;
            end else st = TST_NOT_FOUND;
            data[TBL_VALID_BIT] = st == TST_OK;
            mask[TBL_VALID_BIT] = 1'b1;
          end
          TOP_READ: begin
            if (pending.index >= SID_SLOTS) st = TST_BAD_INDEX;
            else begin
              rsp_index = int'(pending.index);
              if (slots_complete) mask[TBL_VALID_BIT] = 1'b1;
              foreach (sid_slot[k]) begin
                if (sid_slot[k] == int'(pending.index) && view_cfg.sid.exists(k)) begin
                  sentry.key    = k;
                  sentry.stream = view_cfg.sid[k];
                  data[$bits(sid_entry_t)-1:0] = sentry;
                  mask[$bits(sid_entry_t)-1:0] = '1;
                  data[TBL_VALID_BIT] = 1'b1;
                  mask[TBL_VALID_BIT] = 1'b1;
                end
              end
            end
          end
          default: st = TST_BAD_OP;
        endcase
      end

      TBL_FDB: begin
        case (pending.op)
          TOP_INSERT: begin
            if (!admin.fdb.exists(fkey) && admin.fdb.size() + learned.size() >= learn_capacity)
              full_allowed = 1;
            if (known && obs_status == TST_FULL && full_allowed) st = TST_FULL;
            else begin
              held = admin.fdb.exists(fkey) || oper().fdb.exists(fkey);
              admin.fdb[fkey] = fentry.ports;
              if (learned.exists(fkey)) learned.delete(fkey);
              if (known) note_slot(0, '0, fkey, obs_index, held);
              rsp_index = fdb_slot.exists(fkey) ? fdb_slot[fkey] : -1;
            end
          end
          TOP_DELETE: begin
            if (admin.fdb.exists(fkey)) admin.fdb.delete(fkey);
            else if (learned.exists(fkey)) learned.delete(fkey);
            else st = TST_NOT_FOUND;
          end
          TOP_LOOKUP: begin
            if (view_cfg.fdb.exists(fkey)) begin
              fentry.is_static = 1'b1;
              fentry.ports     = view_cfg.fdb[fkey];
            end else if (learned.exists(fkey) && !admin.fdb.exists(fkey)) begin
              fentry.is_static = 1'b0;
              fentry.ports     = port_mask_t'(1) << learned[fkey].port;
            end else st = TST_NOT_FOUND;
            if (st == TST_OK) begin
              data[$bits(fdb_entry_t)-1:0] = fentry;
              mask[$bits(fdb_entry_t)-1:0] = '1;
              rsp_index = fdb_slot.exists(fkey) ? fdb_slot[fkey] : -1;
            end
            data[TBL_VALID_BIT] = st == TST_OK;
            mask[TBL_VALID_BIT] = 1'b1;
          end
          TOP_READ: begin
            if (pending.index >= FDB_ENTRIES) st = TST_BAD_INDEX;
            else rsp_index = int'(pending.index);
          end
          TOP_FLUSH: begin
            foreach (learned[k]) begin
              if (fentry.ports == '0 || fentry.ports[learned[k].port]) learned.delete(k);
            end
          end
          default: st = TST_BAD_OP;
        endcase
      end

      TBL_VLAN: begin
        if (pending.index >= NUM_VLANS) st = TST_BAD_INDEX;
        else if (pending.op == TOP_WRITE) begin
          admin.vlan[pending.index] = pending.data[$bits(vlan_entry_t)-1:0];
        end else if (pending.op == TOP_READ) begin
          data[$bits(vlan_entry_t)-1:0] = view_cfg.vlan[pending.index];
          mask[$bits(vlan_entry_t)-1:0] = '1;
        end else st = TST_BAD_OP;
        if (st == TST_OK) rsp_index = int'(pending.index);
      end

      TBL_GCL: begin
        st = gcl_command(view_cfg, data, mask);
        if (st == TST_OK) rsp_index = int'(pending.index);
      end

      TBL_STREAM: begin
        if (pending.index >= NUM_STREAMS) st = TST_BAD_INDEX;
        else if (pending.op == TOP_WRITE) begin
          admin.stream[pending.index] = pending.data[$bits(stream_cfg_t)-1:0];
          tsn.stream_changed[int'(pending.index)] = 1;
        end else if (pending.op == TOP_READ) begin
          data[$bits(stream_cfg_t)-1:0] = view_cfg.stream[pending.index];
          mask[$bits(stream_cfg_t)-1:0] = '1;
        end else st = TST_BAD_OP;
        if (st == TST_OK) rsp_index = int'(pending.index);
      end

      TBL_GATE, TBL_GATE_LIST, TBL_METER, TBL_RCVY, TBL_STREAM_CNT, TBL_RCVY_CNT: begin
        st = tsn.table_command(pending.tbl, pending.op, pending.view, pending.index, pending.data,
                               data, mask);
        if (known && obs_status == TST_BAD_OP && tsn.probing) begin
          st   = TST_BAD_OP;
          mask = '0;
        end
        if (st == TST_OK) rsp_index = int'(pending.index);
      end

      default: st = TST_BAD_OP;
    endcase
    finish_rsp(st, obs_status, known, rsp_index, data, mask);
  endfunction

  function void finish_rsp(tbl_status_e st, tbl_status_e obs_status, bit known, int index,
                           tbl_data_t data, tbl_data_t mask);
    rsp_status = st;
    rsp_index  = index;
    if (known && obs_status != st)
      fail($sformatf(
           "table %s %s: status %s, expected %s",
           pending.tbl.name(),
           pending.op.name(),
           obs_status.name(),
           st.name()
           ));
    if (pending.op inside {TOP_READ, TOP_LOOKUP}) set_rsp_data(data, mask);
  endfunction

  // the entry a lookup at time t may see: early and late bracket a race with learning or aging
  function void learned_at(fdb_key_t key, longint t, output bit early_valid,
                           output port_t early_port, output bit late_valid,
                           output port_t late_port);
    learn_entry_t e;
    longint period;
    early_valid = 0;
    early_port  = '0;
    late_valid  = 0;
    late_port   = '0;
    if (!learned.exists(key)) return;
    e = learned[key];
    if (t + lookup_window_ns < e.since_ns) begin
      early_valid = e.prev_valid;
      early_port  = e.prev_port;
      late_valid  = e.prev_valid;
      late_port   = e.prev_port;
    end else if (t >= e.visible_ns) begin
      early_valid = 1;
      early_port  = e.port;
      late_valid  = 1;
      late_port   = e.port;
    end else begin
      early_valid = e.prev_valid;
      early_port  = e.prev_port;
      late_valid  = 1;
      late_port   = e.port;
    end

    // aging removes an entry between three and four periods after its last refresh
    if (age_en) begin
      period = longint'(age_period_us) * 1000;
      if (t > e.refresh_ns + 4 * period + lookup_window_ns) begin
        early_valid = 0;
        late_valid  = 0;
      end else if (t + lookup_window_ns >= e.sure_ns + 3 * period) begin
        late_valid = 0;
      end
    end
  endfunction

  // an uncertain learn comes from a frame that may have been dropped, so its entry stays in doubt
  // until a certain learn confirms it
  function void learn(fdb_key_t key, port_t port, longint first_ns, longint last_ns,
                      bit uncertain = 0);
    learn_entry_t e;
    expect_e present;
    port_t old_port;
    bit early_valid;
    port_t early_port;
    bit late_valid;
    port_t late_port;
    learned_at(key, last_ns, early_valid, early_port, late_valid, late_port);
    if (early_valid && late_valid && early_port == late_port) present = EXP_YES;
    else if (!early_valid && !late_valid) present = EXP_NO;
    else present = EXP_ANY;
    old_port = late_valid ? late_port : early_port;
    if (present != EXP_NO && old_port == port && learned.exists(key)) begin
      if (uncertain) return;
      learned[key].refresh_ns = last_ns;
      if (!refresh_may_drop) learned[key].sure_ns = last_ns;
      if (learned[key].visible_ns > last_ns + learn_latency_ns)
        learned[key].visible_ns = last_ns + learn_latency_ns;
      return;
    end

    // a new or moved address can fail when the table is crowded or the learn queue overflows
    while (recent_learns.size() > 0 && recent_learns[0] + learn_burst_ns < last_ns)
    void'(recent_learns.pop_front());
    recent_learns.push_back(last_ns);
    if ((!learned.exists(
            key
        ) && learned.size() >= learn_capacity) || recent_learns.size() > learn_queue_depth) begin
      count(int'(port), CNT_LEARN_FAIL, 0, 1);
      uncertain = 1;
    end
    e.port       = port;
    e.since_ns   = first_ns;
    e.visible_ns = uncertain ? NEVER_NS : last_ns + learn_latency_ns;
    e.refresh_ns = last_ns;
    e.sure_ns    = last_ns;
    e.prev_valid = present == EXP_YES;
    e.prev_port  = old_port;
    learned[key] = e;
  endfunction

  // destination lookup of one address; early and late bracket a race with learning or aging
  function void fdb_dest(ct_model_cfg cfg, mac_t da, vid_t vid, longint t, output port_mask_t early,
                         output port_mask_t late);
    fdb_key_t key;
    bit early_valid;
    port_t early_port;
    bit late_valid;
    port_t late_port;
    key = fdb_key(da, vid);
    if (cfg.fdb.exists(key)) begin
      early = cfg.fdb[key];
      late  = early;
      return;
    end
    learned_at(key, t, early_valid, early_port, late_valid, late_port);
    if (admin.fdb.exists(key)) begin
      early_valid = 0;
      late_valid  = 0;
    end
    early = early_valid ? port_mask_t'(1) << early_port : '1;
    late  = late_valid ? port_mask_t'(1) << late_port : '1;
  endfunction

  function sid_key_t base_key(sid_method_e method, mac_t mac, vid_t vid);
    sid_key_t k;
    k        = '0;
    k.method = method;
    k.mac    = mac;
    k.vid    = vid;
    return k;
  endfunction

  // stream identification in falling precedence
  function bit identify(ct_model_cfg cfg, const ref ct_hdr_t h, input vid_t vid,
                        output stream_t stream, output sid_method_e method);
    sid_key_t k;
    stream = '0;
    method = SID_METHOD_IP;
    if (h.ip_valid) begin
      k          = base_key(SID_METHOD_IP, h.da, vid);
      k.ipv6     = h.ipv6;
      k.src_ip   = h.src_ip;
      k.dst_ip   = h.dst_ip;
      k.dscp     = h.dscp;
      k.protocol = h.protocol;
      if (h.l4_valid) begin
        k.src_port = h.src_port;
        k.dst_port = h.dst_port;
      end
      if (cfg.sid.exists(k)) begin
        stream = cfg.sid[k];
        return 1;
      end
    end
    k = base_key(SID_METHOD_DEST, h.da, vid);
    if (cfg.sid.exists(k)) begin
      stream = cfg.sid[k];
      method = SID_METHOD_DEST;
      return 1;
    end
    k = base_key(SID_METHOD_SOURCE, h.sa, vid);
    if (cfg.sid.exists(k)) begin
      stream = cfg.sid[k];
      method = SID_METHOD_SOURCE;
      return 1;
    end
    return 0;
  endfunction

  // the bytes of one copy after the egress edits
  static function byte_q_t edit(
      const ref byte_q_t f, input ct_hdr_t h, input bit untag, input bit rewrite, input mac_t rw_da,
      input pcp_t pcp, input logic dei, input vid_t vid, input bit rtag_out, input seq_t seq);
    byte_q_t out;
    int rtag_at;
    logic [15:0] tci;
    out = f;
    tci = {pcp, dei, vid};
    if (rewrite) begin
      for (int i = 0; i < 6; i++) out[i] = rw_da[8*(5-i)+:8];
    end
    rtag_at = h.type_offset - (h.rtag ? RTAG_BYTES : 0);
    if (untag) begin
      if (h.tags > 0) begin
        for (int i = 0; i < VLAN_TAG_BYTES; i++) out.delete(12);
        rtag_at -= VLAN_TAG_BYTES;
      end
    end else if (h.tags > 0) begin
      ct_frame::put16(out, 14, tci);
    end else begin
      out = ct_frame::add_vlan(out, ETH_TPID_CTAG, pcp, dei, vid);
      rtag_at += VLAN_TAG_BYTES;
    end
    if (h.rtag && !rtag_out) begin
      for (int i = 0; i < RTAG_BYTES; i++) out.delete(rtag_at);
    end else if (h.rtag && rtag_out) begin
      ct_frame::put16(out, rtag_at + 4, seq);
    end else if (!h.rtag && rtag_out) begin
      out.insert(rtag_at, seq[7:0]);
      out.insert(rtag_at, seq[15:8]);
      out.insert(rtag_at, 8'h00);
      out.insert(rtag_at, 8'h00);
      out.insert(rtag_at, ETH_TYPE_RTAG[7:0]);
      out.insert(rtag_at, ETH_TYPE_RTAG[15:8]);
    end
    return out;
  endfunction

  // a fragment discarded after ready rises
  function void rx_abort(int port, int bytes);
    count(port, CNT_RX_FRAMES, 1, 1);
    count(port, CNT_RX_BYTES, longint'(bytes), longint'(bytes));
    count(port, CNT_DROP_ABORTED, 1, 1);
  endfunction

  // the fate of one received frame; first_ns and last_ns are the block times of its first and
  // last beat
  function ct_prediction rx_frame(int port, byte_q_t f, bit mac_error, longint first_ns,
                                  longint last_ns);
    ct_prediction p;
    ct_model_cfg cfg;
    ct_hdr_t h;
    int limit;
    bit has_tag;
    vid_t vid;
    pcp_t pcp;
    logic dei;
    stream_cfg_t scfg;
    vlan_entry_t ventry;
    port_mask_t early;
    port_mask_t late;
    port_mask_t dest_early;
    port_mask_t dest_late;
    seq_t seq;
    tsn_result_t tsn_result;
    pcp_t class_pcp;
    advance_time(first_ns);
    cfg         = cfg_at(first_ns);
    p           = new();
    p.frame_id  = ++frame_count;
    p.in_port   = port;
    p.reason    = DROP_NONE;
    p.no_buffer = may_lack_buffer;
    count(port, CNT_RX_FRAMES, 1, 1);
    count(port, CNT_RX_BYTES, longint'(f.size()), longint'(f.size()));

    // receive checks
    limit = int'(cfg.max_frame_len);
    if (limit > MAX_FRAME_BYTES) limit = MAX_FRAME_BYTES;
    if (mac_error) p.reason = DROP_MAC_ERROR;
    else if (f.size() < MIN_FRAME_BYTES || f.size() > limit) p.reason = DROP_LENGTH;
    if (p.dropped()) return drop(p);

    // classification
    h              = ct_frame::parse(f);
    has_tag        = h.tags > 0;
    vid            = (has_tag && h.vid[0] != 0) ? h.vid[0] : cfg.port[port].pvid;
    pcp            = has_tag ? h.pcp[0] : cfg.port[port].default_pcp;
    dei            = has_tag ? h.dei[0] : 1'b0;
    p.vid          = vid;
    p.pcp          = pcp;
    p.stream_valid = identify(cfg, h, vid, p.stream, p.method);
    scfg           = p.stream_valid ? cfg.stream[p.stream] : '0;
    ventry         = cfg.vlan[vid];

    seq            = h.rtag ? h.rtag_seq : '0;

    // ingress filter, stream filter, destination set
    if (cfg.port[port].vlan_filter_en && !ventry.member[port]) begin
      p.reason = DROP_VLAN_FILTER;
      return drop(p);
    end
    if (p.stream_valid && tsn.sdu_drop(int'(p.stream), scfg, first_ns, f.size())) begin
      p.reason = DROP_SDU;
      return drop(p);
    end
    tsn_result = '{reason: DROP_NONE, ipv_valid: 0, ipv: '0, yellow: 0, seq_valid: h.rtag,
                   seq: seq, split: '0};
    if (p.stream_valid) begin
      tsn_result = tsn.decide(int'(p.stream), scfg, first_ns, last_ns, f.size(), dei, h.rtag,
                              h.rtag_seq);
      while (tsn.warnings.size() != 0) fail(tsn.warnings.pop_front());
      seq = tsn_result.seq_valid ? tsn_result.seq : '0;
      if (tsn_result.reason != DROP_NONE) begin
        p.reason = tsn_result.reason;
        return drop(p);
      end
    end
    class_pcp = tsn_result.ipv_valid ? tsn_result.ipv : pcp;
    fdb_dest(cfg, h.da, vid, first_ns, early, late);
    early |= tsn_result.split;
    late |= tsn_result.split;
    dest_early = early & ventry.member & ~(port_mask_t'(1) << port);
    dest_late  = late & ventry.member & ~(port_mask_t'(1) << port);
    p.dest     = dest_early | dest_late;
    if (p.dest == '0) begin
      p.reason = DROP_NO_DEST;
      return drop(p);
    end
    p.pass_uncertain = dest_early == '0 || dest_late == '0;
    if (p.pass_uncertain) count(port, CNT_DROP_NO_DEST, 0, 1);
    if (p.no_buffer) count(port, CNT_DROP_NO_BUFFER, 0, 1);
    if (p.pass_uncertain || p.no_buffer) count(port, CNT_RX_PASSED, 0, 1);
    else count(port, CNT_RX_PASSED, 1, 1);

    // learning
    if (cfg.port[port].learn_en && !h.sa[40] && !admin.fdb.exists(
            fdb_key(h.sa, vid)
        ) && !oper().fdb.exists(
            fdb_key(h.sa, vid)
        )) begin
      learn(fdb_key(h.sa, vid), port_t'(port), first_ns, last_ns, p.pass_uncertain || p.no_buffer);
      p.learned = 1;
    end

    // copies
    for (int q = 0; q < NUM_PORTS; q++) begin
      ct_copy c;
      bit rewrite;
      if (!p.dest[q]) continue;
      rewrite = p.stream_valid && scfg.rewrite_en;
      c = new();
      c.frame_id = p.frame_id;
      c.in_port = port;
      c.out_port = q;
      c.first_ns = first_ns;
      c.tc = cfg.port[q].prio_map[class_pcp];
      c.preempt = cfg.port[q].tc_preempt[c.tc];
      c.optional = !(dest_early[q] && dest_late[q]) || p.no_buffer;
      c.may_drop = may_drop_ports[q];
      c.da = rewrite ? scfg.rw_da : h.da;
      c.sa = h.sa;
      c.tags = ventry.untagged[q] ? (h.tags > 0 ? h.tags - 1 : 0) : (h.tags > 0 ? h.tags : 1);
      c.vid = ventry.untagged[q] ? h.vid[1] : (rewrite ? scfg.rw_vid : vid);
      c.pcp = ventry.untagged[q] ? h.pcp[1] : (rewrite ? scfg.rw_pcp : pcp);
      c.dei = ventry.untagged[q] ? h.dei[1] : (dei | tsn_result.yellow);
      c.rtag = p.stream_valid ? scfg.rtag_ports[q] : h.rtag;
      c.seq = seq;
      c.bytes = edit(f, h, ventry.untagged[q], rewrite, scfg.rw_da, c.pcp, dei | tsn_result.yellow,
                     c.vid, c.rtag, seq);
      if (overrun(cfg_at(last_ns), c)) continue;
      p.copies.push_back(c);
    end
    return p;
  endfunction

  // a frame that may also have lost its buffer is counted under either reason
  function ct_prediction drop(ct_prediction p);
    longint lo;
    lo = (p.no_buffer && p.reason != DROP_MAC_ERROR && p.reason != DROP_LENGTH) ? 0 : 1;
    if (lo == 0) count(p.in_port, CNT_DROP_NO_BUFFER, 0, 1);
    case (p.reason)
      DROP_MAC_ERROR: count(p.in_port, CNT_DROP_MAC_ERROR, 1, 1);
      DROP_LENGTH: count(p.in_port, CNT_DROP_LENGTH, 1, 1);
      DROP_VLAN_FILTER: count(p.in_port, CNT_DROP_VLAN_FILTER, lo, 1);
      DROP_NO_DEST: count(p.in_port, CNT_DROP_NO_DEST, lo, 1);
      DROP_SDU: count(p.in_port, CNT_DROP_SDU, lo, 1);
      DROP_GATE_CLOSED: count(p.in_port, CNT_DROP_GATE_CLOSED, lo, 1);
      DROP_METER_RED: count(p.in_port, CNT_DROP_METER_RED, lo, 1);
      DROP_SEQ_DISCARD: count(p.in_port, CNT_DROP_SEQ_DISCARD, lo, 1);
      default:
      fail($sformatf("frame %0d: drop reason %s not modelled", p.frame_id, p.reason.name()));
    endcase
    return p;
  endfunction

  // counters
  function void counter_range(int port, port_cnt_e idx, output longint lo, output longint hi);
    lo = cnt_lo[port][idx];
    hi = cnt_hi[port][idx];
  endfunction

  function bit check_counter(int port, port_cnt_e idx, logic [31:0] observed);
    longint lo;
    longint hi;
    longint value;
    lo = cnt_lo[port][idx];
    hi = cnt_hi[port][idx];

    // counters wrap at 32 bits, so the observation is placed at or above the lower bound
    value = (lo & ~longint'(32'hffffffff)) | longint'(observed);
    if (value < lo) value += longint'(1) << 32;
    if (value > hi) begin
      fail($sformatf("port %0d %s: %0d, expected %0d..%0d", port, idx.name(), observed, lo, hi));
      return 0;
    end
    return 1;
  endfunction

  function int error_count();
    return errors.size();
  endfunction

  `include "ct_model_sched_regs.svh"

endclass
