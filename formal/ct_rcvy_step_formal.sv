// One recovery state fed back through the step, with a fixed TBL_RCVY entry. Frames and
// sweep visits arrive in any order. The latent error difference is set by the harness in
// every cycle, because the step only reads it.
module ct_rcvy_step_formal
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input rcvy_op_t op_i,
    input rcvy_cfg_t cfg_i,
    input seq_t watch_i,
    input logic signed [15:0] lat_diff_i
);

  localparam int unsigned VISIT_W = 17;

  typedef logic [VISIT_W-1:0] visit_t;

  rcvy_state_t state_q;
  rcvy_state_t state_in;
  rcvy_state_t state_next;
  rcvy_ev_t ev;
  logic pass;
  logic latent;

  assign state_in = '{
          take_any: state_q.take_any,
          rseq: state_q.rseq,
          hist: state_q.hist,
          reset_left: state_q.reset_left,
          test_left: state_q.test_left,
          lat_reset_left: state_q.lat_reset_left,
          lat_diff: lat_diff_i
      };

  ct_rcvy_step u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .op_i    (op_i),
      .cfg_i   (cfg_i),
      .state_i (state_in),
      .state_o (state_next),
      .ev_o    (ev),
      .pass_o  (pass),
      .latent_o(latent)
  );

  // reset in the first cycle only, then one entry and one watched number
  logic started_q = 1'b0;
  rcvy_cfg_t cfg_q;
  seq_t watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      cfg_q   <= cfg_i;
      watch_q <= watch_i;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assume (cfg_i == cfg_q);
      assume (watch_i == watch_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      state_q.take_any <= 1'b1;
    end else if (valid_i) begin
      state_q <= state_next;
    end
  end

  // folded parameters
  logic [5:0] hist_len;
  logic [5:0] window_len;
  logic [15:0] test_period;
  logic [15:0] reset_period;

  assign hist_len = (cfg_i.hist_len == '0) ? 6'd1 : (cfg_i.hist_len > 6'd32) ? 6'd32 : cfg_i.hist_len;
  assign window_len = cfg_i.match_alg ? 6'd1 : hist_len;
  assign test_period = (cfg_i.latent_period == '0) ? 16'd1 : cfg_i.latent_period;
  assign reset_period = (cfg_i.latent_reset_period == '0) ? 16'd1 : cfg_i.latent_reset_period;

  logic frame;
  logic visit;
  logic watched;
  seq_t distance_q;
  seq_t distance_next;

  assign frame = valid_i && !op_i.sweep && !op_i.gen && op_i.has_rtag;
  assign visit = valid_i && op_i.sweep;
  assign watched = frame && (op_i.seq == watch_q);
  assign distance_q = state_q.rseq - watch_q;
  assign distance_next = state_next.rseq - watch_q;

  // the watched number is in the history from its pass while the state keeps it in the window
  logic in_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_hist_q <= 1'b0;
    end else if (valid_i) begin
      in_hist_q <= ((watched && pass) || in_hist_q) && !state_next.take_any
          && (distance_next < 16'(window_len));
    end
  end

  // sweep visits since the last passed frame, and since the last latent test and reset
  visit_t since_pass_q;
  visit_t since_test_q;
  visit_t since_clear_q;
  logic tested_q;
  logic cleared_q;
  logic test_runs;
  logic clear_runs;
  logic [15:0] magnitude;

  assign test_runs = visit && cfg_i.latent_en
      && (!tested_q || (since_test_q + 1'b1 >= visit_t'(test_period)));
  assign clear_runs = visit && cfg_i.latent_en
      && (!cleared_q || (since_clear_q + 1'b1 >= visit_t'(reset_period)));
  assign magnitude = lat_diff_i[15] ? 16'(-lat_diff_i) : 16'(lat_diff_i);

  function automatic visit_t bump(input visit_t count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_pass_q  <= '0;
      since_test_q  <= '0;
      since_clear_q <= '0;
      tested_q      <= 1'b0;
      cleared_q     <= 1'b0;
    end else begin
      if (frame && pass) begin
        since_pass_q <= '0;
      end else if (visit) begin
        since_pass_q <= bump(since_pass_q);
      end
      if (test_runs) begin
        since_test_q <= '0;
        tested_q     <= 1'b1;
      end else if (visit && cfg_i.latent_en) begin
        since_test_q <= bump(since_test_q);
      end
      if (clear_runs) begin
        since_clear_q <= '0;
        cleared_q     <= 1'b1;
      end else if (visit && cfg_i.latent_en) begin
        since_clear_q <= bump(since_clear_q);
      end
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      // a number passes at most once while in the history, across rollover
      if (watched && in_hist_q) begin
        assert (!pass);
      end

      // reset timeout at the reset_ticks-th visit after the last pass
      if (visit && (cfg_i.reset_ticks != '0) && !state_q.take_any) begin
        assert (ev.resets == (since_pass_q + 1'b1 >= visit_t'(cfg_i.reset_ticks)));
      end
      if (visit) begin
        assert (ev.resets == (state_next.take_any && !state_q.take_any));
        assert (!state_next.take_any || (state_next.rseq == state_q.rseq));
      end

      // latent error test and latent error reset
      if (visit) begin
        assert (latent == (test_runs && (magnitude > cfg_i.latent_diff)));
        assert (ev.lat_clear == clear_runs);
        assert (ev.latent_resets == clear_runs);
      end
      if (frame) begin
        assert (ev.lat_add == (pass ? 5'((cfg_i.latent_paths == '0) ? 4'd0 : cfg_i.latent_paths - 4'd1)
                                    : -5'sd1));
      end
      if (valid_i && !op_i.sweep && !op_i.gen && !op_i.has_rtag) begin
        assert ((ev.lat_add == '0) && !ev.lat_clear && (state_next == state_in));
      end

      // out of order on a pass that neither takes any number nor is the next one
      if (frame) begin
        assert (ev.out_of_order
                == (pass && !state_q.take_any && (op_i.seq != state_q.rseq + 16'd1)));
      end
      if (valid_i && !frame) begin
        assert (!ev.out_of_order);
      end

      // invariants that make the above inductive
      assert (!in_hist_q || (!state_q.take_any && (distance_q < 16'(window_len))
                              && (cfg_i.match_alg || state_q.hist[distance_q[4:0]])));
      assert ((cfg_i.reset_ticks == '0) || state_q.take_any
              || ((32'(since_pass_q) < 32'(cfg_i.reset_ticks))
                  && (32'(state_q.reset_left) + 32'(since_pass_q) == 32'(cfg_i.reset_ticks))));
      assert (!cfg_i.latent_en || (tested_q
              ? ((32'(since_test_q) < 32'(test_period))
                 && (32'(state_q.test_left) + 32'(since_test_q) == 32'(cfg_i.latent_period))
                 || ((cfg_i.latent_period == '0) && (state_q.test_left == '0) && (since_test_q == '0)))
              : (state_q.test_left == '0)));
      assert (!cfg_i.latent_en || (cleared_q
              ? ((32'(since_clear_q) < 32'(reset_period))
                 && (32'(state_q.lat_reset_left) + 32'(since_clear_q)
                     == 32'(cfg_i.latent_reset_period))
                 || ((cfg_i.latent_reset_period == '0) && (state_q.lat_reset_left == '0)
                     && (since_clear_q == '0)))
              : (state_q.lat_reset_left == '0)));
      assert (cfg_i.latent_en || ((state_q.test_left == '0) && (state_q.lat_reset_left == '0)));
    end
  end

endmodule
