`include "ct_assert.svh"

module ct_cbs
  import ct_pkg::*;
#(
    localparam int unsigned PIPE_STAGES = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input time_t                      now_i,
    input speed_e                     speed_i,
    input cbs_cfg_t [NUM_SHAPERS-1:0] cfg_i,
    input logic     [     NUM_TC-1:0] gate_i,
    input logic     [     NUM_TC-1:0] backlog_i,

    input logic sel_valid_i,
    input tc_t  sel_tc_i,
    input len_t sel_len_i,

    output logic [     NUM_TC-1:0]                   eligible_o,
    output logic [NUM_SHAPERS-1:0][CBS_CREDIT_W-1:0] credit_o
);

  localparam int unsigned ADV_W = 5;
  localparam int unsigned WIN_W = WIRE_NS_W;
  localparam int unsigned SUM_W = WIN_W + 1;
  localparam int unsigned SPLIT = 10;
  localparam int unsigned INC_W = CBS_SLOPE_W + ADV_W;
  localparam int unsigned PROD_LO_W = CBS_SLOPE_W + SPLIT;
  localparam int unsigned PROD_HI_W = CBS_SLOPE_W + WIN_W - SPLIT;
  localparam int unsigned PROD_W = CBS_SLOPE_W + WIN_W;
  localparam int unsigned CHARGE_MAX_BITS_LOG = 21;
  localparam int unsigned BLOCK_CYCLES = PIPE_STAGES - 1;
  localparam int unsigned BLOCK_W = $clog2(BLOCK_CYCLES + 1);

  typedef logic signed [CBS_CREDIT_W-1:0] credit_t;
  typedef logic [ADV_W-1:0] adv_t;
  typedef logic [WIN_W-1:0] win_t;

  typedef enum logic [2:0] {
    MODE_HOLD,
    MODE_SET,
    MODE_CAP,
    MODE_CHARGE,
    MODE_RESTART,
    MODE_RESTART_CHARGE
  } mode_e;

  localparam credit_t CREDIT_BOUND = credit_t'(64'(1) << (CBS_LIMIT_W + CBS_FRAC_W + 1));
  localparam credit_t CHARGE_MAX = credit_t'((64'(1) << (CHARGE_MAX_BITS_LOG + CBS_FRAC_W)) - 1);

  function automatic credit_t limit_of(input logic [CBS_LIMIT_W-1:0] bits);
    return credit_t'({bits, CBS_FRAC_W'(0)});
  endfunction

  // input stage
  time_t now1_q;
  time_t now_prev_q;
  speed_e speed1_q;
  cbs_cfg_t [NUM_SHAPERS-1:0] cfg1_q;
  logic [NUM_SHAPERS-1:0] enable1_q;
  logic [NUM_SHAPERS-1:0] enable2_q;
  tc_t [NUM_SHAPERS-1:0] tc2_q;
  logic [NUM_TC-1:0] gate1_q;
  logic [NUM_TC-1:0] backlog1_q;
  logic sel1_q;
  tc_t sel_tc1_q;
  len_t sel_len1_q;
  logic [NUM_SHAPERS-1:0] enable;

  // parameter versions
  logic cfg_change;
  logic ver1_q, ver2_q, ver3_q, ver4_q, ver5_q;
  cbs_cfg_t [NUM_SHAPERS-1:0] cfg_old_q;
  cbs_cfg_t [NUM_SHAPERS-1:0] stage3_cfg;
  cbs_cfg_t [NUM_SHAPERS-1:0] stage4_cfg;
  cbs_cfg_t [NUM_SHAPERS-1:0] stage5_cfg;

  // time advance and wire time
  adv_t adv2_q;
  win_t wire2_q;
  logic [NUM_TC-1:0] gate2_q;
  logic [NUM_TC-1:0] backlog2_q;
  logic sel2_q;
  tc_t sel_tc2_q;
  logic [NUM_SHAPERS-1:0] restart2_q;
  time_t advance;

  // per shaper pipeline
  win_t [NUM_SHAPERS-1:0] window_q;
  mode_e [NUM_SHAPERS-1:0] mode3_q, mode4_q, mode5_q, mode6_q;
  logic [NUM_SHAPERS-1:0] cap_hi3_q, cap_hi4_q;
  adv_t [NUM_SHAPERS-1:0] idle3_q;
  win_t [NUM_SHAPERS-1:0] wire3_q;
  logic [NUM_SHAPERS-1:0][INC_W-1:0] inc4_q;
  logic [NUM_SHAPERS-1:0][PROD_LO_W-1:0] prod_lo4_q;
  logic [NUM_SHAPERS-1:0][PROD_HI_W-1:0] prod_hi4_q;
  credit_t [NUM_SHAPERS-1:0] charge5_q;
  credit_t [NUM_SHAPERS-1:0] thr5_q;
  credit_t [NUM_SHAPERS-1:0] inc5_q;
  credit_t [NUM_SHAPERS-1:0] cap5_q;
  credit_t [NUM_SHAPERS-1:0] thr6_q;
  credit_t [NUM_SHAPERS-1:0] add6_q;
  credit_t [NUM_SHAPERS-1:0] limit6_q;
  credit_t [NUM_SHAPERS-1:0] credit_q;
  credit_t [NUM_SHAPERS-1:0] credit_d;
  logic [NUM_SHAPERS-1:0] positive_q;
  logic [NUM_SHAPERS-1:0][BLOCK_W-1:0] block_q;

  // shaper 1 gives way when both name one class
  assign enable[0] = cfg_i[0].enable;
  assign enable[1] = cfg_i[1].enable && !(cfg_i[0].enable && cfg_i[0].tc == cfg_i[1].tc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now1_q     <= '0;
      now_prev_q <= '0;
      speed1_q   <= SPEED_10G;
      cfg1_q     <= '0;
      enable1_q  <= '0;
      enable2_q  <= '0;
      tc2_q      <= '0;
      gate1_q    <= '0;
      backlog1_q <= '0;
      sel1_q     <= 1'b0;
      sel_tc1_q  <= '0;
      sel_len1_q <= '0;
    end else begin
      now1_q     <= now_i;
      now_prev_q <= now1_q;
      speed1_q   <= speed_i;
      cfg1_q     <= cfg_i;
      enable1_q  <= enable;
      for (int s = 0; s < NUM_SHAPERS; s++) begin
        enable2_q[s] <= enable1_q[s];
        tc2_q[s]     <= cfg1_q[s].tc;
      end
      gate1_q    <= gate_i;
      backlog1_q <= backlog_i;
      sel1_q     <= sel_valid_i;
      sel_tc1_q  <= sel_tc_i;
      sel_len1_q <= sel_len_i;
    end
  end

  // The operational parameters change only at a flip, and flips are thousands of cycles
  // apart. A local version bit follows every change and travels with the rules of each
  // cycle, so a later stage takes the previous set while its cycle is older than the change.
  assign cfg_change = cfg_i != cfg1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ver1_q    <= 1'b0;
      ver2_q    <= 1'b0;
      ver3_q    <= 1'b0;
      ver4_q    <= 1'b0;
      ver5_q    <= 1'b0;
      cfg_old_q <= '0;
    end else begin
      ver1_q <= ver1_q ^ cfg_change;
      ver2_q <= ver1_q;
      ver3_q <= ver2_q;
      ver4_q <= ver3_q;
      ver5_q <= ver4_q;
      if (cfg_change) begin
        cfg_old_q <= cfg1_q;
      end
    end
  end

  assign stage3_cfg = (ver3_q == ver1_q) ? cfg1_q : cfg_old_q;
  assign stage4_cfg = (ver4_q == ver1_q) ? cfg1_q : cfg_old_q;
  assign stage5_cfg = (ver5_q == ver1_q) ? cfg1_q : cfg_old_q;

  // an advance outside 0 to 31 ns is a time step and counts nothing
  assign advance = now1_q - now_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv2_q     <= '0;
      wire2_q    <= '0;
      gate2_q    <= '0;
      backlog2_q <= '0;
      sel2_q     <= 1'b0;
      sel_tc2_q  <= '0;
      restart2_q <= '0;
    end else begin
      adv2_q     <= (advance[TIME_W-1:ADV_W] == '0) ? adv_t'(advance) : '0;
      wire2_q    <= win_t'(wire_ns(sel_len1_q, speed1_q));
      gate2_q    <= gate1_q;
      backlog2_q <= backlog1_q;
      sel2_q     <= sel1_q;
      sel_tc2_q  <= sel_tc1_q;
      for (int s = 0; s < NUM_SHAPERS; s++) begin
        restart2_q[s] <= (enable1_q[s] != enable2_q[s])
            || (enable1_q[s] && cfg1_q[s].tc != tc2_q[s]);
      end
    end
  end

  for (genvar s = 0; s < NUM_SHAPERS; s++) begin : g_shaper
    tc_t tc;
    logic selected;
    logic open;
    win_t sent;
    win_t window_next;
    win_t window_charged;
    logic [SUM_W-1:0] window_sum;
    win_t window_appended;
    adv_t idle;

    assign tc = tc2_q[s];
    assign open = gate2_q[tc];
    assign selected = sel2_q && sel_tc2_q == tc && enable2_q[s];
    // a closed gate stops the send window as well as the idle time
    always_comb begin
      sent = '0;
      idle = '0;
      if (open) begin
        sent = (window_q[s] < win_t'(adv2_q)) ? window_q[s] : win_t'(adv2_q);
        idle = adv2_q - adv_t'(sent);
      end
    end

    assign window_next = window_q[s] - sent;

    // the advance of the selection cycle is the first part of the window
    assign window_charged = open ? wire2_q - win_t'(adv2_q) : wire2_q;

    // a frame chosen while the window before still runs is appended to it
    assign window_sum = SUM_W'(window_q[s]) + SUM_W'(window_charged);
    assign window_appended = window_sum[WIN_W] ? '1 : window_sum[WIN_W-1:0];

    // rules of one cycle, before the credit is known
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q[s]  <= '0;
        mode3_q[s]   <= MODE_RESTART;
        cap_hi3_q[s] <= 1'b0;
        idle3_q[s]   <= '0;
        wire3_q[s]   <= '0;
      end else begin
        cap_hi3_q[s] <= 1'b0;
        idle3_q[s]   <= '0;
        wire3_q[s]   <= wire2_q;
        // a frame selected in the cycle of a restart is charged from zero
        if (restart2_q[s] && selected) begin
          window_q[s] <= window_charged;
          mode3_q[s]  <= MODE_RESTART_CHARGE;
        end else if (restart2_q[s] || !enable2_q[s]) begin
          window_q[s] <= '0;
          mode3_q[s]  <= restart2_q[s] ? MODE_RESTART : MODE_HOLD;
        end else if (selected) begin
          window_q[s] <= window_appended;
          mode3_q[s]  <= MODE_CHARGE;
        end else begin
          window_q[s] <= window_next;
          if (backlog2_q[tc]) begin
            mode3_q[s]   <= MODE_CAP;
            cap_hi3_q[s] <= 1'b1;
            idle3_q[s]   <= idle;
          end else if (window_next == '0) begin
            mode3_q[s] <= MODE_CAP;
            idle3_q[s] <= idle;
          end else begin
            mode3_q[s] <= MODE_HOLD;
          end
        end
      end
    end

    // products, split so each stage holds one short multiply or one add
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode4_q[s]    <= MODE_HOLD;
        cap_hi4_q[s]  <= 1'b0;
        inc4_q[s]     <= '0;
        prod_lo4_q[s] <= '0;
        prod_hi4_q[s] <= '0;
      end else begin
        mode4_q[s] <= mode3_q[s];
        cap_hi4_q[s] <= cap_hi3_q[s];
        inc4_q[s] <= INC_W'(stage3_cfg[s].idle_slope) * INC_W'(idle3_q[s]);
        prod_lo4_q[s] <= PROD_LO_W'(stage3_cfg[s].send_slope) * PROD_LO_W'(wire3_q[s][SPLIT-1:0]);
        prod_hi4_q[s] <= PROD_HI_W'(stage3_cfg[s].send_slope) *
            PROD_HI_W'(wire3_q[s][WIN_W-1:SPLIT]);
      end
    end

    logic [PROD_W-1:0] product;
    credit_t cap;

    assign product = PROD_W'(prod_lo4_q[s]) + (PROD_W'(prod_hi4_q[s]) << SPLIT);
    assign cap = cap_hi4_q[s] ? limit_of(stage4_cfg[s].hi_credit) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode5_q[s]   <= MODE_HOLD;
        charge5_q[s] <= '0;
        thr5_q[s]    <= '0;
        inc5_q[s]    <= '0;
        cap5_q[s]    <= '0;
      end else begin
        mode5_q[s] <= mode4_q[s];
        charge5_q[s] <= (product > PROD_W'(CHARGE_MAX)) ? CHARGE_MAX : credit_t'(product);
        thr5_q[s] <= cap - credit_t'(inc4_q[s]);
        inc5_q[s] <= credit_t'(inc4_q[s]);
        cap5_q[s] <= cap;
      end
    end

    // the new credit is a threshold compare beside one add, so the loop is one adder deep
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode6_q[s]  <= MODE_HOLD;
        thr6_q[s]   <= '0;
        add6_q[s]   <= '0;
        limit6_q[s] <= '0;
      end else begin
        mode6_q[s] <= mode5_q[s];
        if (mode5_q[s] == MODE_CHARGE) begin
          thr6_q[s]   <= charge5_q[s] - limit_of(stage5_cfg[s].lo_credit);
          add6_q[s]   <= -charge5_q[s];
          limit6_q[s] <= -limit_of(stage5_cfg[s].lo_credit);
        end else if (mode5_q[s] == MODE_RESTART_CHARGE) begin
          mode6_q[s] <= MODE_SET;
          limit6_q[s] <= (charge5_q[s] > limit_of(
              stage5_cfg[s].lo_credit
          )) ? -limit_of(
              stage5_cfg[s].lo_credit
          ) : -charge5_q[s];
        end else if (mode5_q[s] == MODE_RESTART) begin
          mode6_q[s]  <= MODE_SET;
          limit6_q[s] <= '0;
        end else begin
          thr6_q[s]   <= thr5_q[s];
          add6_q[s]   <= inc5_q[s];
          limit6_q[s] <= cap5_q[s];
        end
      end
    end

    always_comb begin
      logic at_or_above;
      at_or_above = $signed(credit_q[s]) >= $signed(thr6_q[s]);
      unique case (mode6_q[s])
        MODE_SET: credit_d[s] = limit6_q[s];
        MODE_CAP: credit_d[s] = at_or_above ? limit6_q[s] : credit_q[s] + add6_q[s];
        MODE_CHARGE: credit_d[s] = at_or_above ? credit_q[s] + add6_q[s] : limit6_q[s];
        default: credit_d[s] = credit_q[s];
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[s]   <= '0;
        positive_q[s] <= 1'b1;
      end else begin
        credit_q[s]   <= credit_d[s];
        positive_q[s] <= !credit_d[s][CBS_CREDIT_W-1];
      end
    end

    // a selected class waits until its charge has reached the credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_q[s] <= '0;
      end else if (sel_valid_i && sel_tc_i == cfg_i[s].tc && enable[s]) begin
        block_q[s] <= BLOCK_W'(BLOCK_CYCLES);
      end else if (block_q[s] != '0) begin
        block_q[s] <= block_q[s] - BLOCK_W'(1);
      end
    end

    assign credit_o[s] = credit_q[s];

    `CT_ASSERT(a_cap_holds,
               (mode6_q[s] == MODE_CAP) |-> ($signed(credit_d[s]) <= $signed(limit6_q[s])))
    `CT_ASSERT(a_charge_floor,
               (mode6_q[s] == MODE_CHARGE) |-> ($signed(credit_d[s]) >= $signed(limit6_q[s])))
    `CT_ASSERT(a_credit_range, ($signed(credit_q[s]) < $signed(CREDIT_BOUND)) && ($signed(
               credit_q[s]) > -$signed(CREDIT_BOUND)))
    `CT_ASSERT(a_window_stops_when_closed,
               (enable2_q[s] && !restart2_q[s] && !selected && !open) |=> $stable(window_q[s]))
    `CT_ASSERT(a_charged_window_no_wrap,
               selected |-> (wire2_q >= win_t'(adv2_q)) && (window_appended >= window_q[s]))

`ifndef SYNTHESIS
    // a selection leaves a window between the larger part and the sum of both
    logic appended_q;
    win_t floor_q;
    logic [SUM_W-1:0] ceiling_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        appended_q <= 1'b0;
        floor_q <= '0;
        ceiling_q <= '0;
      end else begin
        appended_q <= enable2_q[s] && !restart2_q[s] && selected;
        floor_q <= (window_q[s] > window_charged) ? window_q[s] : window_charged;
        ceiling_q <= window_sum;
      end
    end

    `CT_ASSERT(a_window_range,
               appended_q |-> (window_q[s] >= floor_q) && (SUM_W'(window_q[s]) <= ceiling_q))
`endif
  end

  always_comb begin
    eligible_o = '1;
    for (int s = 0; s < NUM_SHAPERS; s++) begin
      if (enable[s] && !(enable1_q[s] && positive_q[s] && block_q[s] == '0)) begin
        eligible_o[cfg_i[s].tc] = 1'b0;
      end
    end
  end

  `CT_ASSERT_KNOWN(a_sel_known, sel_valid_i)
  `CT_ASSERT(
      a_one_change_in_flight,
      cfg_change |-> (ver1_q == ver2_q && ver2_q == ver3_q && ver3_q == ver4_q && ver4_q == ver5_q))

`ifndef SYNTHESIS
  // parameters of each stage's cycle, delayed in full for the check only
  cbs_cfg_t [NUM_SHAPERS-1:0] cfg2_check_q, cfg3_check_q, cfg4_check_q, cfg5_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg2_check_q <= '0;
      cfg3_check_q <= '0;
      cfg4_check_q <= '0;
      cfg5_check_q <= '0;
    end else begin
      cfg2_check_q <= cfg1_q;
      cfg3_check_q <= cfg2_check_q;
      cfg4_check_q <= cfg3_check_q;
      cfg5_check_q <= cfg4_check_q;
    end
  end

  `CT_ASSERT(a_stage_cfg_of_its_cycle,
             stage3_cfg == cfg3_check_q && stage4_cfg == cfg4_check_q && stage5_cfg == cfg5_check_q)
`endif

endmodule
