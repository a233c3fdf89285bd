`include "ct_assert.svh"

module ct_cfg_port_regs
  import ct_pkg::*;
#(
    parameter  int unsigned PORT   = 0,
    localparam int unsigned WORD_W = $clog2(TBL_WORDS)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    write_i,
    input  port_reg_e               reg_i,
    input  logic       [WORD_W-1:0] word_i,
    input  logic       [APB_DW-1:0] data_i,
    input  logic                    ver_i,
    input  logic                    sync_i,
    input  logic                    locked_i,
    input  logic                    flip_i,
    output port_cfg_t  [       1:0] port_bank_o,
    output sched_cfg_t [       1:0] sched_bank_o,
    output class_cfg_t [       1:0] class_bank_o,
    output logic                    sched_written_o
);

  localparam int unsigned CBS_REG_W = 2;

  // reset values
  localparam int unsigned NUM_10G_PORTS = 2;
  localparam vid_t RESET_PVID = VID_W'(1);
  localparam cell_cnt_t RESET_QUEUE_LIMIT = CELL_CNT_W'(512);
  localparam cell_cnt_t RESET_PORT_LIMIT = CELL_CNT_W'(1536);

  function automatic port_cfg_t port_reset();
    port_cfg_t cfg;
    cfg             = '0;
    cfg.pvid        = RESET_PVID;
    cfg.learn_en    = 1'b1;
    cfg.speed       = (PORT < NUM_10G_PORTS) ? SPEED_10G : SPEED_1G;
    cfg.queue_limit = RESET_QUEUE_LIMIT;
    cfg.port_limit  = RESET_PORT_LIMIT;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      cfg.prio_map[tc] = TC_W'(tc);
    end
    return cfg;
  endfunction

  function automatic logic class_reg(input port_reg_e id);
    return id inside {PORT_REG_CBS_CTRL, PORT_REG_MAX_SDU, PORT_REG_CBS_IDLE, PORT_REG_CBS_SEND,
        PORT_REG_CBS_HI, PORT_REG_CBS_LO};
  endfunction

  function automatic logic sched_reg(input port_reg_e id);
    return id inside {PORT_REG_GCL_LEN, PORT_REG_CYCLE_TIME, PORT_REG_CYCLE_EXT,
        PORT_REG_HOLD_ADV, PORT_REG_REL_ADV};
  endfunction

  // reserved bits of a written value are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic port_cfg_t port_write(input port_cfg_t cfg, input port_reg_e id,
                                           input logic [APB_DW-1:0] data);
    port_vlan_reg_t vlan;
    port_cfg_t result;
    vlan   = port_vlan_reg_t'(data);
    result = cfg;
    unique case (id)
      PORT_REG_VLAN: begin
        result.pvid           = vlan.pvid;
        result.default_pcp    = vlan.default_pcp;
        result.vlan_filter_en = vlan.vlan_filter_en;
        result.learn_en       = vlan.learn_en;
      end
      PORT_REG_SPEED: result.speed = speed_e'(data[$bits(speed_e)-1:0]);
      PORT_REG_PRIO_MAP: result.prio_map = data[NUM_TC*TC_W-1:0];
      PORT_REG_PREEMPT: result.tc_preempt = data[NUM_TC-1:0];
      PORT_REG_QUEUE_LIMIT: result.queue_limit = data[CELL_CNT_W-1:0];
      PORT_REG_LIMIT: result.port_limit = data[CELL_CNT_W-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction

  function automatic sched_cfg_t sched_write(input sched_cfg_t cfg, input port_reg_e id,
                                             input logic [APB_DW-1:0] data);
    sched_cfg_t result;
    result = cfg;
    unique case (id)
      PORT_REG_GCL_LEN: result.gcl_len = data[GCL_LEN_W-1:0];
      PORT_REG_CYCLE_TIME: result.cycle_time = data;
      PORT_REG_CYCLE_EXT: result.cycle_ext = data;
      PORT_REG_HOLD_ADV: result.hold_adv = data[HOLD_ADV_W-1:0];
      PORT_REG_REL_ADV: result.rel_adv = data[HOLD_ADV_W-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction

  function automatic class_cfg_t class_write(input class_cfg_t cfg, input port_reg_e id,
                                             input logic [WORD_W-1:0] word,
                                             input logic [APB_DW-1:0] data);
    cbs_ctrl_reg_t ctrl;
    class_cfg_t result;
    logic shaper;
    ctrl   = cbs_ctrl_reg_t'(data);
    result = cfg;
    shaper = word[CBS_REG_W];
    unique case (id)
      PORT_REG_CBS_CTRL: begin
        result.shaper[0].enable = ctrl.enable0;
        result.shaper[0].tc     = ctrl.tc0;
        result.shaper[1].enable = ctrl.enable1;
        result.shaper[1].tc     = ctrl.tc1;
      end
      PORT_REG_MAX_SDU: result.max_sdu[word[TC_W-1:0]] = data[LEN_W-1:0];
      PORT_REG_CBS_IDLE: result.shaper[shaper].idle_slope = data[CBS_SLOPE_W-1:0];
      PORT_REG_CBS_SEND: result.shaper[shaper].send_slope = data[CBS_SLOPE_W-1:0];
      PORT_REG_CBS_HI: result.shaper[shaper].hi_credit = data[CBS_LIMIT_W-1:0];
      PORT_REG_CBS_LO: result.shaper[shaper].lo_credit = data[CBS_LIMIT_W-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Software writes the bank out of service, the flip swaps the banks and the sync copies the
  // operational bank back over the other one. The shapers and the SDU limits sit in two
  // arrays, so that each stays a flip-flop array under 4,096 bits.
  port_cfg_t [1:0] port_bank_q;
  sched_cfg_t [1:0] sched_bank_q;
  cbs_cfg_t [1:0][NUM_SHAPERS-1:0] cbs_bank_q;
  len_t [1:0][NUM_TC-1:0] sdu_bank_q;
  logic sched_written_q;
  class_cfg_t [1:0] class_bank;
  class_cfg_t class_oper;
  class_cfg_t class_written;

  // port registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_bank_q <= {2{port_reset()}};
    end else if (sync_i) begin
      port_bank_q[!ver_i] <= port_bank_q[ver_i];
    end else if (write_i) begin
      port_bank_q[!ver_i] <= port_write(port_bank_q[!ver_i], reg_i, data_i);
    end
  end

  // list and hold registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_bank_q <= '0;
    end else if (sync_i) begin
      sched_bank_q[!ver_i] <= sched_bank_q[ver_i];
    end else if (write_i && sched_reg(reg_i)) begin
      sched_bank_q[!ver_i] <= sched_write(sched_bank_q[!ver_i], reg_i, data_i);
    end
  end

  // a list counts as written when its length, cycle or extension is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_written_q <= 1'b0;
    end else if (sync_i) begin
      sched_written_q <= 1'b0;
    end else if (write_i && (reg_i inside {PORT_REG_GCL_LEN, PORT_REG_CYCLE_TIME, PORT_REG_CYCLE_EXT})) begin
      sched_written_q <= 1'b1;
    end
  end

  // per-class registers
  for (genvar bank = 0; bank < 2; bank++) begin : g_class
    assign class_bank[bank] = '{shaper: cbs_bank_q[bank], max_sdu: sdu_bank_q[bank]};
  end

  assign class_oper = class_bank[ver_i];
  assign class_written = class_write(class_bank[!ver_i], reg_i, word_i, data_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbs_bank_q <= '0;
      sdu_bank_q <= '0;
    end else if (sync_i) begin
      cbs_bank_q[!ver_i] <= cbs_bank_q[ver_i];
      sdu_bank_q[!ver_i] <= sdu_bank_q[ver_i];
    end else if (write_i && class_reg(reg_i)) begin
      cbs_bank_q[!ver_i] <= class_written.shaper;
      sdu_bank_q[!ver_i] <= class_written.max_sdu;
    end
  end

  assign port_bank_o     = port_bank_q;
  assign sched_bank_o    = sched_bank_q;
  assign class_bank_o    = class_bank;
  assign sched_written_o = sched_written_q;

  `CT_ASSERT(a_banks_equal_after_sync, sync_i |=> (port_bank_q[0] == port_bank_q[1]))
  `CT_ASSERT(a_sched_banks_equal_after_sync, sync_i |=> (sched_bank_q[0] == sched_bank_q[1]))
  `CT_ASSERT(a_sched_admin_locked, (locked_i && !sync_i) |=> $stable(sched_bank_q))
  `CT_ASSERT(a_class_banks_equal_after_sync, sync_i |=> (class_bank[0] == class_bank[1]))
  `CT_ASSERT(a_class_admin_locked, (locked_i && !sync_i) |=> $stable(class_bank))
  `CT_ASSERT(a_class_oper_at_flip, !flip_i |=> $stable(class_oper))

endmodule
