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

  function automatic port_reg_e decode(input logic [$clog2(OPER_OFFSET)-1:0] offset);
    port_reg_e id;
    id = PORT_REG_NONE;
    unique case (32'(offset))
      PORT_VLAN_OFFSET: id = PORT_REG_VLAN;
      PORT_SPEED_OFFSET: id = PORT_REG_SPEED;
      PORT_PRIO_MAP_OFFSET: id = PORT_REG_PRIO_MAP;
      PORT_PREEMPT_OFFSET: id = PORT_REG_PREEMPT;
      PORT_QUEUE_LIMIT_OFFSET: id = PORT_REG_QUEUE_LIMIT;
      PORT_LIMIT_OFFSET: id = PORT_REG_LIMIT;
      PORT_GCL_LEN_OFFSET: id = PORT_REG_GCL_LEN;
      PORT_CYCLE_TIME_OFFSET: id = PORT_REG_CYCLE_TIME;
      PORT_CYCLE_EXT_OFFSET: id = PORT_REG_CYCLE_EXT;
      PORT_HOLD_ADV_OFFSET: id = PORT_REG_HOLD_ADV;
      PORT_REL_ADV_OFFSET: id = PORT_REG_REL_ADV;
      PORT_CBS_CTRL_OFFSET: id = PORT_REG_CBS_CTRL;
      default: begin
        if (32'(offset) >= PORT_CBS_OFFSET) begin
          unique case (offset[BYTE_SEL_W+:CBS_REG_W])
            2'd0: id = PORT_REG_CBS_IDLE;
            2'd1: id = PORT_REG_CBS_SEND;
            2'd2: id = PORT_REG_CBS_HI;
            default: id = PORT_REG_CBS_LO;
          endcase
        end else if (32'(offset) >= PORT_MAX_SDU_OFFSET) begin
          id = PORT_REG_MAX_SDU;
        end else begin
          id = PORT_REG_NONE;
        end
      end
    endcase
    return id;
  endfunction

  function automatic logic [APB_DW-1:0] class_read(input class_cfg_t cfg, input port_reg_e id,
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
      PORT_REG_CBS_CTRL: return ctrl;
      PORT_REG_MAX_SDU: return APB_DW'(cfg.max_sdu[word[TC_W-1:0]]);
      PORT_REG_CBS_IDLE: return APB_DW'(cfg.shaper[shaper].idle_slope);
      PORT_REG_CBS_SEND: return APB_DW'(cfg.shaper[shaper].send_slope);
      PORT_REG_CBS_HI: return APB_DW'(cfg.shaper[shaper].hi_credit);
      PORT_REG_CBS_LO: return APB_DW'(cfg.shaper[shaper].lo_credit);
      default: return '0;
    endcase
  endfunction

  function automatic logic [APB_DW-1:0] sched_read(input sched_cfg_t cfg, input port_reg_e id);
    unique case (id)
      PORT_REG_GCL_LEN: return APB_DW'(cfg.gcl_len);
      PORT_REG_CYCLE_TIME: return cfg.cycle_time;
      PORT_REG_CYCLE_EXT: return cfg.cycle_ext;
      PORT_REG_HOLD_ADV: return APB_DW'(cfg.hold_adv);
      PORT_REG_REL_ADV: return APB_DW'(cfg.rel_adv);
      default: return '0;
    endcase
  endfunction

  function automatic logic [APB_DW-1:0] port_read(input port_cfg_t cfg, input port_reg_e id);
    port_vlan_reg_t vlan;
    logic [APB_DW-1:0] value;
    vlan                = '0;
    vlan.pvid           = cfg.pvid;
    vlan.default_pcp    = cfg.default_pcp;
    vlan.vlan_filter_en = cfg.vlan_filter_en;
    vlan.learn_en       = cfg.learn_en;
    unique case (id)
      PORT_REG_VLAN: value = vlan;
      PORT_REG_SPEED: value = APB_DW'(cfg.speed);
      PORT_REG_PRIO_MAP: value = APB_DW'(cfg.prio_map);
      PORT_REG_PREEMPT: value = APB_DW'(cfg.tc_preempt);
      PORT_REG_QUEUE_LIMIT: value = APB_DW'(cfg.queue_limit);
      PORT_REG_LIMIT: value = APB_DW'(cfg.port_limit);
      default: value = '0;
    endcase
    return value;
  endfunction

  port_cfg_t [1:0][NUM_PORTS-1:0] port_bank;
  sched_cfg_t [1:0][NUM_PORTS-1:0] sched_bank;
  class_cfg_t [1:0][NUM_PORTS-1:0] class_bank;
  port_cfg_t [NUM_PORTS-1:0] port_admin;
  port_cfg_t [NUM_PORTS-1:0] port_oper;
  sched_cfg_t [NUM_PORTS-1:0] sched_admin;
  sched_cfg_t [NUM_PORTS-1:0] sched_oper;
  class_cfg_t [NUM_PORTS-1:0] class_admin;
  class_cfg_t [NUM_PORTS-1:0] class_oper;

  // decode and read ahead of the access phase
  port_reg_e rd_id;
  port_t rd_port;
  logic rd_oper;
  logic [WORD_W-1:0] rd_word;
  port_reg_e reg_q;

  assign rd_id   = decode(addr_i[$clog2(OPER_OFFSET)-1:0]);
  assign rd_port = addr_i[$clog2(PORT_STRIDE)+:PORT_W];
  assign rd_oper = addr_i[$clog2(OPER_OFFSET)];
  assign rd_word = addr_i[BYTE_SEL_W+:WORD_W];
  assign hit_o   = (rd_id != PORT_REG_NONE);

  always_comb begin
    unique case (rd_id)
      PORT_REG_VLAN, PORT_REG_SPEED, PORT_REG_PRIO_MAP, PORT_REG_PREEMPT,
      PORT_REG_QUEUE_LIMIT, PORT_REG_LIMIT: begin
        rd_data_o = port_read(rd_oper ? port_oper[rd_port] : port_admin[rd_port], rd_id);
      end
      PORT_REG_GCL_LEN, PORT_REG_CYCLE_TIME, PORT_REG_CYCLE_EXT, PORT_REG_HOLD_ADV,
      PORT_REG_REL_ADV: begin
        rd_data_o = sched_read(rd_oper ? sched_oper[rd_port] : sched_admin[rd_port], rd_id);
      end
      PORT_REG_CBS_CTRL, PORT_REG_MAX_SDU, PORT_REG_CBS_IDLE, PORT_REG_CBS_SEND, PORT_REG_CBS_HI,
      PORT_REG_CBS_LO: begin
        rd_data_o =
            class_read(rd_oper ? class_oper[rd_port] : class_admin[rd_port], rd_id, rd_word);
      end
      default: rd_data_o = '0;
    endcase
  end

  // register of the access, captured with the selection of ct_cfg
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q <= PORT_REG_NONE;
    end else if (capture_i) begin
      reg_q <= rd_id;
    end
  end

  // one register block per port, each with its admin and operational banks
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    port_cfg_t  [1:0] port_regs;
    sched_cfg_t [1:0] sched_regs;
    class_cfg_t [1:0] class_regs;

    ct_cfg_port_regs #(
        .PORT(port)
    ) u_regs (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_i        (write_i && (write_port_i == port_t'(port))),
        .reg_i          (reg_q),
        .word_i         (write_word_i),
        .data_i         (data_i),
        .ver_i          (ver_i),
        .sync_i         (sync_i),
        .locked_i       (locked_i),
        .flip_i         (flip_i),
        .port_bank_o    (port_regs),
        .sched_bank_o   (sched_regs),
        .class_bank_o   (class_regs),
        .sched_written_o(sched_written_o[port])
    );

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assign port_bank[bank][port]  = port_regs[bank];
      assign sched_bank[bank][port] = sched_regs[bank];
      assign class_bank[bank][port] = class_regs[bank];
    end
  end

  assign port_oper        = port_bank[ver_i];
  assign port_admin       = port_bank[!ver_i];
  assign sched_oper       = sched_bank[ver_i];
  assign sched_admin      = sched_bank[!ver_i];
  assign class_oper       = class_bank[ver_i];
  assign class_admin      = class_bank[!ver_i];

  assign port_cfg_o       = port_oper;
  assign port_cfg_bank_o  = port_bank;
  assign sched_cfg_bank_o = sched_bank;
  assign class_cfg_o      = class_oper;

  `CT_ASSERT_KNOWN(a_reg_known, reg_q)

endmodule
