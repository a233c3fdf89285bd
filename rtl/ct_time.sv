`include "ct_assert.svh"

module ct_time
  import ct_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic  [PTP_W-1:0] ptp_time_i,
    output time_t             now_o,
    output time_t             now_next_o,
    output logic              step_o,
    output logic              valid_o
);

  localparam int unsigned NS_W = 32;
  localparam int unsigned SEC_W = PTP_W - NS_W;
  localparam int unsigned DIFF_W = NS_W + 1;
  localparam int unsigned MAX_ADVANCE = 16;
  localparam int unsigned ADV_W = $clog2(MAX_ADVANCE + 1);
  localparam int unsigned ACC_W = 16;
  localparam int unsigned MUL_CNT_W = $clog2(SEC_W + 1);

  typedef logic [SEC_W-1:0] sec_t;
  typedef logic [NS_W-1:0] ns_t;
  typedef logic [ADV_W-1:0] adv_t;
  typedef logic [ACC_W-1:0] acc_t;

  localparam ns_t NS_SECOND = ns_t'(NS_PER_SECOND);

  // input sample
  sec_t sec_q;
  ns_t  ns_q;
  logic sample_q;

  // previous sample, with its successor second and the rest of its second
  sec_t prev_sec_q;
  sec_t prev_sec_next_q;
  ns_t  prev_ns_q;
  ns_t  prev_ns_rest_q;
  logic prev_q;

  // classified advance
  adv_t adv_q;
  logic normal_q;
  logic jump_q;
  sec_t jump_sec_q;
  ns_t  jump_ns_q;

  // running count
  time_t now_q, now_d;
  adv_t last_adv_q;
  logic valid_q;
  logic step_q;

  // shift-add recompute
  logic mul_busy_q;
  logic [MUL_CNT_W-1:0] mul_cnt_q;
  sec_t mul_sec_q;
  time_t mul_addend_q;
  time_t mul_prod_q;
  acc_t acc_q;
  logic mul_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q           <= '0;
      ns_q            <= '0;
      sample_q        <= 1'b0;
      prev_sec_q      <= '0;
      prev_sec_next_q <= '0;
      prev_ns_q       <= '0;
      prev_ns_rest_q  <= '0;
      prev_q          <= 1'b0;
    end else begin
      sec_q           <= ptp_time_i[PTP_W-1:NS_W];
      ns_q            <= ptp_time_i[NS_W-1:0];
      sample_q        <= 1'b1;
      prev_sec_q      <= sec_q;
      prev_sec_next_q <= sec_q + sec_t'(1);
      prev_ns_q       <= ns_q;
      prev_ns_rest_q  <= NS_SECOND - ns_q;
      prev_q          <= sample_q;
    end
  end

  // advance since the previous sample
  logic same_second;
  logic next_second;
  logic [DIFF_W-1:0] diff_same;
  logic [DIFF_W-1:0] diff_wrap;
  logic fits_same;
  logic fits_wrap;

  assign same_second = (sec_q == prev_sec_q);
  assign next_second = (sec_q == prev_sec_next_q);
  assign diff_same   = {1'b0, ns_q} - {1'b0, prev_ns_q};
  assign diff_wrap   = {1'b0, ns_q} + {1'b0, prev_ns_rest_q};
  assign fits_same   = same_second && (diff_same <= DIFF_W'(MAX_ADVANCE));
  assign fits_wrap   = next_second && (diff_wrap <= DIFF_W'(MAX_ADVANCE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_q      <= '0;
      normal_q   <= 1'b0;
      jump_q     <= 1'b0;
      jump_sec_q <= '0;
      jump_ns_q  <= '0;
    end else begin
      adv_q      <= fits_same ? diff_same[ADV_W-1:0] : diff_wrap[ADV_W-1:0];
      normal_q   <= prev_q && (fits_same || fits_wrap);
      jump_q     <= sample_q && !(prev_q && (fits_same || fits_wrap));
      jump_sec_q <= sec_q;
      jump_ns_q  <= ns_q;
    end
  end

  // seconds times 1e9 plus ns, one multiplier bit a cycle
  assign mul_done = mul_busy_q && (mul_cnt_q == MUL_CNT_W'(SEC_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_busy_q   <= 1'b0;
      mul_cnt_q    <= '0;
      mul_sec_q    <= '0;
      mul_addend_q <= '0;
      mul_prod_q   <= '0;
      acc_q        <= '0;
    end else if (jump_q) begin
      mul_busy_q   <= 1'b1;
      mul_cnt_q    <= '0;
      mul_sec_q    <= jump_sec_q;
      mul_addend_q <= time_t'(NS_PER_SECOND);
      mul_prod_q   <= time_t'(jump_ns_q);
      acc_q        <= '0;
    end else if (mul_done) begin
      mul_busy_q <= 1'b0;
    end else if (mul_busy_q) begin
      mul_cnt_q    <= mul_cnt_q + 1'b1;
      mul_sec_q    <= mul_sec_q >> 1;
      mul_addend_q <= mul_addend_q << 1;
      if (mul_sec_q[0]) begin
        mul_prod_q <= mul_prod_q + mul_addend_q;
      end
      if (normal_q) begin
        acc_q <= acc_q + acc_t'(adv_q);
      end
    end
  end

  // running count
  // After a jump the count keeps running on the last normal advance until the exact
  // value, advanced by everything seen since the jump, is loaded.
  always_comb begin
    now_d = now_q;
    if (jump_q) begin
      now_d = now_q + time_t'(last_adv_q);
    end else if (mul_done) begin
      now_d = mul_prod_q + time_t'(acc_t'(acc_q + acc_t'(adv_q)));
    end else if (normal_q) begin
      now_d = now_q + time_t'(adv_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q      <= '0;
      last_adv_q <= '0;
      valid_q    <= 1'b0;
      step_q     <= 1'b0;
    end else begin
      now_q   <= now_d;
      valid_q <= valid_q || (mul_done && !jump_q);
      step_q  <= valid_q && mul_done && !jump_q;
      if (normal_q) begin
        last_adv_q <= adv_q;
      end
    end
  end

  assign now_o      = now_q;
  assign now_next_o = now_d;
  assign step_o     = step_q;
  assign valid_o    = valid_q;

  `CT_ASSERT(a_valid_sticky, valid_q |=> valid_q)
  `CT_ASSERT(a_step_when_valid, step_q |-> valid_q)
  `CT_ASSERT(a_normal_not_jump, !(normal_q && jump_q))
  `CT_ASSERT(a_adv_bound, normal_q |-> (adv_q <= ADV_W'(MAX_ADVANCE)))
  `CT_ASSERT(a_done_once, mul_done |=> !mul_done)
  `CT_ASSERT(a_monotonic, (valid_q && !step_q && $past(valid_q)) |-> (now_q >= $past(now_q)))
  `CT_ASSERT_KNOWN(a_outputs_known, {now_q, step_q, valid_q})

endmodule
