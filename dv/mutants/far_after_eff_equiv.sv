// Far close against a copy that differs only in the reset value of the run past the effective
// time. The outputs must agree in every cycle after the first reset.
module far_after_eff_equiv
  import ct_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic            [         7:0] adv_i,
    input logic                           kill_i,
    input logic                           ready_i,
    input logic signed     [        35:0] front_i,
    input logic                           mid_i,
    input logic            [        33:0] offset_i,
    input logic            [        33:0] length_i,
    input logic            [        33:0] cycle_i,
    input logic signed     [        35:0] eff_i,
    input logic                           end_i,
    input logic                           pend_i,
    input gcl_run_t        [NUM_TC-1:0]   run_i,
    input gcl_run_t        [NUM_TC-1:0]   head_i,
    input logic            [NUM_TC-1:0]   head_full_i,
    input gcl_run_t        [NUM_TC-1:0]   admin_head_i,
    input logic            [NUM_TC-1:0]   admin_full_i
);

  logic gold_valid;
  logic gate_valid;
  gcl_run_t [NUM_TC-1:0] gold_far;
  gcl_run_t [NUM_TC-1:0] gate_far;

  // reset in the first cycle, and at any time after
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (started_q || !rst_ni);

  ct_gcl_far_gold gold (
      .*,
      .valid_o(gold_valid),
      .far_o  (gold_far)
  );

  ct_gcl_far_gate gate (
      .*,
      .valid_o(gate_valid),
      .far_o  (gate_far)
  );

  always_comb assert ((gold_valid == gate_valid) && (gold_far == gate_far));

  // every other register agrees, as listed by prove.sh
  always_comb begin
    `include "same_registers.svh"
  end

  // The run past the effective time is loaded in every cycle and read only where its class
  // uses it, which no class does in the first cycle after a reset.
  for (genvar tc = 0; tc < NUM_TC; tc++) begin : g_class
    always_comb assert (!gold.use_eff2_q[tc] || (gold.after_eff2_q[tc] == gate.after_eff2_q[tc]));
  end

endmodule
