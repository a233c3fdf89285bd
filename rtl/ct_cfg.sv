`include "ct_assert.svh"

module ct_cfg
  import ct_pkg::*;
#(
    localparam int unsigned CNT_IDX_W = $clog2(NUM_PORT_CNT)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  APB_AW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o,

    input  time_t                                     now_i,
    input  logic                                      time_step_i,
    input  logic                                      init_done_i,
    output logic                                      ready_o,
    output port_cfg_t  [NUM_PORTS-1:0]                port_cfg_o,
    output port_cfg_t  [          1:0][NUM_PORTS-1:0] port_cfg_bank_o,
    output glob_cfg_t                                 glob_cfg_o,
    output sched_cfg_t [          1:0][NUM_PORTS-1:0] sched_cfg_bank_o,
    output logic       [NUM_PORTS-1:0]                sched_written_o,
    output class_cfg_t [NUM_PORTS-1:0]                class_cfg_o,

    output logic        ver_o,
    output logic        flip_o,
    output logic        commit_pending_o,
    output time_t       commit_eff_o,
    output logic        commit_cancel_o,
    input  logic        latent_error_i,
    input  logic  [1:0] ver_busy_i,
    output logic        sync_req_o,
    input  logic        sync_done_i,

    output logic     tbl_req_valid_o,
    output tbl_req_t tbl_req_o,
    input  logic     tbl_req_ready_i,
    input  logic     tbl_rsp_valid_i,
    input  tbl_rsp_t tbl_rsp_i,

    input cell_cnt_t free_count_i,

    output logic                      cnt_rd_en_o,
    output logic [PORT_W+CNT_IDX_W:0] cnt_rd_addr_o,
    input  cnt_t                      cnt_rd_data_i
);

  localparam int unsigned WORD_W = $clog2(TBL_WORDS);
  localparam int unsigned BYTE_SEL_W = $clog2(APB_DW / 8);
  localparam int unsigned HALF_W = TIME_W / 2;

  // register map
  localparam logic [APB_AW-1:0] ADDR_ID = 'h0000;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 'h0004;
  localparam logic [APB_AW-1:0] ADDR_IRQ_STATUS = 'h0008;
  localparam logic [APB_AW-1:0] ADDR_IRQ_ENABLE = 'h000c;
  localparam logic [APB_AW-1:0] ADDR_TIME_LO = 'h0010;
  localparam logic [APB_AW-1:0] ADDR_TIME_HI = 'h0014;
  localparam logic [APB_AW-1:0] ADDR_FREE_CELLS = 'h0018;
  localparam logic [APB_AW-1:0] ADDR_AGE_CTRL = 'h0020;
  localparam logic [APB_AW-1:0] ADDR_AGE_PERIOD = 'h0024;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_TIME_LO = 'h0040;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_TIME_HI = 'h0044;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_CYCLE = 'h0048;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_CTRL = 'h004c;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_STATUS = 'h0050;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_EFF_LO = 'h0054;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_EFF_HI = 'h0058;
  localparam logic [APB_AW-1:0] ADDR_COMMIT_COUNT = 'h005c;
  localparam logic [APB_AW-1:0] ADDR_TBL_CMD = 'h0080;
  localparam logic [APB_AW-1:0] ADDR_TBL_INDEX = 'h0084;
  localparam logic [APB_AW-1:0] ADDR_TBL_STATUS = 'h0088;
  localparam logic [APB_AW-1:0] ADDR_TBL_DATA = 'h00c0;
  localparam logic [APB_AW-1:0] ADDR_MAX_FRAME_LEN = 'h0200;
  localparam logic [APB_AW-1:0] ADDR_PORT_BASE = 'h1000;
  localparam logic [APB_AW-1:0] ADDR_CNT_BASE = 'h2000;
  localparam logic [APB_AW-1:0] ADDR_CLASS_CNT_BASE = 'h2400;
  localparam int unsigned CLASS_CNT_STRIDE = 'h40;
  localparam int unsigned OPER_OFFSET = 'h80;
  localparam int unsigned PORT_STRIDE = 'h100;
  localparam int unsigned CNT_STRIDE = 'h80;
  localparam int unsigned PORT_VLAN_OFFSET = 'h00;
  localparam int unsigned PORT_SPEED_OFFSET = 'h04;
  localparam int unsigned PORT_PRIO_MAP_OFFSET = 'h08;
  localparam int unsigned PORT_PREEMPT_OFFSET = 'h0c;
  localparam int unsigned PORT_QUEUE_LIMIT_OFFSET = 'h10;
  localparam int unsigned PORT_LIMIT_OFFSET = 'h14;
  localparam int unsigned PORT_GCL_LEN_OFFSET = 'h18;
  localparam int unsigned PORT_CYCLE_TIME_OFFSET = 'h1c;
  localparam int unsigned PORT_CYCLE_EXT_OFFSET = 'h20;
  localparam int unsigned PORT_HOLD_ADV_OFFSET = 'h24;
  localparam int unsigned PORT_REL_ADV_OFFSET = 'h28;
  localparam int unsigned PORT_CBS_CTRL_OFFSET = 'h2c;
  localparam int unsigned PORT_MAX_SDU_OFFSET = 'h40;
  localparam int unsigned PORT_CBS_OFFSET = 'h60;
  localparam int unsigned CBS_REG_W = 2;

  // reset values
  localparam logic [APB_DW-1:0] ID_VALUE = 32'h4354_0100;
  localparam int unsigned NUM_10G_PORTS = 2;
  localparam vid_t RESET_PVID = VID_W'(1);
  localparam cell_cnt_t RESET_QUEUE_LIMIT = CELL_CNT_W'(512);
  localparam cell_cnt_t RESET_PORT_LIMIT = CELL_CNT_W'(1536);
  localparam len_t RESET_MAX_FRAME_LEN = LEN_W'(1522);
  localparam logic [APB_DW-1:0] RESET_AGE_PERIOD_US = 1_000_000;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_TIME_LO,
    REG_TIME_HI,
    REG_FREE_CELLS,
    REG_AGE_CTRL,
    REG_AGE_PERIOD,
    REG_COMMIT_TIME_LO,
    REG_COMMIT_TIME_HI,
    REG_COMMIT_CYCLE,
    REG_COMMIT_CTRL,
    REG_COMMIT_STATUS,
    REG_COMMIT_EFF_LO,
    REG_COMMIT_EFF_HI,
    REG_COMMIT_COUNT,
    REG_TBL_CMD,
    REG_TBL_INDEX,
    REG_TBL_STATUS,
    REG_TBL_DATA,
    REG_MAX_FRAME_LEN,
    REG_PORT_VLAN,
    REG_PORT_SPEED,
    REG_PORT_PRIO_MAP,
    REG_PORT_PREEMPT,
    REG_PORT_QUEUE_LIMIT,
    REG_PORT_LIMIT,
    REG_PORT_GCL_LEN,
    REG_PORT_CYCLE_TIME,
    REG_PORT_CYCLE_EXT,
    REG_PORT_HOLD_ADV,
    REG_PORT_REL_ADV,
    REG_PORT_CBS_CTRL,
    REG_PORT_MAX_SDU,
    REG_PORT_CBS_IDLE,
    REG_PORT_CBS_SEND,
    REG_PORT_CBS_HI,
    REG_PORT_CBS_LO,
    REG_COUNTER,
    REG_CLASS_COUNTER
  } reg_e;

  typedef struct packed {
    reg_e              id;
    logic              oper;
    port_t             port;
    logic [WORD_W-1:0] word;
  } reg_sel_t;

  // register layouts
  typedef struct packed {
    logic table_done;
    logic latent_error;
    logic commit_error;
    logic commit_done;
  } irq_t;

  typedef struct packed {
    logic [27:0] reserved;
    logic        table_busy;
    logic        syncing;
    logic        armed;
    logic        ready;
  } status_reg_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        cancel;
    logic        arm;
  } commit_ctrl_reg_t;

  typedef struct packed {
    logic [27:0] reserved;
    logic        last_error;
    logic        last_done;
    logic        syncing;
    logic        armed;
  } commit_status_reg_t;

  typedef struct packed {
    logic        start;
    logic [22:0] reserved;
    logic        view;
    tbl_op_e     op;
    tbl_id_e     tbl;
  } tbl_cmd_reg_t;

  typedef struct packed {
    logic [TBL_INDEX_W-1:0] index;
    logic [11:0]            reserved;
    tbl_status_e            status;
    logic                   busy;
  } tbl_status_reg_t;

  typedef struct packed {
    logic [16:0] reserved_hi;
    tc_t         tc1;
    logic [2:0]  reserved_en1;
    logic        enable1;
    logic        reserved_tc0;
    tc_t         tc0;
    logic [2:0]  reserved_en0;
    logic        enable0;
  } cbs_ctrl_reg_t;

  typedef struct packed {
    logic [13:0] reserved_hi;
    logic        learn_en;
    logic        vlan_filter_en;
    logic        reserved_lo;
    pcp_t        default_pcp;
    vid_t        pvid;
  } port_vlan_reg_t;

  function automatic port_cfg_t port_reset(input int unsigned port);
    port_cfg_t cfg;
    cfg             = '0;
    cfg.pvid        = RESET_PVID;
    cfg.learn_en    = 1'b1;
    cfg.speed       = (port < NUM_10G_PORTS) ? SPEED_10G : SPEED_1G;
    cfg.queue_limit = RESET_QUEUE_LIMIT;
    cfg.port_limit  = RESET_PORT_LIMIT;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      cfg.prio_map[tc] = TC_W'(tc);
    end
    return cfg;
  endfunction

  function automatic reg_sel_t decode(input logic [APB_AW-1:0] addr);
    reg_sel_t sel;
    logic [$clog2(OPER_OFFSET)-1:0] offset;
    sel      = '0;
    sel.id   = REG_NONE;
    sel.word = addr[BYTE_SEL_W+:WORD_W];
    sel.port = addr[$clog2(PORT_STRIDE)+:PORT_W];
    offset   = addr[$clog2(OPER_OFFSET)-1:0];
    if (addr[BYTE_SEL_W-1:0] == '0) begin
      unique case (addr)
        ADDR_ID: sel.id = REG_ID;
        ADDR_STATUS: sel.id = REG_STATUS;
        ADDR_IRQ_STATUS: sel.id = REG_IRQ_STATUS;
        ADDR_IRQ_ENABLE: sel.id = REG_IRQ_ENABLE;
        ADDR_TIME_LO: sel.id = REG_TIME_LO;
        ADDR_TIME_HI: sel.id = REG_TIME_HI;
        ADDR_FREE_CELLS: sel.id = REG_FREE_CELLS;
        ADDR_AGE_CTRL: sel.id = REG_AGE_CTRL;
        ADDR_AGE_PERIOD: sel.id = REG_AGE_PERIOD;
        ADDR_COMMIT_TIME_LO: sel.id = REG_COMMIT_TIME_LO;
        ADDR_COMMIT_TIME_HI: sel.id = REG_COMMIT_TIME_HI;
        ADDR_COMMIT_CYCLE: sel.id = REG_COMMIT_CYCLE;
        ADDR_COMMIT_CTRL: sel.id = REG_COMMIT_CTRL;
        ADDR_COMMIT_STATUS: sel.id = REG_COMMIT_STATUS;
        ADDR_COMMIT_EFF_LO: sel.id = REG_COMMIT_EFF_LO;
        ADDR_COMMIT_EFF_HI: sel.id = REG_COMMIT_EFF_HI;
        ADDR_COMMIT_COUNT: sel.id = REG_COMMIT_COUNT;
        ADDR_TBL_CMD: sel.id = REG_TBL_CMD;
        ADDR_TBL_INDEX: sel.id = REG_TBL_INDEX;
        ADDR_TBL_STATUS: sel.id = REG_TBL_STATUS;
        ADDR_MAX_FRAME_LEN: sel.id = REG_MAX_FRAME_LEN;
        ADDR_MAX_FRAME_LEN + APB_AW'(OPER_OFFSET): begin
          sel.id   = REG_MAX_FRAME_LEN;
          sel.oper = 1'b1;
        end
        default: begin
          if ((addr & ~APB_AW'(TBL_WORDS * APB_DW / 8 - 1)) == ADDR_TBL_DATA) begin
            sel.id = REG_TBL_DATA;
          end else if ((addr & ~APB_AW'(NUM_PORTS * PORT_STRIDE - 1)) == ADDR_PORT_BASE) begin
            sel.oper = addr[$clog2(OPER_OFFSET)];
            unique case (32'(offset))
              PORT_VLAN_OFFSET: sel.id = REG_PORT_VLAN;
              PORT_SPEED_OFFSET: sel.id = REG_PORT_SPEED;
              PORT_PRIO_MAP_OFFSET: sel.id = REG_PORT_PRIO_MAP;
              PORT_PREEMPT_OFFSET: sel.id = REG_PORT_PREEMPT;
              PORT_QUEUE_LIMIT_OFFSET: sel.id = REG_PORT_QUEUE_LIMIT;
              PORT_LIMIT_OFFSET: sel.id = REG_PORT_LIMIT;
              PORT_GCL_LEN_OFFSET: sel.id = REG_PORT_GCL_LEN;
              PORT_CYCLE_TIME_OFFSET: sel.id = REG_PORT_CYCLE_TIME;
              PORT_CYCLE_EXT_OFFSET: sel.id = REG_PORT_CYCLE_EXT;
              PORT_HOLD_ADV_OFFSET: sel.id = REG_PORT_HOLD_ADV;
              PORT_REL_ADV_OFFSET: sel.id = REG_PORT_REL_ADV;
              PORT_CBS_CTRL_OFFSET: sel.id = REG_PORT_CBS_CTRL;
              default: begin
                if (32'(offset) >= PORT_CBS_OFFSET) begin
                  unique case (sel.word[CBS_REG_W-1:0])
                    2'd0: sel.id = REG_PORT_CBS_IDLE;
                    2'd1: sel.id = REG_PORT_CBS_SEND;
                    2'd2: sel.id = REG_PORT_CBS_HI;
                    default: sel.id = REG_PORT_CBS_LO;
                  endcase
                end else if (32'(offset) >= PORT_MAX_SDU_OFFSET) begin
                  sel.id = REG_PORT_MAX_SDU;
                end else begin
                  sel.id = REG_NONE;
                end
              end
            endcase
          end else if ((addr & ~APB_AW'(NUM_PORTS * CNT_STRIDE - 1)) == ADDR_CNT_BASE) begin
            sel.port = addr[$clog2(CNT_STRIDE)+:PORT_W];
            if (32'(addr[BYTE_SEL_W+:CNT_IDX_W]) < NUM_PORT_CNT) begin
              sel.id = REG_COUNTER;
            end
          end else if ((addr & ~APB_AW'(NUM_PORTS * CLASS_CNT_STRIDE - 1)) == ADDR_CLASS_CNT_BASE) begin
            sel.port = addr[$clog2(CLASS_CNT_STRIDE)+:PORT_W];
            sel.id   = REG_CLASS_COUNTER;
          end
        end
      endcase
    end
    return sel;
  endfunction

  function automatic logic read_only(input reg_e id, input logic oper);
    return oper || (id inside {REG_ID, REG_STATUS, REG_TIME_LO, REG_TIME_HI,
        REG_FREE_CELLS, REG_COMMIT_STATUS, REG_COMMIT_EFF_LO, REG_COMMIT_EFF_HI,
        REG_COMMIT_COUNT, REG_TBL_STATUS, REG_COUNTER, REG_CLASS_COUNTER});
  endfunction

  function automatic logic staged(input reg_e id);
    return id inside {REG_COMMIT_TIME_LO, REG_COMMIT_TIME_HI, REG_COMMIT_CYCLE,
        REG_MAX_FRAME_LEN, REG_PORT_VLAN, REG_PORT_SPEED, REG_PORT_PRIO_MAP,
        REG_PORT_PREEMPT, REG_PORT_QUEUE_LIMIT, REG_PORT_LIMIT} || sched_reg(id) || class_reg(id);
  endfunction

  function automatic logic class_reg(input reg_e id);
    return id inside {REG_PORT_CBS_CTRL, REG_PORT_MAX_SDU, REG_PORT_CBS_IDLE, REG_PORT_CBS_SEND,
        REG_PORT_CBS_HI, REG_PORT_CBS_LO};
  endfunction

  function automatic logic [APB_DW-1:0] class_read(input class_cfg_t cfg, input reg_e id,
                                                   input logic [WORD_W-1:0] word);
    cbs_ctrl_reg_t ctrl;
    logic shaper;
    ctrl         = '0;
    ctrl.enable0 = cfg.shaper[0].enable;
    ctrl.tc0     = cfg.shaper[0].tc;
    ctrl.enable1 = cfg.shaper[1].enable;
    ctrl.tc1     = cfg.shaper[1].tc;
    shaper       = word[CBS_REG_W];
    unique case (id)
      REG_PORT_CBS_CTRL: return ctrl;
      REG_PORT_MAX_SDU: return APB_DW'(cfg.max_sdu[word[TC_W-1:0]]);
      REG_PORT_CBS_IDLE: return APB_DW'(cfg.shaper[shaper].idle_slope);
      REG_PORT_CBS_SEND: return APB_DW'(cfg.shaper[shaper].send_slope);
      REG_PORT_CBS_HI: return APB_DW'(cfg.shaper[shaper].hi_credit);
      REG_PORT_CBS_LO: return APB_DW'(cfg.shaper[shaper].lo_credit);
      default: return '0;
    endcase
  endfunction

  // reserved bits of a written value are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic class_cfg_t class_write(input class_cfg_t cfg, input reg_e id,
                                             input logic [WORD_W-1:0] word,
                                             input logic [APB_DW-1:0] data);
    cbs_ctrl_reg_t ctrl;
    class_cfg_t result;
    logic shaper;
    ctrl   = cbs_ctrl_reg_t'(data);
    result = cfg;
    shaper = word[CBS_REG_W];
    unique case (id)
      REG_PORT_CBS_CTRL: begin
        result.shaper[0].enable = ctrl.enable0;
        result.shaper[0].tc     = ctrl.tc0;
        result.shaper[1].enable = ctrl.enable1;
        result.shaper[1].tc     = ctrl.tc1;
      end
      REG_PORT_MAX_SDU: result.max_sdu[word[TC_W-1:0]] = data[LEN_W-1:0];
      REG_PORT_CBS_IDLE: result.shaper[shaper].idle_slope = data[CBS_SLOPE_W-1:0];
      REG_PORT_CBS_SEND: result.shaper[shaper].send_slope = data[CBS_SLOPE_W-1:0];
      REG_PORT_CBS_HI: result.shaper[shaper].hi_credit = data[CBS_LIMIT_W-1:0];
      REG_PORT_CBS_LO: result.shaper[shaper].lo_credit = data[CBS_LIMIT_W-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic sched_reg(input reg_e id);
    return id inside {REG_PORT_GCL_LEN, REG_PORT_CYCLE_TIME, REG_PORT_CYCLE_EXT,
        REG_PORT_HOLD_ADV, REG_PORT_REL_ADV};
  endfunction

  function automatic logic [APB_DW-1:0] sched_read(input sched_cfg_t cfg, input reg_e id);
    unique case (id)
      REG_PORT_GCL_LEN: return APB_DW'(cfg.gcl_len);
      REG_PORT_CYCLE_TIME: return cfg.cycle_time;
      REG_PORT_CYCLE_EXT: return cfg.cycle_ext;
      REG_PORT_HOLD_ADV: return APB_DW'(cfg.hold_adv);
      REG_PORT_REL_ADV: return APB_DW'(cfg.rel_adv);
      default: return '0;
    endcase
  endfunction

  function automatic sched_cfg_t sched_write(input sched_cfg_t cfg, input reg_e id,
                                             input logic [APB_DW-1:0] data);
    sched_cfg_t result;
    result = cfg;
    unique case (id)
      REG_PORT_GCL_LEN: result.gcl_len = data[GCL_LEN_W-1:0];
      REG_PORT_CYCLE_TIME: result.cycle_time = data;
      REG_PORT_CYCLE_EXT: result.cycle_ext = data;
      REG_PORT_HOLD_ADV: result.hold_adv = data[HOLD_ADV_W-1:0];
      REG_PORT_REL_ADV: result.rel_adv = data[HOLD_ADV_W-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction

  function automatic logic [APB_DW-1:0] port_read(input port_cfg_t cfg, input reg_e id);
    port_vlan_reg_t vlan;
    logic [APB_DW-1:0] value;
    vlan                = '0;
    vlan.pvid           = cfg.pvid;
    vlan.default_pcp    = cfg.default_pcp;
    vlan.vlan_filter_en = cfg.vlan_filter_en;
    vlan.learn_en       = cfg.learn_en;
    unique case (id)
      REG_PORT_VLAN: value = vlan;
      REG_PORT_SPEED: value = APB_DW'(cfg.speed);
      REG_PORT_PRIO_MAP: value = APB_DW'(cfg.prio_map);
      REG_PORT_PREEMPT: value = APB_DW'(cfg.tc_preempt);
      REG_PORT_QUEUE_LIMIT: value = APB_DW'(cfg.queue_limit);
      REG_PORT_LIMIT: value = APB_DW'(cfg.port_limit);
      default: value = '0;
    endcase
    return value;
  endfunction

  // reserved bits of a written value are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic port_cfg_t port_write(input port_cfg_t cfg, input reg_e id,
                                           input logic [APB_DW-1:0] data);
    port_vlan_reg_t vlan;
    port_cfg_t result;
    vlan   = port_vlan_reg_t'(data);
    result = cfg;
    unique case (id)
      REG_PORT_VLAN: begin
        result.pvid           = vlan.pvid;
        result.default_pcp    = vlan.default_pcp;
        result.vlan_filter_en = vlan.vlan_filter_en;
        result.learn_en       = vlan.learn_en;
      end
      REG_PORT_SPEED: result.speed = speed_e'(data[$bits(speed_e)-1:0]);
      REG_PORT_PRIO_MAP: result.prio_map = data[NUM_TC*TC_W-1:0];
      REG_PORT_PREEMPT: result.tc_preempt = data[NUM_TC-1:0];
      REG_PORT_QUEUE_LIMIT: result.queue_limit = data[CELL_CNT_W-1:0];
      REG_PORT_LIMIT: result.port_limit = data[CELL_CNT_W-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // state
  logic ready_q;
  irq_t irq_status_q, irq_status_d;
  irq_t irq_enable_q;
  logic [APB_DW-1:0] time_hi_q;
  logic age_en_q;
  logic [APB_DW-1:0] age_period_q;
  time_t commit_time_q;
  logic [APB_DW-1:0] commit_cycle_q;
  len_t max_len_admin_q;
  len_t max_len_oper_q;
  port_cfg_t [1:0][NUM_PORTS-1:0] port_bank_q;
  port_cfg_t [NUM_PORTS-1:0] port_admin;
  port_cfg_t [NUM_PORTS-1:0] port_oper;
  sched_cfg_t [1:0][NUM_PORTS-1:0] sched_bank_q;
  sched_cfg_t [NUM_PORTS-1:0] sched_admin;
  sched_cfg_t [NUM_PORTS-1:0] sched_oper;
  logic [NUM_PORTS-1:0] sched_written_q;
  cbs_cfg_t [1:0][NUM_PORTS-1:0][NUM_SHAPERS-1:0] cbs_bank_q;
  len_t [1:0][NUM_PORTS-1:0][NUM_TC-1:0] sdu_bank_q;
  class_cfg_t class_written;
  class_cfg_t [NUM_PORTS-1:0] class_admin;
  class_cfg_t [NUM_PORTS-1:0] class_oper;

  // apb
  logic pready_q;
  logic capture;
  logic access;
  logic write;
  reg_sel_t sel_d;
  reg_sel_t sel_q;
  logic error_d;
  logic error_q;
  logic [APB_DW-1:0] rd_data_d;
  logic [APB_DW-1:0] rd_data_q;
  logic counter_read_q;

  // units
  logic commit_locked;
  logic commit_armed;
  logic commit_syncing;
  logic commit_last_done;
  logic commit_last_error;
  time_t commit_effective;
  logic [APB_DW-1:0] commit_count;
  logic commit_done;
  logic commit_error;
  logic commit_arm;
  logic commit_cancel;
  // reserved bits of a written value are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  commit_ctrl_reg_t commit_ctrl;
  tbl_cmd_reg_t tbl_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  tbl_id_e tbl_id;
  tbl_op_e tbl_op;
  logic tbl_view;
  logic [TBL_INDEX_W-1:0] tbl_index;
  logic tbl_busy;
  tbl_status_e tbl_status;
  logic [TBL_INDEX_W-1:0] tbl_result_index;
  logic [TBL_WORDS-1:0][APB_DW-1:0] tbl_data;
  logic tbl_done;

  // pready is low until the first clock after reset, and the address is captured in every
  // cycle of a transfer before it completes, so an access that waited out reset reads correctly
  assign capture = psel_i && !(penable_i && pready_q);
  assign access = psel_i && penable_i && pready_q;
  assign write = access && pwrite_i && !error_q;

  assign commit_locked = commit_armed || commit_syncing;
  assign commit_ctrl = commit_ctrl_reg_t'(pwdata_i);
  assign tbl_cmd = tbl_cmd_reg_t'(pwdata_i);

  // decode and read ahead of the access phase
  always_comb begin
    status_reg_t        status;
    commit_status_reg_t commit_status;
    tbl_cmd_reg_t       cmd;
    tbl_status_reg_t    tbl_result;

    sel_d                    = decode(paddr_i);

    status                   = '0;
    status.ready             = ready_q;
    status.armed             = commit_armed;
    status.syncing           = commit_syncing;
    status.table_busy        = tbl_busy;

    commit_status            = '0;
    commit_status.armed      = commit_armed;
    commit_status.syncing    = commit_syncing;
    commit_status.last_done  = commit_last_done;
    commit_status.last_error = commit_last_error;

    cmd                      = '0;
    cmd.tbl                  = tbl_id;
    cmd.op                   = tbl_op;
    cmd.view                 = tbl_view;
    cmd.start                = tbl_busy;

    tbl_result               = '0;
    tbl_result.busy          = tbl_busy;
    tbl_result.status        = tbl_status;
    tbl_result.index         = tbl_result_index;

    unique case (sel_d.id)
      REG_ID: rd_data_d = ID_VALUE;
      REG_STATUS: rd_data_d = status;
      REG_IRQ_STATUS: rd_data_d = APB_DW'(irq_status_q);
      REG_IRQ_ENABLE: rd_data_d = APB_DW'(irq_enable_q);
      REG_TIME_LO: rd_data_d = now_i[HALF_W-1:0];
      REG_TIME_HI: rd_data_d = time_hi_q;
      REG_FREE_CELLS: rd_data_d = APB_DW'(free_count_i);
      REG_AGE_CTRL: rd_data_d = APB_DW'(age_en_q);
      REG_AGE_PERIOD: rd_data_d = age_period_q;
      REG_COMMIT_TIME_LO: rd_data_d = commit_time_q[HALF_W-1:0];
      REG_COMMIT_TIME_HI: rd_data_d = commit_time_q[TIME_W-1:HALF_W];
      REG_COMMIT_CYCLE: rd_data_d = commit_cycle_q;
      REG_COMMIT_STATUS: rd_data_d = commit_status;
      REG_COMMIT_EFF_LO: rd_data_d = commit_effective[HALF_W-1:0];
      REG_COMMIT_EFF_HI: rd_data_d = commit_effective[TIME_W-1:HALF_W];
      REG_COMMIT_COUNT: rd_data_d = commit_count;
      REG_TBL_CMD: rd_data_d = cmd;
      REG_TBL_INDEX: rd_data_d = APB_DW'(tbl_index);
      REG_TBL_STATUS: rd_data_d = tbl_result;
      REG_TBL_DATA: rd_data_d = tbl_data[sel_d.word];
      REG_MAX_FRAME_LEN: rd_data_d = APB_DW'(sel_d.oper ? max_len_oper_q : max_len_admin_q);
      REG_PORT_VLAN, REG_PORT_SPEED, REG_PORT_PRIO_MAP, REG_PORT_PREEMPT,
      REG_PORT_QUEUE_LIMIT, REG_PORT_LIMIT: begin
        rd_data_d =
            port_read(sel_d.oper ? port_oper[sel_d.port] : port_admin[sel_d.port], sel_d.id);
      end
      REG_PORT_GCL_LEN, REG_PORT_CYCLE_TIME, REG_PORT_CYCLE_EXT, REG_PORT_HOLD_ADV,
      REG_PORT_REL_ADV: begin
        rd_data_d =
            sched_read(sel_d.oper ? sched_oper[sel_d.port] : sched_admin[sel_d.port], sel_d.id);
      end
      REG_PORT_CBS_CTRL, REG_PORT_MAX_SDU, REG_PORT_CBS_IDLE, REG_PORT_CBS_SEND, REG_PORT_CBS_HI,
      REG_PORT_CBS_LO: begin
        rd_data_d = class_read(sel_d.oper ? class_oper[sel_d.port] : class_admin[sel_d.port],
                               sel_d.id, sel_d.word);
      end
      default: rd_data_d = '0;
    endcase

    if (!pwrite_i) begin
      error_d = (sel_d.id == REG_NONE);
    end else begin
      error_d = (sel_d.id == REG_NONE) || (pstrb_i != '1) || read_only(sel_d.id, sel_d.oper) ||
          (staged(sel_d.id) && commit_locked) ||
          ((sel_d.id inside {REG_TBL_CMD, REG_TBL_DATA}) && tbl_busy) ||
          ((sel_d.id == REG_COMMIT_CTRL) && commit_ctrl.arm && commit_locked);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q          <= '0;
      error_q        <= 1'b0;
      rd_data_q      <= '0;
      counter_read_q <= 1'b0;
    end else if (capture) begin
      sel_q          <= sel_d;
      error_q        <= error_d;
      rd_data_q      <= rd_data_d;
      counter_read_q <= !pwrite_i && (sel_d.id inside {REG_COUNTER, REG_CLASS_COUNTER});
    end
  end

  assign cnt_rd_en_o = capture && !pwrite_i && (sel_d.id inside {REG_COUNTER, REG_CLASS_COUNTER});
  // a port's per-class block is 16 words, so its word index is one bit narrower
  always_comb begin
    cnt_rd_addr_o = {1'b0, sel_d.port, paddr_i[BYTE_SEL_W+:CNT_IDX_W]};
    if (sel_d.id == REG_CLASS_COUNTER) begin
      cnt_rd_addr_o = {1'b1, sel_d.port, 1'b0, paddr_i[BYTE_SEL_W+:CNT_IDX_W-1]};
    end
  end

  // the counter block answers one cycle after the capture
  assign prdata_o  = counter_read_q ? cnt_rd_data_i : rd_data_q;
  assign pslverr_o = access && error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  assign pready_o = pready_q;

  // time high word is latched by a read of the low word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_hi_q <= '0;
    end else if (capture && !pwrite_i && (sel_d.id == REG_TIME_LO)) begin
      time_hi_q <= now_i[TIME_W-1:HALF_W];
    end
  end

  // direct registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q   <= '0;
      age_en_q       <= 1'b0;
      age_period_q   <= RESET_AGE_PERIOD_US;
      commit_time_q  <= '0;
      commit_cycle_q <= '0;
    end else if (write) begin
      unique case (sel_q.id)
        REG_IRQ_ENABLE: irq_enable_q <= irq_t'(pwdata_i[$bits(irq_t)-1:0]);
        REG_AGE_CTRL: age_en_q <= pwdata_i[0];
        REG_AGE_PERIOD: age_period_q <= pwdata_i;
        REG_COMMIT_TIME_LO: commit_time_q[HALF_W-1:0] <= pwdata_i;
        REG_COMMIT_TIME_HI: commit_time_q[TIME_W-1:HALF_W] <= pwdata_i;
        REG_COMMIT_CYCLE: commit_cycle_q <= pwdata_i;
        default: ;
      endcase
    end
  end

  // interrupt status, a new event wins over a clear in the same cycle
  always_comb begin
    irq_status_d = irq_status_q;
    if (write && (sel_q.id == REG_IRQ_STATUS)) begin
      irq_status_d = irq_status_q & ~irq_t'(pwdata_i[$bits(irq_t)-1:0]);
    end
    if (commit_done) begin
      irq_status_d.commit_done = 1'b1;
    end
    if (commit_error) begin
      irq_status_d.commit_error = 1'b1;
    end
    if (tbl_done) begin
      irq_status_d.table_done = 1'b1;
    end
    if (latent_error_i) begin
      irq_status_d.latent_error = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // port register banks: software writes the bank out of service, the flip swaps the banks
  // and the sync copies the operational bank back over the other one
  assign port_oper = port_bank_q[ver_o];
  assign port_admin = port_bank_q[!ver_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          port_bank_q[bank][port] <= port_reset(port);
        end
      end
    end else if (sync_req_o) begin
      port_bank_q[!ver_o] <= port_oper;
    end else if (write && !sel_q.oper) begin
      port_bank_q[!ver_o][sel_q.port] <= port_write(port_admin[sel_q.port], sel_q.id, pwdata_i);
    end
  end

  assign port_cfg_o      = port_oper;
  assign port_cfg_bank_o = port_bank_q;

  // list and hold registers, banked the same way
  assign sched_oper      = sched_bank_q[ver_o];
  assign sched_admin     = sched_bank_q[!ver_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_bank_q <= '0;
    end else if (sync_req_o) begin
      sched_bank_q[!ver_o] <= sched_oper;
    end else if (write && !sel_q.oper && sched_reg(sel_q.id)) begin
      sched_bank_q[!ver_o][sel_q.port] <= sched_write(sched_admin[sel_q.port], sel_q.id, pwdata_i);
    end
  end

  // a list counts as written when its length, cycle or extension is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_written_q <= '0;
    end else if (sync_req_o) begin
      sched_written_q <= '0;
    end else if (write && !sel_q.oper
                 && (sel_q.id inside {REG_PORT_GCL_LEN, REG_PORT_CYCLE_TIME, REG_PORT_CYCLE_EXT})) begin
      sched_written_q[sel_q.port] <= 1'b1;
    end
  end

  assign sched_cfg_bank_o = sched_bank_q;

  // per-class registers, banked the same way, with the shapers and the SDU limits in two
  // arrays so that each stays a flip-flop array under 4,096 bits
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_class
    assign class_oper[port] = '{
            shaper: cbs_bank_q[ver_o][port],
            max_sdu: sdu_bank_q[ver_o][port]
        };
    assign class_admin[port] = '{
            shaper: cbs_bank_q[!ver_o][port],
            max_sdu: sdu_bank_q[!ver_o][port]
        };
  end

  assign class_written = class_write(class_admin[sel_q.port], sel_q.id, sel_q.word, pwdata_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbs_bank_q <= '0;
      sdu_bank_q <= '0;
    end else if (sync_req_o) begin
      cbs_bank_q[!ver_o] <= cbs_bank_q[ver_o];
      sdu_bank_q[!ver_o] <= sdu_bank_q[ver_o];
    end else if (write && !sel_q.oper && class_reg(sel_q.id)) begin
      cbs_bank_q[!ver_o][sel_q.port] <= class_written.shaper;
      sdu_bank_q[!ver_o][sel_q.port] <= class_written.max_sdu;
    end
  end

  assign class_cfg_o = class_oper;
  assign sched_written_o = sched_written_q;

  // maximum frame length is sampled at the first beat, so a register pair is enough
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_len_admin_q <= RESET_MAX_FRAME_LEN;
    end else if (write && !sel_q.oper && (sel_q.id == REG_MAX_FRAME_LEN)) begin
      max_len_admin_q <= pwdata_i[LEN_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_len_oper_q <= RESET_MAX_FRAME_LEN;
    end else if (flip_o) begin
      max_len_oper_q <= max_len_admin_q;
    end
  end

  assign glob_cfg_o = '{
          age_period: age_period_q,
          age_en: age_en_q,
          max_frame_len: max_len_oper_q
      };

  // ready rises once and holds until reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (init_done_i) begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o = ready_q;
  assign commit_eff_o = commit_effective;

  // commit engine
  assign commit_arm = write && (sel_q.id == REG_COMMIT_CTRL) && commit_ctrl.arm;
  assign commit_cancel = write && (sel_q.id == REG_COMMIT_CTRL) && commit_ctrl.cancel;

  ct_commit u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .now_i       (now_i),
      .time_step_i (time_step_i),
      .arm_i       (commit_arm),
      .cancel_i    (commit_cancel),
      .time_i      (commit_time_q),
      .cycle_i     (commit_cycle_q),
      .tbl_busy_i  (tbl_busy),
      .armed_o     (commit_armed),
      .pending_o   (commit_pending_o),
      .syncing_o   (commit_syncing),
      .last_done_o (commit_last_done),
      .last_error_o(commit_last_error),
      .effective_o (commit_effective),
      .count_o     (commit_count),
      .done_o      (commit_done),
      .error_o     (commit_error),
      .ver_o       (ver_o),
      .flip_o      (flip_o),
      .cancel_o    (commit_cancel_o),
      .ver_busy_i  (ver_busy_i),
      .sync_req_o  (sync_req_o),
      .sync_done_i (sync_done_i)
  );

  // table command front
  ct_cfg_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_i        (ready_q),
      .locked_i       (commit_locked),
      .cmd_we_i       (write && (sel_q.id == REG_TBL_CMD)),
      .cmd_tbl_i      (tbl_cmd.tbl),
      .cmd_op_i       (tbl_cmd.op),
      .cmd_view_i     (tbl_cmd.view),
      .cmd_start_i    (tbl_cmd.start),
      .index_we_i     (write && (sel_q.id == REG_TBL_INDEX)),
      .index_i        (pwdata_i[TBL_INDEX_W-1:0]),
      .data_we_i      (write && (sel_q.id == REG_TBL_DATA)),
      .data_word_i    (sel_q.word),
      .data_i         (pwdata_i),
      .tbl_o          (tbl_id),
      .op_o           (tbl_op),
      .view_o         (tbl_view),
      .index_o        (tbl_index),
      .busy_o         (tbl_busy),
      .status_o       (tbl_status),
      .result_index_o (tbl_result_index),
      .data_o         (tbl_data),
      .done_o         (tbl_done),
      .tbl_req_valid_o(tbl_req_valid_o),
      .tbl_req_o      (tbl_req_o),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_rsp_valid_i(tbl_rsp_valid_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  `CT_ASSERT(a_apb_access_after_setup, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `CT_ASSERT(a_apb_wait_holds, (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i))
  `CT_ASSERT(a_apb_stable, capture |=> ($stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i)
                           && $stable(pstrb_i)))
  `CT_ASSERT(a_apb_enable_with_select, penable_i |-> psel_i)
  `CT_ASSERT_KNOWN(a_apb_ctrl_known, {psel_i, penable_i})
  `CT_ASSERT(a_ready_holds, ready_o |=> ready_o)
  `CT_ASSERT(a_admin_locked, (commit_locked && !sync_req_o) |=> ($stable(port_bank_q) && $stable
                             (max_len_admin_q)))
  `CT_ASSERT(a_oper_at_flip, !flip_o |=> ($stable(port_oper) && $stable(max_len_oper_q)))
  `CT_ASSERT(a_banks_equal_after_sync, sync_req_o |=> (port_bank_q[0] == port_bank_q[1]))
  `CT_ASSERT(a_sched_banks_equal_after_sync, sync_req_o |=> (sched_bank_q[0] == sched_bank_q[1]))
  `CT_ASSERT(a_sched_admin_locked, (commit_locked && !sync_req_o) |=> $stable(sched_bank_q))
  `CT_ASSERT(a_class_banks_equal_after_sync,
             sync_req_o |=> (cbs_bank_q[0] == cbs_bank_q[1] && sdu_bank_q[0] == sdu_bank_q[1]))
  `CT_ASSERT(a_class_admin_locked, (commit_locked && !sync_req_o) |=> ($stable(cbs_bank_q)
                                   && $stable(sdu_bank_q)))
  `CT_ASSERT(a_class_oper_at_flip, !flip_o |=> $stable(class_oper))
  `CT_ASSERT(a_sync_while_locked, sync_req_o |-> commit_syncing)
  `CT_ASSERT(a_counter_read_in_capture, cnt_rd_en_o |-> capture)
  `CT_ASSERT(a_no_write_on_error, (access && error_q) |-> !write)
  `CT_COVER(c_staged_write_refused, access && error_q && staged(sel_q.id) && commit_locked)
  `CT_COVER(c_second_arm_refused, access && error_q && (sel_q.id == REG_COMMIT_CTRL))
  `CT_COVER(c_table_write_locked, tbl_done && commit_locked)
  `CT_COVER(c_access_after_reset_wait, access && $past(psel_i && penable_i && !pready_q))

endmodule
