`include "ct_assert.svh"

module ct_gcl_window
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 seg_push_i,
    input logic [   NUM_TC-1:0] seg_gates_i,
    input logic [GCL_DUR_W-1:0] seg_dur_i,
    input logic                 seg_first_i,
    input logic                 seg_last_i,
    input logic                 list_resume_i,
    input logic                 list_join_i,
    input logic                 flip_i,
    input logic                 cancel_i,

    output logic                             valid_o,
    output logic [NUM_TC-1:0][GCL_WIN_W-1:0] longest_o
);

  // the last segment is added, the wrap is summed, then the result is taken
  localparam int unsigned DRAIN_CYCLES = 3;
  localparam int unsigned DRAIN_W = 2;

  typedef logic [GCL_WIN_W-1:0] win_t;

  // runs saturate where the close time does, which is above every frame's wire time
  localparam win_t WIN_MAX = win_t'({GCL_RUN_W{1'b1}});

  typedef enum logic [1:0] {
    W_IDLE,
    W_ARMED,
    W_WALK,
    W_DRAIN
  } walk_e;

  walk_e state_q;

  // The walk measures a list that has joined ahead of its effective time or one in force
  // whose walk was not done at the flip. Only a whole cycle counts, so a walk waits for the
  // first segment of a cycle and starts over after a resume, which builds part of one.
  logic for_new_q;
  logic walking;
  logic done;
  logic [DRAIN_W-1:0] drain_q;

  // lists in force and joined
  logic cur_valid_q;
  win_t [NUM_TC-1:0] cur_q;
  logic new_valid_q;
  win_t [NUM_TC-1:0] new_q;

  // segment taken by the walk
  logic step_q;
  logic step_first_q;
  logic [NUM_TC-1:0] step_gates_q;
  win_t step_dur_q;

  // Open runs of each class: the one from the cycle's first segment, the one still open at
  // the newest segment, and the longest one closed so far.
  logic [NUM_TC-1:0] head_open_q;
  win_t [NUM_TC-1:0] head_q;
  win_t [NUM_TC-1:0] run_q;
  win_t [NUM_TC-1:0] best_q;
  win_t [NUM_TC-1:0] result_q;

  logic start;
  logic take;

  function automatic win_t add_win(input win_t left, input win_t right);
    logic [GCL_WIN_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum >= (GCL_WIN_W + 1)'(WIN_MAX)) ? WIN_MAX : sum[GCL_WIN_W-1:0];
  endfunction

  assign walking = state_q != W_IDLE;

  // the first segment of a whole cycle starts the measurement
  assign start = (state_q == W_ARMED) && seg_push_i && seg_first_i && !list_resume_i;
  assign take = start || ((state_q == W_WALK) && seg_push_i);
  assign done = (state_q == W_DRAIN) && (drain_q == DRAIN_W'(1));

  // walk of one cycle of the list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= W_IDLE;
      for_new_q <= 1'b0;
      drain_q   <= '0;
    end else if (list_join_i) begin
      state_q   <= W_ARMED;
      for_new_q <= 1'b1;
    end else if (cancel_i && for_new_q) begin
      state_q   <= W_IDLE;
      for_new_q <= 1'b0;
    end else if (flip_i && !for_new_q) begin
      // a list that was not joined before the flip is measured from its first whole cycle
      state_q <= W_ARMED;
    end else if (flip_i) begin
      for_new_q <= 1'b0;
    end else if (list_resume_i && walking) begin
      state_q <= W_ARMED;
    end else begin
      unique case (state_q)
        W_ARMED, W_WALK: begin
          if (take) begin
            state_q <= W_WALK;
          end

          // a cycle can end on an entry of zero length, which pushes nothing
          if (seg_last_i && (take || state_q == W_WALK)) begin
            state_q <= W_DRAIN;
            drain_q <= DRAIN_W'(DRAIN_CYCLES);
          end
        end
        W_DRAIN: begin
          drain_q <= drain_q - DRAIN_W'(1);
          if (drain_q == DRAIN_W'(1)) begin
            state_q <= W_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= 1'b0;
      step_first_q <= 1'b0;
      step_gates_q <= '0;
      step_dur_q   <= '0;
    end else begin
      step_q       <= take && !list_resume_i;
      step_first_q <= start;
      step_gates_q <= seg_gates_i;
      step_dur_q   <= (seg_dur_i >= GCL_DUR_W'(WIN_MAX)) ? WIN_MAX : win_t'(seg_dur_i);
    end
  end

  // runs of each class over the segments of the cycle, then the run across the wrap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_open_q <= '0;
      head_q      <= '0;
      run_q       <= '0;
      best_q      <= '0;
      result_q    <= '0;
    end else begin
      if (step_q) begin
        for (int tc = 0; tc < NUM_TC; tc++) begin
          if (step_first_q) begin
            head_open_q[tc] <= step_gates_q[tc];
            head_q[tc]      <= step_gates_q[tc] ? step_dur_q : '0;
            run_q[tc]       <= step_gates_q[tc] ? step_dur_q : '0;
            best_q[tc]      <= '0;
          end else if (step_gates_q[tc]) begin
            run_q[tc] <= add_win(run_q[tc], step_dur_q);
            if (head_open_q[tc]) begin
              head_q[tc] <= add_win(head_q[tc], step_dur_q);
            end
          end else begin
            head_open_q[tc] <= 1'b0;
            run_q[tc]       <= '0;
            if (run_q[tc] > best_q[tc]) begin
              best_q[tc] <= run_q[tc];
            end
          end
        end
      end

      // a class open in every segment never closes, and saturates
      for (int tc = 0; tc < NUM_TC; tc++) begin
        win_t wrap;
        wrap = add_win(run_q[tc], head_q[tc]);
        if (head_open_q[tc]) begin
          result_q[tc] <= WIN_MAX;
        end else begin
          result_q[tc] <= (wrap > best_q[tc]) ? wrap : best_q[tc];
        end
      end
    end
  end

  // a joined list's windows come into force at the flip, and a cancel leaves the old ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
      new_valid_q <= 1'b0;
      new_q       <= '0;
    end else begin
      if (list_join_i || cancel_i) begin
        new_valid_q <= 1'b0;
      end else if (done && for_new_q) begin
        new_valid_q <= 1'b1;
        new_q       <= result_q;
      end

      if (flip_i) begin
        cur_valid_q <= for_new_q && new_valid_q && !walking;
        cur_q       <= new_q;
      end else if (done && !for_new_q) begin
        cur_valid_q <= 1'b1;
        cur_q       <= result_q;
      end
    end
  end

  assign valid_o   = cur_valid_q;
  assign longest_o = cur_q;

  `CT_ASSERT(a_no_step_when_idle, (state_q == W_IDLE) |-> !take)
  `CT_ASSERT(a_join_not_with_flip, !(list_join_i && flip_i))
  `CT_ASSERT(a_drain_after_step,
             (state_q == W_DRAIN && drain_q != DRAIN_W'(DRAIN_CYCLES)) |-> !step_q)
  `CT_ASSERT_KNOWN(a_state_known, {state_q, for_new_q, cur_valid_q, new_valid_q})
  for (genvar tc = 0; tc < NUM_TC; tc++) begin : g_check
    `CT_ASSERT(a_longest_saturates, longest_o[tc] <= WIN_MAX)
  end
  `CT_COVER(c_open_throughout, done && head_open_q != '0)
  `CT_COVER(c_wrap_longest, done && (result_q[0] > best_q[0]) && !head_open_q[0] && run_q[0] != '0)

endmodule
