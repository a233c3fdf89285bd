`include "ct_assert.svh"

module ct_commit
  import ct_pkg::*;
#(
    parameter int unsigned TIME_BITS = TIME_W,
    parameter int unsigned CYCLE_W   = APB_DW,
    parameter int unsigned LEAD_NS   = COMMIT_LEAD_NS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [TIME_BITS-1:0] now_i,
    input logic [TIME_BITS-1:0] now_next_i,
    input logic time_step_i,

    input logic                       arm_i,
    input logic                       cancel_i,
    input logic       [TIME_BITS-1:0] time_i,
    input logic       [  CYCLE_W-1:0] cycle_i,
    input logic                       tbl_busy_i,
    input port_mask_t                 adv_over_i,

    output logic       check_o,
    input  logic       check_busy_i,
    input  logic       refuse_i,
    input  port_mask_t refuse_ports_i,

    output logic                       armed_o,
    output logic                       pending_o,
    output logic                       syncing_o,
    output logic                       last_done_o,
    output logic                       last_error_o,
    output logic                       list_refused_o,
    output logic                       adv_refused_o,
    output port_mask_t                 refused_ports_o,
    output logic       [TIME_BITS-1:0] effective_o,
    output logic       [   APB_DW-1:0] count_o,
    output logic                       done_o,
    output logic                       error_o,

    output logic       ver_o,
    output logic       flip_o,
    output logic       cancel_o,
    input  logic [1:0] ver_busy_i,
    output logic       sync_req_o,
    input  logic       sync_done_i
);

  // busy flags of the ports and the decision stage are registered, so a frame that binds the
  // old version in the flip cycle is seen only a few cycles later
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned STEP_W = $clog2(TIME_BITS);

  typedef logic [TIME_BITS-1:0] stamp_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT_TABLE,
    ST_DIVIDE,
    ST_ADJUST,
    ST_SUM,
    ST_ARMED,
    ST_SETTLE,
    ST_DRAIN,
    ST_SYNC
  } state_e;

  state_e state_q, state_d;

  // now_i >= effective_q, registered from the next block time so that the flip, which fans
  // out to every list engine, starts at a flip-flop
  logic   reached_q;
  stamp_t lead_time_q;
  logic [CYCLE_W-1:0] cycle_q, cycle_d;
  stamp_t threshold_q, threshold_d;
  stamp_t dividend_q, dividend_d;
  logic [CYCLE_W-1:0] remainder_q, remainder_d;
  logic [STEP_W-1:0] step_q, step_d;
  stamp_t effective_q, effective_d;
  logic [APB_DW-1:0] count_q, count_d;
  logic ver_q, ver_d;
  logic sync_req_q, sync_req_d;
  logic last_done_q, last_done_d;
  logic last_error_q, last_error_d;
  logic list_refused_q, list_refused_d;
  logic adv_refused_q, adv_refused_d;
  port_mask_t refused_ports_q, refused_ports_d;

  logic flip;
  logic decide;
  logic late;
  logic [CYCLE_W:0] partial;

  // the earliest effective time runs one cycle behind now, so an arm is decided in its own
  // write cycle from registers alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_time_q <= '0;
    end else begin
      lead_time_q <= now_i + stamp_t'(LEAD_NS);
    end
  end

  // a table write already in flight lands before the lead starts counting
  assign decide  = !tbl_busy_i && !(cancel_i && armed_o)
                 && (((state_q == ST_IDLE) && arm_i) || (state_q == ST_WAIT_TABLE));
  assign late = (time_i < lead_time_q);
  assign flip = (state_q == ST_ARMED) && reached_q && !check_busy_i;
  assign partial = {remainder_q, dividend_q[TIME_BITS-1]};

  always_comb begin
    state_d         = state_q;
    cycle_d         = cycle_q;
    threshold_d     = threshold_q;
    dividend_d      = dividend_q;
    remainder_d     = remainder_q;
    step_d          = step_q;
    effective_d     = effective_q;
    count_d         = count_q;
    ver_d           = ver_q;
    sync_req_d      = 1'b0;
    last_done_d     = last_done_q;
    last_error_d    = last_error_q;
    list_refused_d  = list_refused_q;
    adv_refused_d   = adv_refused_q;
    refused_ports_d = refused_ports_q;
    done_o          = 1'b0;
    error_o         = 1'b0;
    check_o         = 1'b0;

    unique case (state_q)
      ST_IDLE, ST_WAIT_TABLE: begin
        if (arm_i) begin
          last_done_d     = 1'b0;
          last_error_d    = 1'b0;
          list_refused_d  = 1'b0;
          adv_refused_d   = 1'b0;
          refused_ports_d = '0;
          state_d         = ST_WAIT_TABLE;
        end
        if (decide) begin
          cycle_d     = cycle_i;
          threshold_d = lead_time_q;
          if (adv_over_i != '0) begin
            last_error_d    = 1'b1;
            adv_refused_d   = 1'b1;
            refused_ports_d = adv_over_i;
            error_o         = 1'b1;
            state_d         = ST_IDLE;
          end else if (!late) begin
            effective_d = time_i;
            check_o     = 1'b1;
            state_d     = ST_ARMED;
          end else if (cycle_i == '0) begin
            last_error_d = 1'b1;
            error_o      = 1'b1;
            state_d      = ST_IDLE;
          end else begin
            dividend_d  = lead_time_q - time_i;
            remainder_d = '0;
            step_d      = '0;
            check_o     = 1'b1;
            state_d     = ST_DIVIDE;
          end
        end
      end

      // restoring remainder of (threshold - time) by the cycle, one dividend bit a cycle
      ST_DIVIDE: begin
        if (partial >= {1'b0, cycle_q}) begin
          remainder_d = CYCLE_W'(partial - {1'b0, cycle_q});
        end else begin
          remainder_d = partial[CYCLE_W-1:0];
        end
        dividend_d = dividend_q << 1;
        step_d     = step_q + 1'b1;
        if (step_q == STEP_W'(TIME_BITS - 1)) begin
          state_d = ST_ADJUST;
        end
      end

      ST_ADJUST: begin
        remainder_d = (remainder_q == '0) ? '0 : cycle_q - remainder_q;
        state_d     = ST_SUM;
      end

      ST_SUM: begin
        effective_d = threshold_q + stamp_t'(remainder_q);
        state_d     = ST_ARMED;
      end

      ST_ARMED: begin
        if (flip) begin
          ver_d   = !ver_q;
          count_d = count_q + 1'b1;
          step_d  = '0;
          state_d = ST_SETTLE;
        end
      end

      ST_SETTLE: begin
        step_d = step_q + 1'b1;
        if (step_q == STEP_W'(SETTLE_CYCLES - 1)) begin
          state_d = ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        if (!ver_busy_i[!ver_q]) begin
          sync_req_d = 1'b1;
          state_d    = ST_SYNC;
        end
      end

      ST_SYNC: begin
        if (sync_done_i) begin
          last_done_d = 1'b1;
          done_o      = 1'b1;
          state_d     = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase

    // a cancel meeting the flip cycle is too late, and a refusal comes only before the flip
    if (cancel_i && armed_o && !flip) begin
      state_d = ST_IDLE;
    end else if (refuse_i && armed_o) begin
      last_error_d    = 1'b1;
      list_refused_d  = 1'b1;
      refused_ports_d = refuse_ports_i;
      error_o         = 1'b1;
      state_d         = ST_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reached_q <= 1'b1;
    end else begin
      reached_q <= (now_next_i >= effective_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      cycle_q         <= '0;
      threshold_q     <= '0;
      dividend_q      <= '0;
      remainder_q     <= '0;
      step_q          <= '0;
      effective_q     <= '0;
      count_q         <= '0;
      ver_q           <= 1'b0;
      sync_req_q      <= 1'b0;
      last_done_q     <= 1'b0;
      last_error_q    <= 1'b0;
      list_refused_q  <= 1'b0;
      adv_refused_q   <= 1'b0;
      refused_ports_q <= '0;
    end else begin
      state_q         <= state_d;
      cycle_q         <= cycle_d;
      threshold_q     <= threshold_d;
      dividend_q      <= dividend_d;
      remainder_q     <= remainder_d;
      step_q          <= step_d;
      effective_q     <= effective_d;
      count_q         <= count_d;
      ver_q           <= ver_d;
      sync_req_q      <= sync_req_d;
      last_done_q     <= last_done_d;
      last_error_q    <= last_error_d;
      list_refused_q  <= list_refused_d;
      adv_refused_q   <= adv_refused_d;
      refused_ports_q <= refused_ports_d;
    end
  end

  assign armed_o = state_q inside {ST_WAIT_TABLE, ST_DIVIDE, ST_ADJUST, ST_SUM, ST_ARMED};
  assign pending_o = (state_q == ST_ARMED);
  assign syncing_o = state_q inside {ST_SETTLE, ST_DRAIN, ST_SYNC};
  assign last_done_o = last_done_q;
  assign last_error_o = last_error_q;
  assign list_refused_o = list_refused_q;
  assign adv_refused_o = adv_refused_q;
  assign refused_ports_o = refused_ports_q;
  assign effective_o = effective_q;
  assign count_o = count_q;
  assign ver_o = ver_q;
  assign flip_o = flip;
  assign cancel_o = (cancel_i || refuse_i) && armed_o && !flip;
  assign sync_req_o = sync_req_q;

  `CT_ASSERT(a_arm_when_idle, arm_i |-> (state_q == ST_IDLE))
  `CT_ASSERT(a_flip_once, flip_o |=> !flip_o)
  `CT_ASSERT(a_flip_toggles_ver, flip_o |=> (ver_o != $past(ver_o)))
  `CT_ASSERT(a_ver_only_at_flip, !flip_o |=> $stable(ver_o))
  `CT_ASSERT(a_flip_not_early, flip_o |-> (now_i >= effective_q))
  `CT_ASSERT(a_reached_exact, reached_q == (now_i >= effective_q))
  `CT_ASSERT(a_flip_after_check, flip_o |-> !check_busy_i)
  `CT_ASSERT(a_check_arms, check_o |=> armed_o)
  `CT_ASSERT(a_refuse_while_checked, refuse_i |-> check_busy_i)
  `CT_ASSERT(a_refused_is_error, (list_refused_o || adv_refused_o) |-> last_error_o)
  `CT_ASSERT(a_one_refusal, !(list_refused_o && adv_refused_o))
  `CT_ASSERT(a_sync_req_pulse, sync_req_o |=> !sync_req_o)
  `CT_ASSERT(a_sync_req_in_sync, sync_req_o |-> (state_q == ST_SYNC))
  `CT_ASSERT(a_sync_done_expected, sync_done_i |-> (state_q == ST_SYNC))
  `CT_ASSERT(a_armed_syncing_exclusive, !(armed_o && syncing_o))
  `CT_ASSERT(a_effective_on_boundary, (state_q == ST_ADJUST) |-> (remainder_q < cycle_q))
  `CT_ASSERT_KNOWN(a_state_known, state_q)
  `CT_COVER(c_step_while_armed, time_step_i && (state_q == ST_ARMED))
  `CT_COVER(c_cancel_armed, cancel_i && (state_q == ST_ARMED))
  `CT_COVER(c_drain_wait, (state_q == ST_DRAIN) && ver_busy_i[!ver_q])
  `CT_COVER(c_flip_waits_for_check, (state_q == ST_ARMED) && (now_i >= effective_q) && check_busy_i)
  `CT_COVER(c_refused_armed, refuse_i && (state_q == ST_ARMED))
  `CT_COVER(c_refused_computing, refuse_i && (state_q == ST_DIVIDE))
  `CT_COVER(c_advance_refused, decide && (adv_over_i != '0))

  // commit paths
  `CT_COVER(c_commit_future, decide && !late)
  `CT_COVER(c_commit_past, decide && late && (cycle_i != '0))
  `CT_COVER(c_commit_past_no_cycle, decide && late && (cycle_i == '0))

  // properties also proved in formal/
  logic summing;
  assign summing = (state_q == ST_SUM);

  `CT_PROVE(a_effective_after_lead, !pending_o || (effective_q >= threshold_q))
  `CT_PROVE(a_sum_below_cycle, !summing || (remainder_q < cycle_q))
  `CT_PROVE(a_cancel_before_flip, !(cancel_o && flip_o))
  `CT_PROVE(a_flip_on_time, flip_o == (pending_o && (now_i >= effective_q) && !check_busy_i))

endmodule
