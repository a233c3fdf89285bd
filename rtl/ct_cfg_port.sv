`include "ct_assert.svh"

module ct_cfg_port
  import ct_pkg::*;
#(
    localparam int unsigned WORD_W = $clog2(TBL_WORDS),
    localparam int unsigned PORT_STRIDE = 'h100,
    localparam int unsigned BLOCK_W = $clog2(NUM_PORTS * PORT_STRIDE)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic       [  BLOCK_W-1:0]                addr_i,
    input  logic                                      capture_i,
    input  logic                                      write_i,
    input  port_t                                     write_port_i,
    input  logic       [   WORD_W-1:0]                write_word_i,
    input  logic       [   APB_DW-1:0]                data_i,
    input  logic                                      ver_i,
    input  logic                                      sync_i,
    input  logic                                      locked_i,
    input  logic                                      flip_i,
    output logic                                      hit_o,
    output logic       [   APB_DW-1:0]                rd_data_o,
    output port_cfg_t  [NUM_PORTS-1:0]                port_cfg_o,
    output port_cfg_t  [          1:0][NUM_PORTS-1:0] port_cfg_bank_o,
    output sched_cfg_t [          1:0][NUM_PORTS-1:0] sched_cfg_bank_o,
    output logic       [NUM_PORTS-1:0]                sched_written_o,
    output class_cfg_t [NUM_PORTS-1:0]                class_cfg_o
);

  localparam int unsigned BYTE_SEL_W = $clog2(APB_DW / 8);

  // register map within a port's block
  localparam int unsigned OPER_OFFSET = 'h80;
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
  localparam int unsigned NUM_10G_PORTS = 2;
  localparam vid_t RESET_PVID = VID_W'(1);
  localparam cell_cnt_t RESET_QUEUE_LIMIT = CELL_CNT_W'(512);
  localparam cell_cnt_t RESET_PORT_LIMIT = CELL_CNT_W'(1536);

  typedef enum logic [4:0] {
    REG_NONE,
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
    REG_PORT_CBS_LO
  } reg_e;

  // register layouts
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

  function automatic reg_e decode(input logic [$clog2(OPER_OFFSET)-1:0] offset);
    reg_e id;
    id = REG_NONE;
    unique case (32'(offset))
      PORT_VLAN_OFFSET: id = REG_PORT_VLAN;
      PORT_SPEED_OFFSET: id = REG_PORT_SPEED;
      PORT_PRIO_MAP_OFFSET: id = REG_PORT_PRIO_MAP;
      PORT_PREEMPT_OFFSET: id = REG_PORT_PREEMPT;
      PORT_QUEUE_LIMIT_OFFSET: id = REG_PORT_QUEUE_LIMIT;
      PORT_LIMIT_OFFSET: id = REG_PORT_LIMIT;
      PORT_GCL_LEN_OFFSET: id = REG_PORT_GCL_LEN;
      PORT_CYCLE_TIME_OFFSET: id = REG_PORT_CYCLE_TIME;
      PORT_CYCLE_EXT_OFFSET: id = REG_PORT_CYCLE_EXT;
      PORT_HOLD_ADV_OFFSET: id = REG_PORT_HOLD_ADV;
      PORT_REL_ADV_OFFSET: id = REG_PORT_REL_ADV;
      PORT_CBS_CTRL_OFFSET: id = REG_PORT_CBS_CTRL;
      default: begin
        if (32'(offset) >= PORT_CBS_OFFSET) begin
          unique case (offset[BYTE_SEL_W+:CBS_REG_W])
            2'd0: id = REG_PORT_CBS_IDLE;
            2'd1: id = REG_PORT_CBS_SEND;
            2'd2: id = REG_PORT_CBS_HI;
            default: id = REG_PORT_CBS_LO;
          endcase
        end else if (32'(offset) >= PORT_MAX_SDU_OFFSET) begin
          id = REG_PORT_MAX_SDU;
        end else begin
          id = REG_NONE;
        end
      end
    endcase
    return id;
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

  // decode and read ahead of the access phase
  reg_e rd_id;
  port_t rd_port;
  logic rd_oper;
  logic [WORD_W-1:0] rd_word;
  reg_e reg_q;

  assign rd_id   = decode(addr_i[$clog2(OPER_OFFSET)-1:0]);
  assign rd_port = addr_i[$clog2(PORT_STRIDE)+:PORT_W];
  assign rd_oper = addr_i[$clog2(OPER_OFFSET)];
  assign rd_word = addr_i[BYTE_SEL_W+:WORD_W];
  assign hit_o   = (rd_id != REG_NONE);

  always_comb begin
    unique case (rd_id)
      REG_PORT_VLAN, REG_PORT_SPEED, REG_PORT_PRIO_MAP, REG_PORT_PREEMPT,
      REG_PORT_QUEUE_LIMIT, REG_PORT_LIMIT: begin
        rd_data_o = port_read(rd_oper ? port_oper[rd_port] : port_admin[rd_port], rd_id);
      end
      REG_PORT_GCL_LEN, REG_PORT_CYCLE_TIME, REG_PORT_CYCLE_EXT, REG_PORT_HOLD_ADV,
      REG_PORT_REL_ADV: begin
        rd_data_o = sched_read(rd_oper ? sched_oper[rd_port] : sched_admin[rd_port], rd_id);
      end
      REG_PORT_CBS_CTRL, REG_PORT_MAX_SDU, REG_PORT_CBS_IDLE, REG_PORT_CBS_SEND, REG_PORT_CBS_HI,
      REG_PORT_CBS_LO: begin
        rd_data_o =
            class_read(rd_oper ? class_oper[rd_port] : class_admin[rd_port], rd_id, rd_word);
      end
      default: rd_data_o = '0;
    endcase
  end

  // register of the access, captured with the selection of ct_cfg
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q <= REG_NONE;
    end else if (capture_i) begin
      reg_q <= rd_id;
    end
  end

  // port register banks: software writes the bank out of service, the flip swaps the banks
  // and the sync copies the operational bank back over the other one
  assign port_oper  = port_bank_q[ver_i];
  assign port_admin = port_bank_q[!ver_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          port_bank_q[bank][port] <= port_reset(port);
        end
      end
    end else if (sync_i) begin
      port_bank_q[!ver_i] <= port_oper;
    end else if (write_i) begin
      port_bank_q[!ver_i][write_port_i] <= port_write(port_admin[write_port_i], reg_q, data_i);
    end
  end

  assign port_cfg_o      = port_oper;
  assign port_cfg_bank_o = port_bank_q;

  // list and hold registers, banked the same way
  assign sched_oper      = sched_bank_q[ver_i];
  assign sched_admin     = sched_bank_q[!ver_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_bank_q <= '0;
    end else if (sync_i) begin
      sched_bank_q[!ver_i] <= sched_oper;
    end else if (write_i && sched_reg(reg_q)) begin
      sched_bank_q[!ver_i][write_port_i] <= sched_write(sched_admin[write_port_i], reg_q, data_i);
    end
  end

  // a list counts as written when its length, cycle or extension is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_written_q <= '0;
    end else if (sync_i) begin
      sched_written_q <= '0;
    end else if (write_i && (reg_q inside {REG_PORT_GCL_LEN, REG_PORT_CYCLE_TIME, REG_PORT_CYCLE_EXT})) begin
      sched_written_q[write_port_i] <= 1'b1;
    end
  end

  assign sched_cfg_bank_o = sched_bank_q;

  // per-class registers, banked the same way, with the shapers and the SDU limits in two
  // arrays so that each stays a flip-flop array under 4,096 bits
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_class
    assign class_oper[port] = '{
            shaper: cbs_bank_q[ver_i][port],
            max_sdu: sdu_bank_q[ver_i][port]
        };
    assign class_admin[port] = '{
            shaper: cbs_bank_q[!ver_i][port],
            max_sdu: sdu_bank_q[!ver_i][port]
        };
  end

  assign class_written = class_write(class_admin[write_port_i], reg_q, write_word_i, data_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbs_bank_q <= '0;
      sdu_bank_q <= '0;
    end else if (sync_i) begin
      cbs_bank_q[!ver_i] <= cbs_bank_q[ver_i];
      sdu_bank_q[!ver_i] <= sdu_bank_q[ver_i];
    end else if (write_i && class_reg(reg_q)) begin
      cbs_bank_q[!ver_i][write_port_i] <= class_written.shaper;
      sdu_bank_q[!ver_i][write_port_i] <= class_written.max_sdu;
    end
  end

  assign class_cfg_o = class_oper;
  assign sched_written_o = sched_written_q;

  `CT_ASSERT(a_banks_equal_after_sync, sync_i |=> (port_bank_q[0] == port_bank_q[1]))
  `CT_ASSERT(a_sched_banks_equal_after_sync, sync_i |=> (sched_bank_q[0] == sched_bank_q[1]))
  `CT_ASSERT(a_sched_admin_locked, (locked_i && !sync_i) |=> $stable(sched_bank_q))
  `CT_ASSERT(a_class_banks_equal_after_sync,
             sync_i |=> (cbs_bank_q[0] == cbs_bank_q[1] && sdu_bank_q[0] == sdu_bank_q[1]))
  `CT_ASSERT(a_class_admin_locked, (locked_i && !sync_i) |=> ($stable(cbs_bank_q) && $stable
                                   (sdu_bank_q)))
  `CT_ASSERT(a_class_oper_at_flip, !flip_i |=> $stable(class_oper))

endmodule
