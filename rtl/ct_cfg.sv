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
    input  time_t                                     now_next_i,
    input  logic                                      time_step_i,
    input  logic                                      init_done_i,
    output logic                                      ready_o,
    output port_cfg_t  [NUM_PORTS-1:0]                port_cfg_o,
    output port_cfg_t  [          1:0][NUM_PORTS-1:0] port_cfg_bank_o,
    output glob_cfg_t                                 glob_cfg_o,
    output sched_cfg_t [          1:0][NUM_PORTS-1:0] sched_cfg_bank_o,
    output logic       [NUM_PORTS-1:0]                sched_written_o,
    output class_cfg_t [NUM_PORTS-1:0]                class_cfg_o,

    output logic                       ver_o,
    output logic                       flip_o,
    output logic                       commit_pending_o,
    output time_t                      commit_eff_o,
    output logic                       commit_cancel_o,
    output logic                       check_o,
    input  logic       [NUM_PORTS-1:0] check_busy_i,
    input  logic                       refuse_i,
    input  port_mask_t                 refuse_ports_i,
    input  logic                       latent_error_i,
    input  logic       [          1:0] ver_busy_i,
    output logic                       sync_req_o,
    input  logic                       sync_done_i,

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
  // largest hold and release advance that a commit accepts
  localparam logic [HOLD_ADV_W-1:0] ADV_MAX_NS = HOLD_ADV_W'(640);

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
  // reset values
  localparam logic [APB_DW-1:0] ID_VALUE = 32'h4354_0100;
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
    REG_PORT,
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
    logic [15:0] reserved_hi;
    port_mask_t  refused_ports;
    logic [1:0]  reserved_lo;
    logic        adv_refused;
    logic        list_refused;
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

  function automatic reg_sel_t decode(input logic [APB_AW-1:0] addr);
    reg_sel_t sel;
    sel      = '0;
    sel.id   = REG_NONE;
    sel.word = addr[BYTE_SEL_W+:WORD_W];
    sel.port = addr[$clog2(PORT_STRIDE)+:PORT_W];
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
            sel.id   = REG_PORT;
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
        REG_MAX_FRAME_LEN, REG_PORT};
  endfunction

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
  logic port_hit;
  logic [APB_DW-1:0] port_rd_data;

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
  logic commit_list_refused;
  logic commit_adv_refused;
  port_mask_t commit_refused_ports;
  port_mask_t adv_over;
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

    sel_d = decode(paddr_i);
    if ((sel_d.id == REG_PORT) && !port_hit) begin
      sel_d.id = REG_NONE;
    end

    status                      = '0;
    status.ready                = ready_q;
    status.armed                = commit_armed;
    status.syncing              = commit_syncing;
    status.table_busy           = tbl_busy;

    commit_status               = '0;
    commit_status.armed         = commit_armed;
    commit_status.syncing       = commit_syncing;
    commit_status.last_done     = commit_last_done;
    commit_status.last_error    = commit_last_error;
    commit_status.list_refused  = commit_list_refused;
    commit_status.adv_refused   = commit_adv_refused;
    commit_status.refused_ports = commit_refused_ports;

    cmd                         = '0;
    cmd.tbl                     = tbl_id;
    cmd.op                      = tbl_op;
    cmd.view                    = tbl_view;
    cmd.start                   = tbl_busy;

    tbl_result                  = '0;
    tbl_result.busy             = tbl_busy;
    tbl_result.status           = tbl_status;
    tbl_result.index            = tbl_result_index;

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
      REG_PORT: rd_data_d = port_rd_data;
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
  ct_cfg_port u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .addr_i          (paddr_i[$clog2(NUM_PORTS*PORT_STRIDE)-1:0]),
      .capture_i       (capture),
      .write_i         (write && !sel_q.oper && (sel_q.id == REG_PORT)),
      .write_port_i    (sel_q.port),
      .write_word_i    (sel_q.word),
      .data_i          (pwdata_i),
      .ver_i           (ver_o),
      .sync_i          (sync_req_o),
      .locked_i        (commit_locked),
      .flip_i          (flip_o),
      .hit_o           (port_hit),
      .rd_data_o       (port_rd_data),
      .port_cfg_o      (port_cfg_o),
      .port_cfg_bank_o (port_cfg_bank_o),
      .sched_cfg_bank_o(sched_cfg_bank_o),
      .sched_written_o (sched_written_o),
      .class_cfg_o     (class_cfg_o)
  );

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

  // commit engine, which refuses advances beyond the reach of the list engine's window
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_adv
    assign adv_over[port] = (sched_cfg_bank_o[!ver_o][port].hold_adv > ADV_MAX_NS)
        || (sched_cfg_bank_o[!ver_o][port].rel_adv > ADV_MAX_NS);
  end

  assign commit_arm = write && (sel_q.id == REG_COMMIT_CTRL) && commit_ctrl.arm;
  assign commit_cancel = write && (sel_q.id == REG_COMMIT_CTRL) && commit_ctrl.cancel;

  ct_commit u_commit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .now_next_i     (now_next_i),
      .time_step_i    (time_step_i),
      .arm_i          (commit_arm),
      .cancel_i       (commit_cancel),
      .time_i         (commit_time_q),
      .cycle_i        (commit_cycle_q),
      .tbl_busy_i     (tbl_busy),
      .adv_over_i     (adv_over),
      .check_o        (check_o),
      .check_busy_i   (check_busy_i != '0),
      .refuse_i       (refuse_i),
      .refuse_ports_i (refuse_ports_i),
      .armed_o        (commit_armed),
      .pending_o      (commit_pending_o),
      .syncing_o      (commit_syncing),
      .last_done_o    (commit_last_done),
      .last_error_o   (commit_last_error),
      .list_refused_o (commit_list_refused),
      .adv_refused_o  (commit_adv_refused),
      .refused_ports_o(commit_refused_ports),
      .effective_o    (commit_effective),
      .count_o        (commit_count),
      .done_o         (commit_done),
      .error_o        (commit_error),
      .ver_o          (ver_o),
      .flip_o         (flip_o),
      .cancel_o       (commit_cancel_o),
      .ver_busy_i     (ver_busy_i),
      .sync_req_o     (sync_req_o),
      .sync_done_i    (sync_done_i)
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
  `CT_ASSERT(a_admin_locked, (commit_locked && !sync_req_o) |=> ($stable(port_cfg_bank_o)
                             && $stable(max_len_admin_q)))
  `CT_ASSERT(a_oper_at_flip, !flip_o |=> ($stable(port_cfg_o) && $stable(max_len_oper_q)))
  `CT_ASSERT(a_sync_while_locked, sync_req_o |-> commit_syncing)
  `CT_ASSERT(a_counter_read_in_capture, cnt_rd_en_o |-> capture)
  `CT_ASSERT(a_no_write_on_error, (access && error_q) |-> !write)
  `CT_COVER(c_staged_write_refused, access && error_q && staged(sel_q.id) && commit_locked)
  `CT_COVER(c_second_arm_refused, access && error_q && (sel_q.id == REG_COMMIT_CTRL))
  `CT_COVER(c_table_write_locked, tbl_done && commit_locked)
  `CT_COVER(c_access_after_reset_wait, access && $past(psel_i && penable_i && !pready_q))

endmodule
