`include "ct_assert.svh"

module ct_rcvy_step
  import ct_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    // the table key of the operation is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rcvy_op_t    op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rcvy_cfg_t   cfg_i,
    input  rcvy_state_t state_i,
    output rcvy_state_t state_o,
    output rcvy_ev_t    ev_o,
    output logic        pass_o,
    output logic        latent_o
);

  localparam int unsigned HIST_W = $clog2(RCVY_HIST + 1);
  localparam int unsigned SHIFT_W = $clog2(RCVY_HIST);

  typedef logic [RCVY_HIST-1:0] hist_t;

  function automatic hist_t window(input logic [HIST_W-1:0] length);
    return hist_t'((33'(1) << length) - 33'(1));
  endfunction

  logic [HIST_W-1:0] hist_len;
  logic signed [SEQ_W-1:0] delta;
  logic signed [SEQ_W:0] hist_len_signed;
  logic rogue;
  logic [SHIFT_W-1:0] back;
  logic [SHIFT_W-1:0] ahead;
  logic seen;
  logic [16:0] lat_magnitude;
  logic signed [4:0] lat_pass;

  // parameters with their out-of-range values folded
  always_comb begin
    if (cfg_i.hist_len == '0) begin
      hist_len = HIST_W'(1);
    end else if (32'(cfg_i.hist_len) > RCVY_HIST) begin
      hist_len = HIST_W'(RCVY_HIST);
    end else begin
      hist_len = HIST_W'(cfg_i.hist_len);
    end
    lat_pass = (cfg_i.latent_paths == '0) ? 5'sd0 : $signed({1'b0, cfg_i.latent_paths - 4'd1});
  end

  // position of the frame against the last accepted number
  assign delta = $signed(op_i.seq - state_i.rseq);
  assign hist_len_signed = $signed({11'd0, hist_len});
  assign rogue = (17'(delta) >= hist_len_signed) || (17'(delta) <= -hist_len_signed);
  assign back = SHIFT_W'(-delta);
  assign ahead = SHIFT_W'(delta);
  assign seen = state_i.hist[back];
  assign lat_magnitude = state_i.lat_diff[15] ? 17'(-17'(state_i.lat_diff)) : 17'(state_i.lat_diff);

  always_comb begin
    state_o  = state_i;
    ev_o     = '0;
    pass_o   = 1'b0;
    latent_o = 1'b0;

    if (!op_i.sweep) begin
      if (op_i.gen) begin
        pass_o   = 1'b1;
        ev_o.gen = 1'b1;
      end else if (!op_i.has_rtag) begin
        pass_o = cfg_i.take_no_seq;
        ev_o.tagless = 1'b1;
        ev_o.passed = cfg_i.take_no_seq;
        ev_o.discarded = !cfg_i.take_no_seq;
      end else begin
        if (state_i.take_any) begin
          pass_o = 1'b1;
          state_o.take_any = 1'b0;
          state_o.rseq = op_i.seq;
          state_o.hist = hist_t'(1);
        end else if (cfg_i.match_alg) begin
          if (delta != '0) begin
            pass_o = 1'b1;
            state_o.rseq = op_i.seq;
            ev_o.out_of_order = (delta != 16'sd1);
          end
        end else if (rogue) begin
          ev_o.rogue = 1'b1;
        end else if (delta <= 16'sd0) begin
          if (!seen) begin
            pass_o = 1'b1;
            state_o.hist[back] = 1'b1;
            ev_o.out_of_order = 1'b1;
          end
        end else begin
          pass_o = 1'b1;
          ev_o.out_of_order = (delta != 16'sd1);
          ev_o.lost = ~state_i.hist & window(hist_len) & ~window(hist_len - HIST_W'(ahead));
          state_o.hist = ((state_i.hist << ahead) | hist_t'(1)) & window(hist_len);
          state_o.rseq = op_i.seq;
        end

        ev_o.passed = pass_o;
        ev_o.discarded = !pass_o;
        ev_o.lat_add = pass_o ? lat_pass : -5'sd1;
        if (pass_o) begin
          state_o.reset_left = cfg_i.reset_ticks;
        end
      end
    end else begin
      // reset timeout, then the latent error test, then the latent error reset
      if ((cfg_i.reset_ticks != '0) && !state_i.take_any) begin
        if (state_i.reset_left <= 16'd1) begin
          state_o.take_any = 1'b1;
          ev_o.resets = 1'b1;
        end else begin
          state_o.reset_left = state_i.reset_left - 16'd1;
        end
      end

      if (cfg_i.latent_en) begin
        if (state_i.test_left <= 16'd1) begin
          latent_o = lat_magnitude > {1'b0, cfg_i.latent_diff};
          state_o.test_left = cfg_i.latent_period;
        end else begin
          state_o.test_left = state_i.test_left - 16'd1;
        end

        if (state_i.lat_reset_left <= 16'd1) begin
          ev_o.lat_clear = 1'b1;
          ev_o.latent_resets = 1'b1;
          state_o.lat_reset_left = cfg_i.latent_reset_period;
        end else begin
          state_o.lat_reset_left = state_i.lat_reset_left - 16'd1;
        end
      end
    end
  end

  `CT_ASSERT(a_one_outcome,
             (valid_i && !op_i.sweep && !op_i.gen) |-> (ev_o.passed != ev_o.discarded))
  `CT_ASSERT(a_sweep_passes_nothing, (valid_i && op_i.sweep) |-> !pass_o)
  logic vector_step;

  assign vector_step = valid_i && !op_i.sweep && !op_i.gen && op_i.has_rtag && !cfg_i.match_alg;

  `CT_ASSERT(a_history_in_window, vector_step |-> ((state_o.hist & ~window(hist_len)) == '0))

  logic sequenced;

  assign sequenced = valid_i && !op_i.sweep && !op_i.gen && op_i.has_rtag && !state_i.take_any;

  `CT_COVER(c_vector_pass, sequenced && !cfg_i.match_alg && pass_o)
  `CT_COVER(c_vector_discard, sequenced && !cfg_i.match_alg && !pass_o)
  `CT_COVER(c_match_pass, sequenced && cfg_i.match_alg && pass_o)
  `CT_COVER(c_match_discard, sequenced && cfg_i.match_alg && !pass_o)
  // a number wrapping past 65,535 while the reset timer runs, and the timeout itself
  `CT_COVER(
      c_rcvy_rollover_timeout,
      sequenced && (cfg_i.reset_ticks != '0) && pass_o && (delta > 16'sd0) && (op_i.seq < state_i.rseq))
  `CT_COVER(
      c_rcvy_reset_timeout,
      valid_i && op_i.sweep && (cfg_i.reset_ticks != '0) && !state_i.take_any && (state_i.reset_left <= 16'd1))

  // properties also proved in formal/
  logic frame_step;
  logic sweep_due;
  logic [SHIFT_W-1:0] passed_at;

  assign frame_step = valid_i && !op_i.sweep && !op_i.gen && op_i.has_rtag && !state_i.take_any;
  assign sweep_due  = valid_i && op_i.sweep && (cfg_i.reset_ticks != '0) && !state_i.take_any;
  assign passed_at  = SHIFT_W'(state_o.rseq - op_i.seq);

  `CT_PROVE(a_duplicate_discarded,
            !(frame_step && !cfg_i.match_alg && !rogue && (delta <= 16'sd0) && seen) || !pass_o)
  `CT_PROVE(a_match_repeat_discarded, !(frame_step && cfg_i.match_alg && (delta == '0)) || !pass_o)
  `CT_PROVE(a_pass_in_history, !(vector_step && pass_o) || state_o.hist[passed_at])
  `CT_PROVE(a_timeout_when_due, !sweep_due || (ev_o.resets == (state_i.reset_left <= 16'd1)))
  `CT_PROVE(a_pass_loads_timer,
            !(frame_step && pass_o) || (state_o.reset_left == cfg_i.reset_ticks))

endmodule
