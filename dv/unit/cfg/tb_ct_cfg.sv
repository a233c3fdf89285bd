module tb_ct_cfg;
  import ct_pkg::*;

  localparam int unsigned CNT_IDX_W = $clog2(NUM_PORT_CNT);
  localparam int unsigned NOW_STEP_NS = 3;
  localparam logic [APB_DW-1:0] COUNTER_TAG = 32'hc0de_0000;

  // register map as specified
  localparam logic [APB_AW-1:0] ID = 'h0000;
  localparam logic [APB_AW-1:0] STATUS = 'h0004;
  localparam logic [APB_AW-1:0] IRQ_STATUS = 'h0008;
  localparam logic [APB_AW-1:0] IRQ_ENABLE = 'h000c;
  localparam logic [APB_AW-1:0] TIME_LO = 'h0010;
  localparam logic [APB_AW-1:0] TIME_HI = 'h0014;
  localparam logic [APB_AW-1:0] FREE_CELLS = 'h0018;
  localparam logic [APB_AW-1:0] AGE_CTRL = 'h0020;
  localparam logic [APB_AW-1:0] AGE_PERIOD = 'h0024;
  localparam logic [APB_AW-1:0] COMMIT_TIME_LO = 'h0040;
  localparam logic [APB_AW-1:0] COMMIT_TIME_HI = 'h0044;
  localparam logic [APB_AW-1:0] COMMIT_CYCLE = 'h0048;
  localparam logic [APB_AW-1:0] COMMIT_CTRL = 'h004c;
  localparam logic [APB_AW-1:0] COMMIT_STATUS = 'h0050;
  localparam logic [APB_AW-1:0] COMMIT_EFF_LO = 'h0054;
  localparam logic [APB_AW-1:0] COMMIT_EFF_HI = 'h0058;
  localparam logic [APB_AW-1:0] COMMIT_COUNT = 'h005c;
  localparam logic [APB_AW-1:0] TBL_CMD = 'h0080;
  localparam logic [APB_AW-1:0] TBL_INDEX = 'h0084;
  localparam logic [APB_AW-1:0] TBL_STATUS = 'h0088;
  localparam logic [APB_AW-1:0] TBL_DATA = 'h00c0;
  localparam logic [APB_AW-1:0] MAX_FRAME_LEN = 'h0200;
  localparam logic [APB_AW-1:0] OPER = 'h0080;
  localparam logic [APB_AW-1:0] CNT_BASE = 'h2000;

  localparam logic [APB_DW-1:0] ARM = 32'h1;
  localparam logic [APB_DW-1:0] CANCEL = 32'h2;
  localparam logic [APB_DW-1:0] START = 32'h8000_0000;
  localparam logic [APB_DW-1:0] IRQ_COMMIT_DONE = 32'h1;
  localparam logic [APB_DW-1:0] IRQ_COMMIT_ERROR = 32'h2;
  localparam logic [APB_DW-1:0] IRQ_TABLE_DONE = 32'h8;
  localparam int unsigned NUM_PORT_REGS = 6;
  localparam logic [APB_DW-1:0] PORT_REG_MASK[NUM_PORT_REGS] = '{
      32'h0003_7fff,
      32'h0000_0003,
      32'h00ff_ffff,
      32'h0000_00ff,
      32'h0000_1fff,
      32'h0000_1fff
  };

  function automatic logic [APB_AW-1:0] port_addr(input int unsigned port,
                                                  input int unsigned reg_index);
    return APB_AW'('h1000 + port * 'h100 + reg_index * 4);
  endfunction

  function automatic logic [APB_DW-1:0] port_reset(input int unsigned port,
                                                   input int unsigned reg_index);
    case (reg_index)
      0: return 32'h0002_0001;
      1: return (port < 2) ? 32'd0 : 32'd1;
      2: return 32'h00fa_c688;
      3: return 32'h0;
      4: return 32'd512;
      default: return 32'd1536;
    endcase
  endfunction

  // port_cfg_t built from register words as specified
  function automatic port_cfg_t port_expect(input logic [NUM_PORT_REGS-1:0][APB_DW-1:0] words);
    port_cfg_t cfg;
    cfg.pvid           = words[0][11:0];
    cfg.default_pcp    = words[0][14:12];
    cfg.vlan_filter_en = words[0][16];
    cfg.learn_en       = words[0][17];
    cfg.speed          = speed_e'(words[1][1:0]);
    for (int tc = 0; tc < NUM_TC; tc++) begin
      cfg.prio_map[tc] = words[2][3*tc+:3];
    end
    cfg.tc_preempt  = words[3][7:0];
    cfg.queue_limit = words[4][12:0];
    cfg.port_limit  = words[5][12:0];
    return cfg;
  endfunction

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

  time_t now = 64'h0000_0200_0000_0000;
  int unsigned now_step = NOW_STEP_NS;
  logic time_step = 1'b0;
  bit jump_pending = 0;
  time_t jump_value;
  bit ready_hold = 0;
  int unsigned tbl_done_cycle = 0;
  int unsigned old_busy_min = 1;
  int unsigned old_busy_max = 40;
  logic init_done = 1'b0;
  logic ready;
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  port_cfg_t [1:0][NUM_PORTS-1:0] port_cfg_bank;
  glob_cfg_t glob_cfg;
  logic ver;
  logic flip;
  logic [1:0] ver_busy = '0;
  logic sync_req;
  logic sync_done = 1'b0;
  logic tbl_req_valid;
  tbl_req_t tbl_req;
  logic tbl_req_ready = 1'b0;
  logic tbl_rsp_valid = 1'b0;
  tbl_rsp_t tbl_rsp = '0;
  cell_cnt_t free_count = CELL_CNT_W'(NUM_CELLS);
  logic cnt_rd_en;
  logic [PORT_W+CNT_IDX_W:0] cnt_rd_addr;
  cnt_t cnt_rd_data = '0;

  always #5 clk = !clk;

  // the block time of the next cycle, as the time unit gives it
  time_t now_next;
  assign now_next = jump_pending ? jump_value : now + time_t'(now_step);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now_next;
    if (jump_pending) begin
      time_step <= 1'b1;
      jump_pending = 0;
    end else begin
      time_step <= 1'b0;
    end
  end

  task automatic jump_time(input time_t value);
    jump_value   = value;
    jump_pending = 1;
    @(negedge clk);
  endtask

  logic cancel_pulse;
  logic check_start;
  logic [NUM_PORTS-1:0] check_busy = '0;
  logic refuse = 1'b0;
  port_mask_t refuse_ports = '0;
  sched_cfg_t [1:0][NUM_PORTS-1:0] sched_bank;
  logic [NUM_PORTS-1:0] sched_written;
  class_cfg_t [NUM_PORTS-1:0] class_cfg;
  int unsigned cancels = 0;

  always @(posedge clk) begin
    if (cancel_pulse) cancels++;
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
      .time_step_i    (time_step),
      .init_done_i    (init_done),
      .ready_o        (ready),
      .port_cfg_o     (port_cfg),
      .port_cfg_bank_o(port_cfg_bank),
      .glob_cfg_o     (glob_cfg),
      .ver_o          (ver),
      .flip_o         (flip),
      .commit_pending_o(),
      .commit_eff_o    (),
      .commit_cancel_o (cancel_pulse),
      .check_o         (check_start),
      .check_busy_i    (check_busy),
      .refuse_i        (refuse),
      .refuse_ports_i  (refuse_ports),
      .sched_cfg_bank_o(sched_bank),
      .sched_written_o (sched_written),
      .class_cfg_o     (class_cfg),
      .latent_error_i  (1'b0),
      .ver_busy_i     (ver_busy),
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

  // counter block model: one cycle read latency, value names the address
  always @(posedge clk) begin
    if (cnt_rd_en) begin
      cnt_rd_data <= COUNTER_TAG | APB_DW'(cnt_rd_addr);
    end
  end

  // table unit model with random acceptance and response latency
  tbl_data_t table_mem[int unsigned];
  int unsigned tbl_requests = 0;
  bit tbl_pending = 0;
  int tbl_countdown = 0;
  tbl_req_t tbl_taken;
  bit commit_locked_model = 0;
  int unsigned tbl_same_cycle = 0;

  function automatic tbl_data_t entry_pattern(input tbl_id_e tbl,
                                              input logic [TBL_INDEX_W-1:0] index);
    tbl_data_t data;
    for (int word = 0; word < TBL_WORDS; word++) begin
      data[32*word+:32] = {8'(tbl), 8'(word), index};
    end
    return data;
  endfunction

  // answer of the model for a request
  function automatic tbl_rsp_t table_answer_pure(input tbl_req_t req);
    tbl_rsp_t rsp;
    int unsigned key;
    key = {12'(req.tbl), req.view, 3'(0), req.index};
    rsp.index = req.index;
    rsp.status = TST_OK;
    rsp.data = {TBL_WORDS{32'hdead_beef}};
    case (req.op)
      TOP_READ: begin
        rsp.data = table_mem.exists(key) ? table_mem[key] : entry_pattern(req.tbl, req.index);
        rsp.data[TBL_DATA_W-1] = 1'b1;
      end
      TOP_WRITE: ;
      TOP_INSERT: begin
        rsp.status = TST_FULL;
        rsp.index  = 16'h0abc;
      end
      TOP_LOOKUP: begin
        rsp.status = TST_NOT_FOUND;
        rsp.index  = 16'h0123;
        rsp.data   = entry_pattern(req.tbl, ~req.index);
      end
      default:   rsp.status = TST_BAD_OP;
    endcase
    return rsp;
  endfunction

  function automatic tbl_rsp_t table_answer(input tbl_req_t req);
    if (req.op == TOP_WRITE) begin
      table_mem[{12'(req.tbl), req.view, 3'(0), req.index}] = req.data;
    end
    return table_answer_pure(req);
  endfunction

  always @(negedge clk) begin
    tbl_rsp_valid = 1'b0;
    if (tbl_pending) begin
      if (tbl_countdown == 0) begin
        tbl_rsp_valid = 1'b1;
        tbl_rsp = table_answer(tbl_taken);
        tbl_pending = 0;
        tbl_done_cycle = cycle;
      end else begin
        tbl_countdown--;
      end
    end
    tbl_req_ready = !ready_hold && !tbl_pending && ($urandom_range(3) != 0);
    if (tbl_req_valid && tbl_req_ready) begin
      tbl_requests++;
      if (commit_locked_model && (tbl_req.op inside {TOP_WRITE, TOP_INSERT, TOP_DELETE, TOP_FLUSH})) begin
        $error("table: write-type command reached the table while locked");
        errors++;
      end
      tbl_taken = tbl_req;
      if ($urandom_range(4) == 0) begin
        tbl_rsp_valid = 1'b1;
        tbl_rsp = table_answer(tbl_taken);
        tbl_same_cycle++;
        tbl_done_cycle = cycle;
      end else begin
        tbl_pending   = 1;
        tbl_countdown = $urandom_range(6);
      end
    end
  end

  // List check model: busy on the checked ports for check_cycles after the decision, then a
  // refusal of check_refuse if that is set. A cancel stops it.
  int unsigned check_cycles = 0;
  port_mask_t check_ports = 8'h5a;
  port_mask_t check_refuse = '0;
  int unsigned check_left = 0;
  int unsigned checks = 0;
  int unsigned refusals = 0;

  always @(posedge clk) begin
    refuse <= 1'b0;
    if (cancel_pulse || refuse) begin
      check_busy <= '0;
      check_left = 0;
    end else if (check_start) begin
      checks++;
      check_left = check_cycles;
      check_busy <= (check_cycles != 0) ? check_ports : '0;
    end else if (check_left != 0) begin
      check_left--;
      if (check_left == 0) begin
        if (check_refuse != '0) begin
          refuse <= 1'b1;
          refuse_ports <= check_refuse;
          refusals++;
        end else begin
          check_busy <= '0;
        end
      end
    end
  end

  // sync model and version busy flags
  int sync_countdown = -1;
  int unsigned old_busy_cycles = 0;
  int unsigned sync_requests = 0;
  logic old_busy_seen = 1'b0;

  always @(negedge clk) begin
    sync_done = 1'b0;
    if (sync_countdown == 0) begin
      sync_done = 1'b1;
    end
    if (sync_countdown >= 0) begin
      sync_countdown--;
    end
    if (sync_req) begin
      sync_requests++;
      if (old_busy_seen) begin
        $error("commit: sync requested while the old version was busy");
        errors++;
      end
      sync_countdown = $urandom_range(5);
    end
    if (flip) begin
      old_busy_cycles = $urandom_range(old_busy_max, old_busy_min);
    end
    if (old_busy_cycles != 0) begin
      old_busy_cycles--;
    end
    // the new version is busy at random, the old one until its frames drain
    ver_busy[!ver^flip] = (old_busy_cycles != 0);
    ver_busy[ver^flip]  = ($urandom_range(1) == 0);
    #2;
    old_busy_seen = ver_busy[!ver];
  end

  // flip checker against the expected effective time
  bit expect_armed = 0;
  time_t expect_eff = '0;
  logic expect_ver = 1'b0;
  int unsigned flips = 0;
  port_cfg_t [NUM_PORTS-1:0] expect_oper;
  len_t expect_max_len = 1522;
  logic [NUM_PORTS-1:0][NUM_PORT_REGS-1:0][APB_DW-1:0] admin_words;
  logic [APB_DW-1:0] admin_max_len = 1522;
  bit check_oper = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (expect_armed && (now >= expect_eff) && (check_busy == '0)) begin
        if (!flip) begin
          $error("commit: no flip at now %0d, effective %0d", now, expect_eff);
          errors++;
        end
        expect_armed = 0;
        expect_ver   = !expect_ver;
        flips++;
        for (int port = 0; port < NUM_PORTS; port++) begin
          expect_oper[port] = port_expect(admin_words[port]);
        end
        expect_max_len = admin_max_len[LEN_W-1:0];
      end else if (flip) begin
        $error("commit: unexpected flip at now %0d", now);
        errors++;
      end
      #1;
      if (check_oper && !flip) begin
        if (ver !== expect_ver) begin
          $error("commit: version %b, expected %b", ver, expect_ver);
          errors++;
        end
        if ((port_cfg !== expect_oper) || (port_cfg_bank[ver] !== expect_oper)) begin
          $error("commit: operational port configuration differs");
          errors++;
        end
        if (glob_cfg.max_frame_len !== expect_max_len) begin
          $error("commit: operational max frame length %0d, expected %0d", glob_cfg.max_frame_len,
                 expect_max_len);
          errors++;
        end
      end
    end
  end

  // independent effective time
  function automatic time_t effective_time(input time_t base, input logic [31:0] period,
                                           input time_t now_at_arm);
    time_t threshold;
    time_t steps;
    threshold = now_at_arm + COMMIT_LEAD_NS;
    if (base >= threshold) begin
      return base;
    end
    steps = (threshold - base + time_t'(period) - 1) / time_t'(period);
    return base + steps * time_t'(period);
  endfunction

  time_t now_log[int unsigned];

  always @(negedge clk) begin
    now_log[cycle] = now;
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic read_status(output logic [APB_DW-1:0] data);
    apb_read(COMMIT_STATUS, data);
  endtask

  // the bank out of service holds the staged values
  task automatic check_admin_bank();
    port_cfg_t [NUM_PORTS-1:0] staged;
    for (int port = 0; port < NUM_PORTS; port++) begin
      staged[port] = port_expect(admin_words[port]);
    end
    if (port_cfg_bank[!ver] !== staged) begin
      $error("commit: admin bank differs from the staged registers");
      errors++;
    end
  endtask

  task automatic wait_commit_idle(input int unsigned limit);
    logic [APB_DW-1:0] data;
    int unsigned polls = 0;
    do begin
      wait_cycles(20);
      read_status(data);
      polls++;
    end while ((data[1:0] != 2'b00) && (polls < limit));
    if (data[1:0] != 2'b00) begin
      $error("commit: still armed or syncing");
      errors++;
    end
    if (check_oper) begin
      check_admin_bank();
      check(port_cfg_bank[0] === port_cfg_bank[1], "banks equal after the sync");
    end
  endtask

  task automatic set_commit(input time_t base, input logic [31:0] period);
    apb_write(COMMIT_TIME_LO, base[31:0]);
    apb_write(COMMIT_TIME_HI, base[63:32]);
    apb_write(COMMIT_CYCLE, period);
  endtask

  // arm and predict; the lead counts from now in the setup cycle of the write
  task automatic arm_commit(input time_t base, input logic [31:0] period, output time_t effective,
                            output bit arm_error);
    set_commit(base, period);
    apb_write(COMMIT_CTRL, ARM);
    effective = effective_time(base, period, now_log[apb_access_cycle-1]);
    arm_error = (base < now_log[apb_access_cycle-1] + COMMIT_LEAD_NS) && (period == 0);
    commit_locked_model = !arm_error;
    if (!arm_error) begin
      expect_eff   = effective;
      expect_armed = 1;
    end
  endtask

  task automatic write_advances(input int unsigned port, input logic [APB_DW-1:0] hold_ns,
                                input logic [APB_DW-1:0] release_ns);
    apb_write(port_addr(port, 9), hold_ns);
    apb_write(port_addr(port, 10), release_ns);
  endtask

  task automatic write_port(input int unsigned port, input int unsigned reg_index,
                            input logic [APB_DW-1:0] data);
    apb_write(port_addr(port, reg_index), data);
    admin_words[port][reg_index] = data & PORT_REG_MASK[reg_index];
  endtask

  // tests
  task automatic test_reset_and_ready();
    logic [APB_DW-1:0] data;
    #1;
    rst_n = 1'b0;
    #1;
    check(pready === 1'b0, "pready low in reset");
    check(ready === 1'b0, "ready low in reset");
    // an access started in reset completes after it
    apb_allow_wait = 1;
    fork
      apb_read(ID, data);
      begin
        wait_cycles(3);
        rst_n = 1'b1;
      end
    join
    apb_allow_wait = 0;
    check(data === 32'h4354_0100, "access waiting out reset reads ID");
    wait_cycles(5);
    check(ready === 1'b0, "ready low before init done");
    apb_expect(STATUS, 32'h0);
    init_done = 1'b1;
    wait_cycles(1);
    #2;
    check(ready === 1'b1, "ready after init done");
    init_done = 1'b0;
    wait_cycles(5);
    check(ready === 1'b1, "ready holds when init done falls");
    apb_expect(STATUS, 32'h1);
  endtask

  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_VOLATILE
  } access_e;

  task automatic sweep_register(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] reset,
                                input logic [APB_DW-1:0] mask, input access_e access);
    logic [APB_DW-1:0] value;
    if (access != ACC_VOLATILE) begin
      apb_expect(addr, reset);
    end
    if (access == ACC_RW) begin
      apb_write(addr, '1);
      apb_expect(addr, mask);
      apb_write(addr, '0);
      apb_expect(addr, '0);
      value = $urandom;
      apb_write(addr, value);
      apb_expect(addr, value & mask);
      apb_write(addr, reset);
      apb_expect(addr, reset);
    end else begin
      apb_write(addr, '1, 1'b1);
      apb_write(addr, '0, 1'b1);
      if (access == ACC_RO) begin
        apb_expect(addr, reset);
      end
    end
  endtask

  task automatic test_register_sweep();
    sweep_register(ID, 32'h4354_0100, '0, ACC_RO);
    sweep_register(STATUS, 32'h1, '0, ACC_RO);
    sweep_register(IRQ_ENABLE, '0, 32'hf, ACC_RW);
    sweep_register(TIME_LO, '0, '0, ACC_VOLATILE);
    sweep_register(TIME_HI, '0, '0, ACC_VOLATILE);
    sweep_register(FREE_CELLS, 32'(NUM_CELLS), '0, ACC_RO);
    sweep_register(AGE_CTRL, '0, 32'h1, ACC_RW);
    sweep_register(AGE_PERIOD, 32'd1_000_000, '1, ACC_RW);
    sweep_register(COMMIT_TIME_LO, '0, '1, ACC_RW);
    sweep_register(COMMIT_TIME_HI, '0, '1, ACC_RW);
    sweep_register(COMMIT_CYCLE, '0, '1, ACC_RW);
    sweep_register(COMMIT_STATUS, '0, '0, ACC_RO);
    sweep_register(COMMIT_EFF_LO, '0, '0, ACC_RO);
    sweep_register(COMMIT_EFF_HI, '0, '0, ACC_RO);
    sweep_register(COMMIT_COUNT, '0, '0, ACC_RO);
    sweep_register(TBL_INDEX, '0, 32'hffff, ACC_RW);
    sweep_register(TBL_STATUS, '0, '0, ACC_RO);
    sweep_register(MAX_FRAME_LEN, 32'd1522, 32'hfff, ACC_RW);
    sweep_register(MAX_FRAME_LEN + OPER, 32'd1522, '0, ACC_RO);
    for (int word = 0; word < TBL_WORDS; word++) begin
      sweep_register(TBL_DATA + APB_AW'(4 * word), '0, '1, ACC_RW);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int reg_index = 0; reg_index < NUM_PORT_REGS; reg_index++) begin
        sweep_register(port_addr(port, reg_index), port_reset(port, reg_index),
                       PORT_REG_MASK[reg_index], ACC_RW);
        sweep_register(port_addr(port, reg_index) + OPER, port_reset(port, reg_index), '0, ACC_RO);
      end
    end

    // commit control reads 0, table command without start keeps its fields
    apb_expect(COMMIT_CTRL, '0);
    apb_write(TBL_CMD, 32'h7fff_ffff);
    apb_expect(TBL_CMD, 32'h0000_00ff);
    apb_write(TBL_CMD, '0);
    apb_expect(TBL_CMD, '0);
    apb_expect(IRQ_STATUS, '0);
    check(tbl_requests == 0, "no table request from field writes");
  endtask

  task automatic test_errors();
    logic [APB_DW-1:0] data;
    logic [APB_DW-1:0] rdata;
    logic err;
    logic [APB_AW-1:0] unmapped[] = '{
        'h001c,
        'h0028,
        'h003c,
        'h0060,
        'h007c,
        'h008c,
        'h00bc,
        'h0100,
        'h0204,
        'h0284,
        'h1030,
        'h10b0,
        'h10bc,
        'h1800,
        'h2000 + 4 * NUM_PORT_CNT,
        'h207c,
        'h2600,
        'h3000,
        'h8000,
        'hfffc
    };
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1'b1);
      apb_write(unmapped[i], '1, 1'b1);
    end

    // misaligned
    apb_read(AGE_PERIOD + 1, data, 1'b1);
    apb_write(AGE_PERIOD + 2, 32'h1234, 1'b1);
    apb_write(port_addr(3, 0) + 3, 32'h1234, 1'b1);
    apb_expect(AGE_PERIOD, 32'd1_000_000);
    apb_expect(port_addr(3, 0), 32'h0002_0001);

    // partial strobes
    for (int strb = 0; strb < 15; strb++) begin
      apb_transfer(1'b1, AGE_PERIOD, 32'h5555_5555, 4'(strb), rdata, err);
      check(err === 1'b1, "partial strobe write refused");
    end
    apb_expect(AGE_PERIOD, 32'd1_000_000);

    // read-only counters
    apb_write(CNT_BASE + 'h80 + 4, '1, 1'b1);

    // a refused write leaves the interrupt status alone
    apb_expect(IRQ_STATUS, '0);
  endtask

  task automatic test_back_to_back();
    logic [APB_DW-1:0] data;
    // write then read with no idle cycle between the transfers
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = AGE_PERIOD;
    pwdata = 32'h0bad_cafe;
    pstrb = '1;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready && !pslverr, "first transfer completes");
    @(negedge clk);
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = AGE_PERIOD;
    pstrb   = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready && !pslverr && (prdata == 32'h0bad_cafe), "read right after write");
    @(negedge clk);
    penable = 1'b0;
    paddr   = CNT_BASE + 'h180 + 4 * CNT_TX_BYTES;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(prdata == (COUNTER_TAG | {3'd3, 5'(CNT_TX_BYTES)}), "counter read back to back");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_write(AGE_PERIOD, 32'd1_000_000);
    check(glob_cfg.age_period == 32'd1_000_000, "age period drives global config");
    apb_read(AGE_PERIOD, data);
  endtask

  task automatic test_time_and_counters();
    logic [APB_DW-1:0] low;
    logic [APB_DW-1:0] high;
    time_t sampled;
    jump_time(64'h0000_0012_ffff_fff0);
    apb_read(TIME_LO, low);
    sampled = now_log[apb_access_cycle-1];
    check(low == sampled[31:0], "time low word is now in the capture cycle");
    wait_cycles(10);
    apb_read(TIME_HI, high);
    check(high == sampled[63:32], "time high word latched by the low read");
    jump_time(64'h0000_0200_0000_0000);

    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < NUM_PORT_CNT; index++) begin
        apb_expect(CNT_BASE + APB_AW'(port * 'h80 + index * 4),
                   COUNTER_TAG | APB_DW'({3'(port), 5'(index)}));
      end
    end

    apb_write(AGE_CTRL, 32'h1);
    check(glob_cfg.age_en == 1'b1, "age enable drives global config at once");
    apb_write(AGE_CTRL, 32'h0);
    free_count = 13'h0abc;
    apb_expect(FREE_CELLS, 32'h0abc);
    free_count = CELL_CNT_W'(NUM_CELLS);
  endtask

  task automatic test_irq();
    check(irq === 1'b0, "irq low after reset");
    apb_write(IRQ_ENABLE, 32'hf);
    apb_write(TBL_CMD, START | (32'(TOP_READ) << 4) | 32'(TBL_VLAN));
    wait_cycles(20);
    apb_expect(IRQ_STATUS, IRQ_TABLE_DONE);
    check(irq === 1'b1, "irq for table done");
    apb_write(IRQ_ENABLE, 32'h7);
    #2;
    check(irq === 1'b0, "irq masked");
    apb_write(IRQ_ENABLE, 32'h8);
    check(irq === 1'b1, "irq unmasked");
    apb_write(IRQ_STATUS, 32'h7);
    apb_expect(IRQ_STATUS, IRQ_TABLE_DONE);
    apb_write(IRQ_STATUS, IRQ_TABLE_DONE);
    apb_expect(IRQ_STATUS, '0);
    #2;
    check(irq === 1'b0, "irq cleared");
    apb_write(IRQ_ENABLE, 32'h0);
  endtask

  task automatic table_command(input tbl_id_e tbl, input tbl_op_e op, input logic view,
                               input logic [TBL_INDEX_W-1:0] index, input tbl_data_t data,
                               output tbl_rsp_t expected);
    tbl_req_t req;
    logic [APB_DW-1:0] status;
    int unsigned requests_before;
    int unsigned polls;
    bit hold;
    apb_write(TBL_INDEX, 32'(index));
    for (int word = 0; word < TBL_WORDS; word++) begin
      apb_write(TBL_DATA + APB_AW'(4 * word), data[32*word+:32]);
    end
    req = '{tbl: tbl, op: op, view: view, index: index, data: data};
    expected = table_answer_pure(req);
    requests_before = tbl_requests;
    hold = ($urandom_range(2) == 0);
    ready_hold = hold;
    apb_write(TBL_CMD, START | (32'(view) << 7) | (32'(op) << 4) | 32'(tbl));
    if (hold) begin
      // fields are refused while busy, the index register is not
      apb_read(TBL_STATUS, status);
      check(status[0] == 1'b1, "table busy while held");
      apb_write(TBL_DATA + APB_AW'(4 * $urandom_range(TBL_WORDS - 1)), 32'h1, 1'b1);
      apb_write(TBL_CMD, 32'h0, 1'b1);
      apb_write(TBL_CMD, START | 32'(TBL_FDB), 1'b1);
      apb_write(TBL_INDEX, ~32'(index));
      apb_expect(STATUS, 32'h9, 32'h9);
      ready_hold = 0;
    end
    polls = 0;
    do begin
      apb_read(TBL_STATUS, status);
      polls++;
    end while (status[0] && polls < 50);
    check(status[0] == 1'b0, "table command completes");
    check(tbl_requests == requests_before + 1, "one request per command");
    check(tbl_taken == req, "request fields");
    check(status[3:1] == 3'(expected.status), "table status code");
    check(status[31:16] == expected.index, "table result index");
    for (int word = 0; word < TBL_WORDS; word++) begin
      apb_expect(
          TBL_DATA + APB_AW'(4 * word),
          (op inside {TOP_READ, TOP_LOOKUP}) ? expected.data[32*word+:32] : data[32*word+:32]);
    end
  endtask

  task automatic test_table();
    tbl_rsp_t expected;
    tbl_data_t data;
    tbl_op_e ops[] = '{TOP_READ, TOP_WRITE, TOP_INSERT, TOP_DELETE, TOP_LOOKUP, TOP_FLUSH};
    for (int n = 0; n < 60; n++) begin
      for (int word = 0; word < TBL_WORDS; word++) begin
        data[32*word+:32] = $urandom;
      end
      table_command(tbl_id_e'($urandom_range(4, 1)), ops[$urandom_range(5)], 1'($urandom),
                    16'($urandom_range(7)), data, expected);
    end
    // write then read back through the model
    data = '0;
    data[15:0] = 16'h81ff;
    table_command(TBL_VLAN, TOP_WRITE, 1'b0, 16'd77, data, expected);
    table_command(TBL_VLAN, TOP_READ, 1'b0, 16'd77, '0, expected);
    apb_expect(TBL_DATA, 32'h0000_81ff);
    apb_expect(TBL_DATA + 'h3c, 32'h8000_0000);
    check(tbl_same_cycle > 0, "a response met its acceptance cycle");
    apb_write(IRQ_STATUS, '1);
  endtask

  task automatic test_table_before_ready();
    logic [APB_DW-1:0] status;
    apb_write(TBL_CMD, START | 32'(TBL_STREAM));
    wait_cycles(10);
    check(tbl_requests == 0, "command held before ready");
    apb_read(TBL_STATUS, status);
    check(status[0] == 1'b1, "held command is busy");
  endtask

  task automatic check_locked_writes(input bit syncing);
    tbl_rsp_t expected;
    logic [APB_DW-1:0] status;
    int unsigned requests_before;
    for (int port = 0; port < NUM_PORTS; port += 3) begin
      apb_write(port_addr(port, $urandom_range(NUM_PORT_REGS - 1)), $urandom, 1'b1);
    end
    apb_write(MAX_FRAME_LEN, 32'd100, 1'b1);
    apb_write(COMMIT_TIME_LO, 32'd100, 1'b1);
    apb_write(COMMIT_CYCLE, 32'd100, 1'b1);
    apb_write(COMMIT_CTRL, ARM, 1'b1);
    apb_write(COMMIT_CTRL, ARM | CANCEL, 1'b1);
    apb_write(AGE_PERIOD, 32'd77);
    apb_write(AGE_PERIOD, 32'd1_000_000);
    apb_expect(MAX_FRAME_LEN, admin_max_len);

    // table writes complete at once with LOCKED, reads still run
    requests_before = tbl_requests;
    apb_write(TBL_INDEX, 32'd9);
    apb_write(TBL_CMD, START | (32'(TOP_WRITE) << 4) | 32'(TBL_STREAM));
    apb_read(TBL_STATUS, status);
    check(status == {16'd9, 12'd0, 3'(TST_LOCKED), 1'b0}, "locked table write status");
    apb_expect(IRQ_STATUS, IRQ_TABLE_DONE, IRQ_TABLE_DONE);
    apb_write(IRQ_STATUS, IRQ_TABLE_DONE);
    apb_write(TBL_CMD, START | (32'(TOP_FLUSH) << 4) | 32'(TBL_FDB));
    check(tbl_requests == requests_before, "locked commands do not reach the table");
    if (!syncing) begin
      table_command(TBL_SID, TOP_LOOKUP, 1'b1, 16'd3, '0, expected);
    end
  endtask

  task automatic test_commit_future();
    time_t effective;
    bit arm_error;
    logic [APB_DW-1:0] data;
    check_oper = 1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int reg_index = 0; reg_index < NUM_PORT_REGS; reg_index++) begin
        admin_words[port][reg_index] = port_reset(port, reg_index);
        expect_oper[port] = port_expect(admin_words[port]);
      end
    end

    // staged values stay out of the operational view until the flip
    write_port(2, 0, 32'h0001_2345);
    write_port(5, 2, 32'h0012_3456);
    write_port(0, 1, 32'h2);
    write_port(7, 4, 32'h100);
    apb_write(MAX_FRAME_LEN, 32'd2000);
    admin_max_len = 2000;
    apb_expect(port_addr(2, 0) + OPER, 32'h0002_0001);
    apb_expect(MAX_FRAME_LEN + OPER, 32'd1522);
    check_admin_bank();

    old_busy_min = 300;
    old_busy_max = 400;
    arm_commit(now + 64'd50_001, 32'd0, effective, arm_error);
    check(!arm_error, "future time arms");
    apb_expect(COMMIT_EFF_LO, effective[31:0]);
    apb_read(STATUS, data);
    check(data[1] == 1'b1, "status armed");
    check_locked_writes(0);
    wait_cycles(100);
    apb_expect(COMMIT_EFF_LO, effective[31:0]);
    apb_expect(COMMIT_EFF_HI, effective[63:32]);
    apb_expect(COMMIT_STATUS, 32'h1);
    wait (flip);
    @(negedge clk);
    apb_read(COMMIT_STATUS, data);
    if (data[1]) begin
      check_locked_writes(1);
    end
    wait_commit_idle(1000);
    commit_locked_model = 0;
    old_busy_min = 1;
    old_busy_max = 40;
    apb_expect(COMMIT_STATUS, 32'h4);
    apb_expect(COMMIT_COUNT, 32'd1);
    apb_expect(IRQ_STATUS, IRQ_COMMIT_DONE, IRQ_COMMIT_DONE);
    apb_write(IRQ_STATUS, '1);
    apb_expect(port_addr(2, 0) + OPER, 32'h0001_2345);
    apb_expect(port_addr(5, 2) + OPER, 32'h0012_3456);
    apb_expect(MAX_FRAME_LEN + OPER, 32'd2000);
    check(port_cfg[2].pvid == 12'h345 && port_cfg[2].default_pcp == 3'd2, "pvid and pcp fields");
    check(port_cfg[0].speed == SPEED_100M, "speed field");
  endtask

  task automatic test_commit_past(input int unsigned count);
    time_t effective;
    time_t base;
    logic [31:0] period;
    bit arm_error;
    for (int n = 0; n < count; n++) begin
      for (int k = 0; k < 3; k++) begin
        write_port($urandom_range(NUM_PORTS - 1), $urandom_range(NUM_PORT_REGS - 1), $urandom);
      end
      period = (n % 3 == 0) ? $urandom_range(20_000, 1) : $urandom_range(3_000_000, 1);
      if (n == 1) begin
        period = 32'hffff_ffff;
      end
      base = now - time_t'($urandom_range(5_000_000));
      if (n == 2) begin
        base = now + 64'd3999 - 64'($urandom_range(100));
      end
      if (n == 3) begin
        base = now - (64'd1 << 40);
      end
      if (n == 4) begin
        period = 32'd1;
      end
      // with the clock stopped, the lead boundary itself and one below it
      if (n == 5 || n == 6) begin
        now_step = 0;
        wait_cycles(2);
        base   = now + COMMIT_LEAD_NS - time_t'(n - 5);
        period = (n == 5) ? 32'd0 : 32'd7;
      end
      check_admin_bank();
      arm_commit(base, period, effective, arm_error);
      check(!arm_error, "past time with a cycle arms");
      if (n == 5) begin
        check(effective == base, "time at the lead boundary is taken as is");
      end
      if (n == 6) begin
        check(effective == base + 7, "time one below the lead moves one cycle");
      end
      wait_cycles(80);
      now_step = NOW_STEP_NS;
      apb_expect(COMMIT_EFF_LO, effective[31:0]);
      apb_expect(COMMIT_EFF_HI, effective[63:32]);
      // a slow period may put the effective time far ahead, so jump the clock close to it
      if (effective > now + 64'd200_000) begin
        jump_time(effective - 64'd60);
      end
      wait_commit_idle(5000);
      commit_locked_model = 0;
      check(!expect_armed, "commit flipped");
    end
  endtask

  task automatic test_commit_error();
    time_t effective;
    bit arm_error;
    int unsigned requests_before;
    requests_before = flips;
    arm_commit(now - 64'd10, 32'd0, effective, arm_error);
    check(arm_error, "past time without cycle is an error");
    // the arm is decided in its write cycle
    apb_expect(COMMIT_STATUS, 32'h8);
    apb_expect(IRQ_STATUS, IRQ_COMMIT_ERROR, IRQ_COMMIT_ERROR);
    apb_write(IRQ_STATUS, IRQ_COMMIT_ERROR);
    // just short of the lead is past too
    arm_commit(now + 64'd3900, 32'd0, effective, arm_error);
    check(arm_error, "time inside the lead without cycle is an error");
    wait_cycles(10);
    apb_expect(COMMIT_STATUS, 32'h8);
    write_port(1, 3, 32'h0f);
    apb_write(IRQ_STATUS, '1);
    check(flips == requests_before, "no flip after an arm error");
  endtask

  task automatic test_commit_cancel();
    time_t effective;
    bit arm_error;
    int unsigned requests_before;
    int unsigned cancels_before;
    requests_before = flips;
    cancels_before = cancels;
    arm_commit(now + 64'd20_000, 32'd0, effective, arm_error);
    wait_cycles(50);
    check(cancels == cancels_before, "no cancel pulse while armed");
    apb_write(COMMIT_CTRL, CANCEL);
    wait_cycles(2);
    check(cancels == cancels_before + 1, "one cancel pulse for a cancelled commit");
    expect_armed = 0;
    commit_locked_model = 0;
    apb_expect(COMMIT_STATUS, 32'h0);
    wait_cycles(20_000 / NOW_STEP_NS + 100);
    check(flips == requests_before, "cancelled commit does not flip");
    // cancel in the middle of the remainder computation
    arm_commit(now - 64'd1000, 32'd777, effective, arm_error);
    wait_cycles(20);
    apb_write(COMMIT_CTRL, CANCEL);
    expect_armed = 0;
    commit_locked_model = 0;
    apb_expect(COMMIT_STATUS, 32'h0);
    wait_cycles(3000);
    // cancel when idle is ignored
    apb_write(COMMIT_CTRL, CANCEL);
    check(flips == requests_before, "no flip after cancel");
    check(cancels == cancels_before + 2, "no cancel pulse when idle");
    write_port(4, 5, 32'h321);
  endtask

  // list and hold registers: staged, written flags per port, taken at the flip
  task automatic test_sched_regs();
    time_t effective;
    bit arm_error;
    check(sched_written == '0, "no list written");
    apb_write(port_addr(3, 7), 32'd123_456);
    apb_write(port_addr(3, 6), 32'd300);
    apb_write(port_addr(6, 9), 32'hffff_f234);
    apb_write(port_addr(6, 10), 32'd77);
    check(sched_written == 8'b0000_1000, "only the list registers mark a list written");
    apb_expect(port_addr(3, 7), 32'd123_456);
    apb_expect(port_addr(3, 6), 32'd300);
    apb_expect(port_addr(6, 9), 32'h234);
    apb_expect(port_addr(3, 7) + OPER, 32'd0);
    check(sched_bank[!ver][3].cycle_time == 32'd123_456 && sched_bank[!ver][3].gcl_len == 9'd300,
          "admin list registers");
    check(sched_bank[ver][3].cycle_time == '0, "operational list registers before the flip");
    arm_commit(now + 64'd30_000, 32'd0, effective, arm_error);
    check(!arm_error, "list commit arms");
    apb_write(port_addr(3, 8), 32'd5, 1'b1);
    wait (flip);
    @(posedge clk);
    @(negedge clk);
    check(sched_bank[ver][3].cycle_time == 32'd123_456 && sched_bank[ver][6].hold_adv == 12'h234
          && sched_bank[ver][6].rel_adv == 12'd77, "list registers operational at the flip");
    check(sched_written == 8'b0000_1000, "written flag held until the sync");
    wait_commit_idle(1000);
    commit_locked_model = 0;
    check(sched_written == '0, "written flags cleared by the sync");
    check(sched_bank[0] === sched_bank[1], "list register banks equal after the sync");
    apb_expect(port_addr(3, 7) + OPER, 32'd123_456);
    apb_write(IRQ_STATUS, '1);
  endtask

  // shaper and maximum SDU registers are staged and take effect at the flip
  task automatic test_class_regs();
    time_t effective;
    bit arm_error;
    logic [APB_AW-1:0] base;
    base = APB_AW'('h1000 + 'h100 * 5);
    apb_write(base + 'h2c, 32'hffff_ffff);
    apb_expect(base + 'h2c, 32'h0000_7171);
    apb_write(base + 'h2c, 32'h0000_1061);
    apb_write(base + 'h4c, 32'hffff_f5ee);
    apb_write(base + 'h60, 32'hff12_3456);
    apb_write(base + 'h64, 32'h0065_4321);
    apb_write(base + 'h78, 32'hfff8_0001);
    apb_write(base + 'h7c, 32'h0004_0002);
    apb_expect(base + 'h4c, 32'h0000_05ee);
    apb_expect(base + 'h60, 32'h0012_3456);
    apb_expect(base + 'h78, 32'h0008_0001);
    apb_expect(base + 'h7c, 32'h0004_0002);
    apb_expect(base + 'h2c + OPER, '0);
    apb_expect(base + 'h4c + OPER, '0);
    check(class_cfg[5] == '0, "operational class registers before the flip");
    check(sched_written == '0, "class registers do not mark a list written");
    arm_commit(now + 64'd30_000, 32'd0, effective, arm_error);
    check(!arm_error, "class register commit arms");
    apb_write(base + 'h60, 32'd5, 1'b1);
    wait (flip);
    @(posedge clk);
    @(negedge clk);
    check(class_cfg[5].shaper[0].enable && class_cfg[5].shaper[0].tc == 3'd6
          && class_cfg[5].shaper[1].enable == 1'b0 && class_cfg[5].shaper[1].tc == 3'd1,
          "shaper control operational at the flip");
    check(class_cfg[5].max_sdu[3] == 12'h5ee && class_cfg[5].max_sdu[2] == '0,
          "maximum SDU operational at the flip");
    check(class_cfg[5].shaper[0].idle_slope == 24'h12_3456
          && class_cfg[5].shaper[0].send_slope == 24'h65_4321
          && class_cfg[5].shaper[1].hi_credit == 20'h8_0001
          && class_cfg[5].shaper[1].lo_credit == 20'h4_0002, "shaper parameters at the flip");
    check(class_cfg[4] == '0, "other ports unchanged");
    wait_commit_idle(1000);
    commit_locked_model = 0;
    apb_expect(base + 'h2c + OPER, 32'h0000_1061);
    apb_expect(base + 'h64 + OPER, 32'h0065_4321);
    apb_expect(base + 'h64, 32'h0065_4321);
    apb_write(IRQ_STATUS, '1);
  endtask

  task automatic test_commit_time_step();
    time_t effective;
    bit arm_error;
    int unsigned requests_before;
    // forward step past the effective time flips in the step cycle
    requests_before = flips;
    arm_commit(now + 64'd100_000, 32'd0, effective, arm_error);
    wait_cycles(100);
    jump_time(effective + 64'd5_000_000);
    wait_commit_idle(100);
    commit_locked_model = 0;
    check(flips == requests_before + 1, "forward step flips");
    // backward step delays the flip to the new time
    arm_commit(now + 64'd10_000, 32'd0, effective, arm_error);
    wait_cycles(100);
    jump_time(now - 64'd30_000);
    wait_cycles(10_000 / NOW_STEP_NS);
    check(flips == requests_before + 1, "backward step delays the flip");
    wait_commit_idle(2000);
    commit_locked_model = 0;
    check(flips == requests_before + 2, "flip after backward step");
  endtask

  // arm while a table write is outstanding: the lead starts once it completes
  task automatic test_commit_table_busy();
    time_t base;
    time_t effective;
    logic [APB_DW-1:0] status;
    ready_hold = 1;
    apb_write(TBL_CMD, START | (32'(TOP_WRITE) << 4) | 32'(TBL_VLAN));
    base = now - 64'd100;
    set_commit(base, 32'd1000);
    apb_write(COMMIT_CTRL, ARM);
    wait_cycles(40);
    apb_expect(COMMIT_STATUS, 32'h1);
    apb_expect(STATUS, 32'hb);
    ready_hold = 0;
    do begin
      apb_read(TBL_STATUS, status);
    end while (status[0]);
    commit_locked_model = 1;
    effective = effective_time(base, 32'd1000, now_log[tbl_done_cycle]);
    expect_eff = effective;
    expect_armed = 1;
    wait_cycles(80);
    apb_expect(COMMIT_EFF_LO, effective[31:0]);
    apb_expect(COMMIT_EFF_HI, effective[63:32]);
    wait_commit_idle(1000);
    commit_locked_model = 0;
    apb_write(IRQ_STATUS, '1);
  endtask

  // the list check delays the flip, a refusal disarms the commit as a cancel does
  task automatic test_commit_check();
    time_t effective;
    bit arm_error;
    int unsigned flips_before;
    int unsigned cancels_before;
    int unsigned checks_before;
    logic [APB_DW-1:0] data;

    // a forward step past the effective time flips when the check ends
    flips_before = flips;
    checks_before = checks;
    check_cycles = 300;
    arm_commit(now + 64'd100_000, 32'd0, effective, arm_error);
    check(checks == checks_before + 1, "check started at the decision");
    wait_cycles(10);
    check(check_busy != '0, "check busy");
    jump_time(effective + 64'd1_000);
    wait_cycles(100);
    check(flips == flips_before, "no flip while the check is busy");
    apb_expect(COMMIT_STATUS, 32'h1);
    wait_commit_idle(100);
    commit_locked_model = 0;
    check(flips == flips_before + 1, "flip after the check");
    apb_expect(COMMIT_STATUS, 32'h4);

    // a refusal while armed
    cancels_before = cancels;
    check_cycles = 200;
    check_refuse = 8'h24;
    arm_commit(now + 64'd20_000, 32'd0, effective, arm_error);
    wait_cycles(250);
    expect_armed = 0;
    commit_locked_model = 0;
    check(cancels == cancels_before + 1, "a refusal cancels");
    apb_expect(COMMIT_STATUS, 32'h0000_2418);
    apb_expect(IRQ_STATUS, IRQ_COMMIT_ERROR, IRQ_COMMIT_ERROR);
    apb_write(IRQ_STATUS, '1);
    wait_cycles(20_000 / NOW_STEP_NS);
    check(flips == flips_before + 1, "refused commit does not flip");

    // a refusal during the computation of a past effective time
    check_cycles = 20;
    check_refuse = 8'h80;
    arm_commit(now - 64'd1000, 32'd777, effective, arm_error);
    wait_cycles(10);
    apb_expect(COMMIT_STATUS, 32'h1);
    wait_cycles(30);
    expect_armed = 0;
    commit_locked_model = 0;
    check(cancels == cancels_before + 2, "a refusal in the computation cancels");
    apb_expect(COMMIT_STATUS, 32'h0000_8018);
    apb_expect(IRQ_STATUS, IRQ_COMMIT_ERROR, IRQ_COMMIT_ERROR);
    apb_write(IRQ_STATUS, '1);

    // an accepted arm clears the refusal, a cancel stops the check
    check_refuse = '0;
    check_cycles = 500;
    arm_commit(now + 64'd50_000, 32'd0, effective, arm_error);
    apb_expect(COMMIT_STATUS, 32'h1);
    wait_cycles(50);
    apb_write(COMMIT_CTRL, CANCEL);
    expect_armed = 0;
    commit_locked_model = 0;
    wait_cycles(2);
    check(check_busy == '0 && refusals == 2, "cancel stops the check");
    apb_expect(COMMIT_STATUS, 32'h0);
    check_cycles = 0;

    // the advance bound, checked at the decision with no check started
    checks_before = checks;
    write_advances(3, 641, 0);
    arm_commit(now + 64'd50_000, 32'd0, effective, arm_error);
    expect_armed = 0;
    commit_locked_model = 0;
    apb_expect(COMMIT_STATUS, 32'h0000_0828);
    apb_expect(IRQ_STATUS, IRQ_COMMIT_ERROR, IRQ_COMMIT_ERROR);
    apb_write(IRQ_STATUS, '1);
    write_advances(3, 640, 640);
    write_advances(0, 0, 4095);
    write_advances(7, 700, 12);
    arm_commit(now - 64'd10, 32'd0, effective, arm_error);
    expect_armed = 0;
    commit_locked_model = 0;
    apb_expect(COMMIT_STATUS, 32'h0000_8128);
    check(checks == checks_before, "no check after an advance refusal");
    write_advances(0, 640, 0);
    write_advances(7, 0, 640);
    arm_commit(now + 64'd50_000, 32'd0, effective, arm_error);
    check(checks == checks_before + 1, "advances at the bound arm");
    apb_expect(COMMIT_STATUS, 32'h1);
    wait_commit_idle(100_000);
    commit_locked_model = 0;
    check(flips == flips_before + 2, "flip with advances at the bound");
    check(sched_bank[ver][3].hold_adv == 12'd640 && sched_bank[ver][0].hold_adv == 12'd640,
          "advances taken at the flip");
    apb_read(COMMIT_STATUS, data);
    check(data == 32'h4, "done without refusal bits");
    apb_write(IRQ_STATUS, '1);
  endtask

  initial begin
    time_t effective;
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    test_reset_and_ready();
    test_register_sweep();
    test_errors();
    test_back_to_back();
    test_time_and_counters();
    test_irq();
    test_table();
    test_commit_future();
    test_commit_past(12);
    test_commit_error();
    test_commit_cancel();
    test_sched_regs();
    test_class_regs();
    test_commit_time_step();
    test_commit_table_busy();
    test_commit_check();
    check(sync_requests == flips, "one sync per flip");
    check(flips >= 16, "commits ran");

    // reset clears ready and holds table commands until init done
    check_oper = 0;
    rst_n = 1'b0;
    wait_cycles(3);
    check(ready === 1'b0 && pready === 1'b0, "reset drops ready and pready");
    rst_n = 1'b1;
    tbl_requests = 0;
    wait_cycles(2);
    test_table_before_ready();
    init_done = 1'b1;
    wait_cycles(20);
    check(tbl_requests == 1, "held command runs after ready");

    if (errors == 0) begin
      $display("PASS tb_ct_cfg (%0d flips)", flips);
    end else begin
      $display("FAIL tb_ct_cfg: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_ct_cfg: timeout");
    $finish;
  end

endmodule
