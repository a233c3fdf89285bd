module ct_tb_top;

  import ct_pkg::*;
  import ct_model_pkg::*;
  import ct_tb_pkg::*;

  localparam time CLOCK_HIGH = 1562ps;
  localparam time CLOCK_LOW = 1563ps;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned READY_TIMEOUT = 200_000;
  localparam int unsigned QUIET_CYCLES = 6_000;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 4_000_000;
  localparam int unsigned FLUSH_FRAME_BYTES = 60;

  logic clk;
  logic rst_n;
  logic ready;

  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0] rx_tlast;
  logic [NUM_PORTS-1:0] rx_tuser;
  logic [NUM_PORTS-1:0] rx_tvalid;
  logic [NUM_PORTS-1:0] rx_tready;

  logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_e_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_e_tkeep;
  logic [NUM_PORTS-1:0] tx_e_tlast;
  logic [NUM_PORTS-1:0] tx_e_tvalid;
  logic [NUM_PORTS-1:0] tx_e_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_p_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_p_tkeep;
  logic [NUM_PORTS-1:0] tx_p_tlast;
  logic [NUM_PORTS-1:0] tx_p_tvalid;
  logic [NUM_PORTS-1:0] tx_p_tready;
  logic [NUM_PORTS-1:0] hold;

  logic [PTP_W-1:0] ptp_time;

  logic [APB_AW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DW-1:0] pwdata;
  logic [APB_DW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;
  longint unsigned progress_cycles;
  longint progress_us;

  // clock and cycle count
  // A falling edge ahead of the first clock edge resets every flop at once, also when the
  // simulator starts them from random values.
  localparam time RESET_EDGE = 100ps;

  initial begin
    rst_n = 1'b1;
    #RESET_EDGE rst_n = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever begin
      #CLOCK_LOW clk = 1'b1;
      #CLOCK_HIGH clk = 1'b0;
    end
  end

  always @(posedge clk) cycle++;

  ct_switch u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ready_o      (ready),
      .rx_tdata_i   (rx_tdata),
      .rx_tkeep_i   (rx_tkeep),
      .rx_tlast_i   (rx_tlast),
      .rx_tuser_i   (rx_tuser),
      .rx_tvalid_i  (rx_tvalid),
      .rx_tready_o  (rx_tready),
      .tx_e_tdata_o (tx_e_tdata),
      .tx_e_tkeep_o (tx_e_tkeep),
      .tx_e_tlast_o (tx_e_tlast),
      .tx_e_tvalid_o(tx_e_tvalid),
      .tx_e_tready_i(tx_e_tready),
      .tx_p_tdata_o (tx_p_tdata),
      .tx_p_tkeep_o (tx_p_tkeep),
      .tx_p_tlast_o (tx_p_tlast),
      .tx_p_tvalid_o(tx_p_tvalid),
      .tx_p_tready_i(tx_p_tready),
      .hold_o       (hold),
      .ptp_time_i   (ptp_time),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_o        (irq)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    ct_tb_rx_bfm #(
        .PORT(port)
    ) u_rx (
        .clk_i   (clk),
        .ptp_time_i(ptp_time),
        .tdata_o (rx_tdata[port]),
        .tkeep_o (rx_tkeep[port]),
        .tlast_o (rx_tlast[port]),
        .tuser_o (rx_tuser[port]),
        .tvalid_o(rx_tvalid[port]),
        .tready_i(rx_tready[port])
    );

    ct_tb_tx_bfm #(
        .PORT(port)
    ) u_tx (
        .clk_i     (clk),
        .ready_i   (ready),
        .hold_i    (hold[port]),
        .e_tdata_i (tx_e_tdata[port]),
        .e_tkeep_i (tx_e_tkeep[port]),
        .e_tlast_i (tx_e_tlast[port]),
        .e_tvalid_i(tx_e_tvalid[port]),
        .e_tready_o(tx_e_tready[port]),
        .p_tdata_i (tx_p_tdata[port]),
        .p_tkeep_i (tx_p_tkeep[port]),
        .p_tlast_i (tx_p_tlast[port]),
        .p_tvalid_i(tx_p_tvalid[port]),
        .p_tready_o(tx_p_tready[port])
    );

    ct_tb_tx_monitor #(
        .PORT(port)
    ) u_tx_monitor (
        .clk_i     (clk),
        .ready_i   (ready),
        .ptp_time_i(ptp_time),
        .hold_i    (hold[port]),
        .e_tdata_i (tx_e_tdata[port]),
        .e_tkeep_i (tx_e_tkeep[port]),
        .e_tlast_i (tx_e_tlast[port]),
        .e_tvalid_i(tx_e_tvalid[port]),
        .e_tready_i(tx_e_tready[port]),
        .p_tdata_i (tx_p_tdata[port]),
        .p_tkeep_i (tx_p_tkeep[port]),
        .p_tlast_i (tx_p_tlast[port]),
        .p_tvalid_i(tx_p_tvalid[port]),
        .p_tready_i(tx_p_tready[port])
    );
  end

  ct_tb_apb_master u_apb (
      .clk_i    (clk),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  ct_tb_ptp u_ptp (
      .clk_i     (clk),
      .ptp_time_o(ptp_time)
  );

  ct_tb_cell_monitor u_cells (
      .clk_i          (clk),
      .rst_ni         (u_dut.rst_n),
      .alloc_valid_i  (u_dut.alloc_valid),
      .alloc_cell_i   (u_dut.alloc_cell),
      .alloc_pop_i    (u_dut.alloc_pop),
      .cell_wr_valid_i(u_dut.cell_wr_valid),
      .cell_wr_i      (u_dut.cell_wr),
      .cell_wr_ready_i(u_dut.cell_wr_ready),
      .rx_free_valid_i(u_dut.rx_free_valid),
      .rx_free_i      (u_dut.rx_free),
      .rx_free_ready_i(u_dut.rx_free_ready),
      .q_free_valid_i (u_dut.q_free_valid),
      .q_free_i       (u_dut.q_free),
      .q_free_ready_i (u_dut.q_free_ready)
  );

  `include "ct_tb_tsn_check.svh"
  `include "ct_tb_model_hooks.svh"
  `include "ct_tb_env.svh"

  // Every test is a method of one class, so each compiles to a function of its own and the
  // build can spread over many files. Module tasks would be inlined into a single process.
  class ct_tb_tests extends ct_tb_env;
    `include "ct_tb_tests.svh"
  endclass

  ct_tb_tests suite;

  // watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      tb_error($sformatf("watchdog expired after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // progress of long runs, with the speed since the previous line
  always @(posedge clk) begin
    if (progress_cycles != 0 && cycle != 0 && cycle % progress_cycles == 0) begin
      $display("progress: cycle %0d, %0d frames out, %0d cycles per second", cycle, tx_total(),
               progress_cycles * 1_000_000 / longint'(ct_tb_wall_us() - progress_us + 1));
      $fflush();
      progress_us = ct_tb_wall_us();
    end
  end

  function automatic longint unsigned tx_total();
    longint unsigned total;
    total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += tx_count[port][0] + tx_count[port][1];
    return total;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unicast";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    if (!$value$plusargs("progress=%d", progress_cycles)) progress_cycles = 0;
    progress_us = ct_tb_wall_us();
    void'($urandom(seed));
    default_options();
    if (!$value$plusargs("tx_trace=%d", tx_trace_port)) tx_trace_port = -1;
    $display("test %s seed %0d", test_name, seed);
    suite = new();
    suite.run_test(test_name);
    finish_test();
  end

endmodule
