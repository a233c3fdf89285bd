`include "ct_assert.svh"

module ct_gcl_phase
  import ct_pkg::*;
#(
    parameter  int unsigned LEAD_W = 13,
    localparam int unsigned OFF_W  = 34
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  start_i,
    input logic                  abort_i,
    input logic  [   LEAD_W-1:0] lead_i,
    input time_t                 now_i,
    input time_t                 base_i,
    input logic  [         31:0] cycle_i,
    input logic  [GCL_LEN_W-1:0] len_i,

    output logic                    rd_en_o,
    output logic       [GCL_AW-1:0] rd_addr_o,
    input  gcl_entry_t              rd_data_i,

    output logic              busy_o,
    output logic              found_o,
    output logic              ready_o,
    output logic [GCL_AW-1:0] index_o,
    output logic [NUM_TC-1:0] gates_o,
    output logic              hold_o,
    output logic [ OFF_W-1:0] offset_o,
    output logic [ OFF_W-1:0] rest_o
);

  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned STEP_W = $clog2(TIME_W);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_THRESHOLD,
    ST_DIFF_LOW,
    ST_DIFF_HIGH,
    ST_DIVIDE,
    ST_ADJUST,
    ST_PREPARE,
    ST_WALK,
    ST_FINISH
  } state_e;

  state_e state_q;
  logic [LEAD_W-1:0] lead_q;
  time_t now_q;
  logic [HALF_W:0] low_q;
  logic [HALF_W-1:0] high_q;
  time_t base_q;
  logic [31:0] cycle_q;
  logic [GCL_LEN_W-1:0] len_q;
  logic [HALF_W:0] ahead_low_q;
  logic [HALF_W:0] behind_low_q;
  time_t dividend_q;
  logic behind_q;
  logic [31:0] remainder_q;
  logic [STEP_W-1:0] step_q;
  logic [31:0] offset_q;
  logic [32:0] to_end_q;
  logic [32:0] left_q;
  logic [GCL_AW-1:0] index_q;
  logic hold_q;
  logic [NUM_TC-1:0] gates_q;
  logic [31:0] interval_q;
  logic last_q;
  logic [32:0] rest_q;
  logic ready_q;

  logic [32:0] partial;
  logic [HALF_W-1:0] ahead_high;
  logic [HALF_W-1:0] behind_high;
  logic last_entry;
  logic found;
  logic entry_hold;
  logic [32:0] interval_left;

  assign partial = {remainder_q, dividend_q[TIME_W-1]};
  assign ahead_high = high_q - base_q[TIME_W-1:HALF_W] - HALF_W'(ahead_low_q[HALF_W]);
  assign behind_high = base_q[TIME_W-1:HALF_W] - high_q - HALF_W'(behind_low_q[HALF_W]);

  // entry under the walk, whose data was read in the previous cycle
  assign last_entry = (GCL_LEN_W'(index_q) == len_q - GCL_LEN_W'(1))
      || (len_q > GCL_LEN_W'(GCL_DEPTH) && index_q == '1);
  assign found = last_entry || ({1'b0, rd_data_i.interval} > left_q);
  always_comb begin
    unique case (rd_data_i.op)
      GCL_SET_AND_HOLD: entry_hold = 1'b1;
      GCL_SET_AND_RELEASE: entry_hold = 1'b0;
      default: entry_hold = hold_q;
    endcase
  end
  assign interval_left = {1'b0, interval_q} - left_q;

  // Lead and now are registered and loaded in the cycle after start_i, together with the base,
  // cycle and length given in that cycle. This keeps the late start decision of the engine off
  // the operand muxes, and the resume time is still the now of the start cycle plus its lead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
      now_q  <= '0;
    end else begin
      lead_q <= lead_i;
      now_q  <= now_i;
    end
  end

  // The resume time is now plus the lead. Its offset in the cycle is the remainder of its
  // distance to the base, one bit a cycle with each 64-bit add split over two cycles. The
  // entries are then walked one a cycle until the one that covers the offset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      low_q        <= '0;
      high_q       <= '0;
      base_q       <= '0;
      cycle_q      <= '0;
      len_q        <= '0;
      ahead_low_q  <= '0;
      behind_low_q <= '0;
      dividend_q   <= '0;
      behind_q     <= 1'b0;
      remainder_q  <= '0;
      step_q       <= '0;
      offset_q     <= '0;
      to_end_q     <= '0;
      left_q       <= '0;
      index_q      <= '0;
      hold_q       <= 1'b0;
      gates_q      <= '0;
      interval_q   <= '0;
      last_q       <= 1'b0;
      rest_q       <= '0;
      ready_q      <= 1'b0;
    end else if (start_i) begin
      ready_q <= 1'b0;
      state_q <= ST_START;
    end else if (abort_i) begin
      state_q <= ST_IDLE;
      ready_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: ;
        ST_START: begin
          low_q   <= {1'b0, now_q[HALF_W-1:0]} + (HALF_W + 1)'(lead_q);
          high_q  <= now_q[TIME_W-1:HALF_W];
          base_q  <= base_i;
          cycle_q <= cycle_i;
          len_q   <= len_i;
          state_q <= ST_THRESHOLD;
        end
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
          dividend_q <= ahead_high[HALF_W-1] ? {behind_high, behind_low_q[HALF_W-1:0]}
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
        ST_ADJUST: begin
          if (behind_q && remainder_q != '0) begin
            offset_q <= cycle_q - remainder_q;
          end else begin
            offset_q <= remainder_q;
          end
          state_q <= ST_PREPARE;
        end
        ST_PREPARE: begin
          to_end_q <= {1'b0, cycle_q} - {1'b0, offset_q};
          left_q   <= {1'b0, offset_q};
          index_q  <= '0;
          hold_q   <= 1'b0;
          state_q  <= ST_WALK;
        end
        ST_WALK: begin
          if (found) begin
            gates_q    <= rd_data_i.gates;
            hold_q     <= entry_hold;
            interval_q <= rd_data_i.interval;
            last_q     <= last_entry;
            state_q    <= ST_FINISH;
          end else begin
            left_q  <= left_q - {1'b0, rd_data_i.interval};
            index_q <= index_q + 1'b1;
            if (rd_data_i.interval != '0) begin
              hold_q <= entry_hold;
            end
          end
        end
        default: begin
          if (last_q || interval_left > to_end_q) begin
            rest_q <= to_end_q;
          end else begin
            rest_q <= interval_left;
          end
          ready_q <= 1'b1;
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // the next entry is read while the current one is checked
  assign rd_en_o   = (state_q == ST_PREPARE) || (state_q == ST_WALK);
  assign rd_addr_o = (state_q == ST_PREPARE) ? '0 : index_q + 1'b1;

  assign busy_o    = state_q != ST_IDLE;
  assign found_o   = (state_q == ST_WALK) && found;
  assign ready_o   = ready_q;
  assign index_o   = index_q;
  assign gates_o   = gates_q;
  assign hold_o    = hold_q;
  assign offset_o  = OFF_W'(offset_q);
  assign rest_o    = OFF_W'(rest_q);

  `CT_ASSERT(a_cycle_nonzero, (state_q == ST_DIVIDE) |-> (cycle_q != '0))
  `CT_ASSERT(a_remainder_range, (state_q == ST_ADJUST) |-> (remainder_q < cycle_q))
  `CT_ASSERT(a_offset_range, (state_q == ST_PREPARE) |-> (offset_q < cycle_q))
  `CT_ASSERT(a_walk_inside, (state_q == ST_WALK) |-> (left_q < to_end_q + {1'b0, offset_q}))
  `CT_ASSERT(a_rest_nonzero, ready_o |-> (rest_q != '0))
  `CT_ASSERT_KNOWN(a_state_known, state_q)

endmodule
