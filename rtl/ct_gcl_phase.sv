`include "ct_assert.svh"

module ct_gcl_phase
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         start_i,
    input time_t        now_i,
    input time_t        base_i,
    input logic  [31:0] cycle_i,

    output logic        busy_o,
    output logic        done_o,
    output logic [32:0] delay_o
);

  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned STEP_W = $clog2(TIME_W);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_THRESHOLD,
    ST_DIFF_LOW,
    ST_DIFF_HIGH,
    ST_DIVIDE,
    ST_ADJUST
  } state_e;

  state_e state_q;
  logic [HALF_W:0] low_q;
  logic [HALF_W-1:0] high_q;
  time_t base_q;
  logic [31:0] cycle_q;
  logic [HALF_W:0] ahead_low_q;
  logic [HALF_W:0] behind_low_q;
  time_t dividend_q;
  logic behind_q;
  logic [31:0] remainder_q;
  logic [STEP_W-1:0] step_q;
  logic [32:0] delay_q;
  logic done_q;

  logic [32:0] partial;
  logic [HALF_W-1:0] ahead_high;
  logic [HALF_W-1:0] behind_high;

  assign partial = {remainder_q, dividend_q[TIME_W-1]};
  assign ahead_high = high_q - base_q[TIME_W-1:HALF_W] - HALF_W'(ahead_low_q[HALF_W]);
  assign behind_high = base_q[TIME_W-1:HALF_W] - high_q - HALF_W'(behind_low_q[HALF_W]);

  // threshold now + lead, then |threshold - base| and its remainder by the cycle, one bit a
  // cycle, with each 64-bit add split over two cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      low_q        <= '0;
      high_q       <= '0;
      base_q       <= '0;
      cycle_q      <= '0;
      ahead_low_q  <= '0;
      behind_low_q <= '0;
      dividend_q   <= '0;
      behind_q     <= 1'b0;
      remainder_q  <= '0;
      step_q       <= '0;
      delay_q      <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        low_q   <= {1'b0, now_i[HALF_W-1:0]} + (HALF_W + 1)'(GCL_RESTART_LEAD_NS);
        high_q  <= now_i[TIME_W-1:HALF_W];
        base_q  <= base_i;
        cycle_q <= cycle_i;
        state_q <= ST_THRESHOLD;
      end else begin
        unique case (state_q)
          ST_IDLE: ;
          ST_THRESHOLD: begin
            high_q  <= high_q + HALF_W'(low_q[HALF_W]);
            state_q <= ST_DIFF_LOW;
          end
          ST_DIFF_LOW: begin
            ahead_low_q  <= {1'b0, low_q[HALF_W-1:0]} - {1'b0, base_q[HALF_W-1:0]};
            behind_low_q <= {1'b0, base_q[HALF_W-1:0]} - {1'b0, low_q[HALF_W-1:0]};
            state_q      <= ST_DIFF_HIGH;
          end
          ST_DIFF_HIGH: begin
            behind_q <= ahead_high[HALF_W-1];
            dividend_q  <= ahead_high[HALF_W-1] ? {behind_high, behind_low_q[HALF_W-1:0]}
                                                : {ahead_high, ahead_low_q[HALF_W-1:0]};
            remainder_q <= '0;
            step_q <= '0;
            state_q <= ST_DIVIDE;
          end
          ST_DIVIDE: begin
            remainder_q <= (partial >= {1'b0, cycle_q}) ? 32'(partial - {1'b0, cycle_q})
                                                        : partial[31:0];
            dividend_q <= dividend_q << 1;
            step_q <= step_q + 1'b1;
            if (step_q == STEP_W'(TIME_W - 1)) begin
              state_q <= ST_ADJUST;
            end
          end
          default: begin
            if (behind_q || remainder_q == '0) begin
              delay_q <= 33'(GCL_RESTART_LEAD_NS) + 33'(remainder_q);
            end else begin
              delay_q <= 33'(GCL_RESTART_LEAD_NS) + 33'(cycle_q - remainder_q);
            end
            done_q  <= 1'b1;
            state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

  assign busy_o  = state_q != ST_IDLE;
  assign done_o  = done_q;
  assign delay_o = delay_q;

  `CT_ASSERT(a_cycle_nonzero, (state_q == ST_DIVIDE) |-> (cycle_q != '0))
  `CT_ASSERT(a_remainder_range, (state_q == ST_ADJUST) |-> (remainder_q < cycle_q))
  `CT_ASSERT(a_done_pulse, done_o |=> !done_o)
  `CT_ASSERT_KNOWN(a_state_known, state_q)

endmodule
