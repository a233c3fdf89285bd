// List check against a copy that differs only in the value of fetched_q left by a stop. The
// outputs must agree in every cycle after the first reset.
module check_fetched_equiv
  import ct_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 start_i,
    input logic                 stop_i,
    input logic [GCL_LEN_W-1:0] len_i,
    input logic [         31:0] cycle_i,
    input logic                 free_i,
    input gcl_word_t            ram_rdata_i
);

  // state_e of the check, which cannot be named across the hierarchy
  localparam logic [1:0] ST_IDLE = 2'd0;

  typedef struct packed {
    logic              ram_req;
    logic              ram_en;
    logic              ram_we;
    logic [GCL_AW-1:0] ram_addr;
    gcl_word_t         ram_wdata;
    logic              busy;
    logic              scanned;
    logic              refused;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  // reset in the first cycle, and at any time after
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (started_q || !rst_ni);

  ct_gcl_check_gold gold (
      .*,
      .ram_req_o  (gold_out.ram_req),
      .ram_en_o   (gold_out.ram_en),
      .ram_we_o   (gold_out.ram_we),
      .ram_addr_o (gold_out.ram_addr),
      .ram_wdata_o(gold_out.ram_wdata),
      .busy_o     (gold_out.busy),
      .scanned_o  (gold_out.scanned),
      .refused_o  (gold_out.refused)
  );

  ct_gcl_check_gate gate (
      .*,
      .ram_req_o  (gate_out.ram_req),
      .ram_en_o   (gate_out.ram_en),
      .ram_we_o   (gate_out.ram_we),
      .ram_addr_o (gate_out.ram_addr),
      .ram_wdata_o(gate_out.ram_wdata),
      .busy_o     (gate_out.busy),
      .scanned_o  (gate_out.scanned),
      .refused_o  (gate_out.refused)
  );

  always_comb assert (gold_out == gate_out);

  // every other register agrees, as listed by prove.sh
  always_comb begin
    `include "same_registers.svh"
  end

  // The flag differs only after a stop, which leaves the check idle, and the start that ends the
  // idle state clears it in both.
  always_comb assert ((gold.state_q == ST_IDLE) || (gold.fetched_q == gate.fetched_q));

endmodule
