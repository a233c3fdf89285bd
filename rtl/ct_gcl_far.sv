`include "ct_assert.svh"

module ct_gcl_far
  import ct_pkg::*;
#(
    parameter int unsigned REM_W = 36,
    parameter int unsigned OFF_W = 34,
    parameter int unsigned ADV_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ADV_W-1:0] adv_i,
    input logic             kill_i,
    input logic             ready_i,

    input logic signed [REM_W-1:0] front_i,
    input logic                    mid_i,
    input logic        [OFF_W-1:0] offset_i,
    input logic        [OFF_W-1:0] length_i,
    input logic        [OFF_W-1:0] cycle_i,
    input logic signed [REM_W-1:0] eff_i,
    input logic                    end_i,
    input logic                    pend_i,

    input gcl_run_t [NUM_TC-1:0] run_i,
    input gcl_run_t [NUM_TC-1:0] head_i,
    input logic     [NUM_TC-1:0] head_full_i,
    input gcl_run_t [NUM_TC-1:0] admin_head_i,
    input logic     [NUM_TC-1:0] admin_full_i,

    output logic                  valid_o,
    output gcl_run_t [NUM_TC-1:0] far_o
);

  // The front is carried narrow. Beyond this bound every close from it saturates, and the
  // stages take off at most three advances.
  localparam int unsigned FRONT_W = 22;
  localparam int unsigned SUM_W = FRONT_W + 1;
  localparam gcl_run_t RUN_MAX = '1;

  typedef logic signed [REM_W-1:0] rem_t;
  typedef logic signed [FRONT_W-1:0] front_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam rem_t FRONT_HIGH = rem_t'(64'h10_0000);
  localparam rem_t FRONT_LOW = -rem_t'(64'h10_0000);

  // stage 1: the front, the cycle in build and the effective time
  logic v1_q;
  front_t front1_q;
  gcl_run_t to_end1_q;
  gcl_run_t limit1_q;
  gcl_run_t to_eff1_q;
  logic new_sat1_q;
  gcl_run_t [NUM_TC-1:0] run1_q;

  // stage 2: two candidates of each class
  logic v2_q;
  front_t front2_q;
  gcl_run_t to_end2_q;
  gcl_run_t [NUM_TC-1:0] after_eff2_q;
  gcl_run_t [NUM_TC-1:0] near2_q;
  logic [NUM_TC-1:0] use_eff2_q;

  logic v3_q;
  gcl_run_t [NUM_TC-1:0] far_q;

  function automatic gcl_run_t clamp_run(input rem_t value);
    if (value <= 0) begin
      return '0;
    end
    return (value >= rem_t'(RUN_MAX)) ? RUN_MAX : GCL_RUN_W'(value);
  endfunction

  function automatic gcl_run_t add_run(input gcl_run_t left, input gcl_run_t right);
    logic [GCL_RUN_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum >= (GCL_RUN_W + 1)'(RUN_MAX)) ? RUN_MAX : GCL_RUN_W'(sum);
  endfunction

  // Stage 1. The cycle in build ends at length and its last nominal segment reaches cycle. A
  // run from the front that ends before the earlier of the two closes in this cycle, and
  // otherwise it lasts to the cycle end, also through a stretch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q       <= 1'b0;
      front1_q   <= '0;
      to_end1_q  <= '0;
      limit1_q   <= '0;
      to_eff1_q  <= '0;
      new_sat1_q <= 1'b0;
      run1_q     <= '0;
    end else begin
      rem_t front;
      rem_t to_end;
      rem_t to_nominal;
      rem_t to_eff;

      front = front_i - rem_t'(adv_i);
      to_end = mid_i ? rem_t'(length_i) - rem_t'(offset_i) : '0;
      to_nominal = mid_i ? rem_t'(cycle_i) - rem_t'(offset_i) : '0;
      to_eff = eff_i - front_i - to_end;

      v1_q <= ready_i && !kill_i;
      if (front >= FRONT_HIGH) begin
        front1_q <= front_t'(FRONT_HIGH);
      end else if (front <= FRONT_LOW) begin
        front1_q <= front_t'(FRONT_LOW);
      end else begin
        front1_q <= front_t'(front);
      end
      to_end1_q <= clamp_run(to_end);
      limit1_q  <= clamp_run((to_nominal < to_end) ? to_nominal : to_end);

      // distance from the cycle end to the effective time
      if (end_i) begin
        to_eff1_q <= '0;
      end else if (pend_i) begin
        to_eff1_q <= clamp_run(to_eff);
      end else begin
        to_eff1_q <= RUN_MAX;
      end
      new_sat1_q <= !(end_i || pend_i);
      run1_q <= run_i;
    end
  end

  // Stage 2. After the cycle end the run goes on for the head run of the list. It reaches the
  // effective time when the head run does, or when the class is open in every segment, since
  // each cycle up to the effective time is then open to its end. It goes on into the new list.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q         <= 1'b0;
      front2_q     <= '0;
      to_end2_q    <= '0;
      after_eff2_q <= '0;
      near2_q      <= '0;
      use_eff2_q   <= '0;
    end else begin
      v2_q      <= v1_q && !kill_i;
      front2_q  <= front1_q - front_t'(adv_i);
      to_end2_q <= to_end1_q;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        logic closes;
        gcl_run_t admin;
        closes = run1_q[tc] < limit1_q;
        admin  = (new_sat1_q || admin_full_i[tc]) ? RUN_MAX : admin_head_i[tc];
        after_eff2_q[tc] <= add_run(to_eff1_q, admin);
        near2_q[tc] <= closes ? run1_q[tc] : add_run(to_end1_q, head_i[tc]);
        use_eff2_q[tc] <= !closes && ((head_i[tc] >= to_eff1_q) || head_full_i[tc]);
      end
    end
  end

  // stage 3: the close as a countdown from the previous now, like the window's slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q  <= 1'b0;
      far_q <= '0;
    end else begin
      v3_q <= v2_q && !kill_i;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        gcl_run_t ext;
        sum_t total;
        ext   = use_eff2_q[tc] ? add_run(to_end2_q, after_eff2_q[tc]) : near2_q[tc];
        total = sum_t'(front2_q) - sum_t'(adv_i) + sum_t'(ext);
        if (total <= 0) begin
          far_q[tc] <= '0;
        end else if (total >= sum_t'(RUN_MAX)) begin
          far_q[tc] <= RUN_MAX;
        end else begin
          far_q[tc] <= GCL_RUN_W'(total);
        end
      end
    end
  end

  assign valid_o = v3_q;
  assign far_o   = far_q;

  `CT_ASSERT(a_valid_after_kill, kill_i |=> !valid_o)
  `CT_ASSERT_KNOWN(a_valid_known, valid_o)
  `CT_COVER(c_far_saturated, valid_o && far_o[0] == RUN_MAX)
  `CT_COVER(c_far_new_list, v2_q && use_eff2_q[0] && after_eff2_q[0] != RUN_MAX)

endmodule
