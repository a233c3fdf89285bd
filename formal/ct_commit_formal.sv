// Commit engine with 8-bit block time, 4-bit cycle and a lead of 6. The block time may
// step either way but stays low enough that no effective time wraps.
module ct_commit_formal
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] now_next_i,
    input logic time_step_i,
    input logic arm_i,
    input logic cancel_i,
    input logic [7:0] time_i,
    input logic [3:0] cycle_i,
    input logic tbl_busy_i,
    input port_mask_t adv_over_i,
    input logic check_end_i,
    input logic refuse_i,
    input port_mask_t refuse_ports_i,
    input logic [1:0] ver_busy_i,
    input logic sync_done_i
);

  localparam int unsigned TIME_BITS = 8;
  localparam int unsigned CYCLE_BITS = 4;
  localparam int unsigned LEAD = 6;
  localparam logic [7:0] NOW_MAX = 8'd230;

  logic [7:0] now_q;
  logic armed;
  logic pending;
  logic syncing;
  logic last_done;
  logic last_error;
  logic list_refused;
  logic adv_refused;
  port_mask_t refused_ports;
  logic check;
  logic checking_q;
  logic [7:0] effective;
  logic [APB_DW-1:0] count;
  logic done;
  logic error;
  logic ver;
  logic flip;
  logic cancel;
  logic sync_req;

  ct_commit #(
      .TIME_BITS(TIME_BITS),
      .CYCLE_W  (CYCLE_BITS),
      .LEAD_NS  (LEAD)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_q),
      .now_next_i     (now_next_i),
      .time_step_i    (time_step_i),
      .arm_i          (arm_i),
      .cancel_i       (cancel_i),
      .time_i         (time_i),
      .cycle_i        (cycle_i),
      .tbl_busy_i     (tbl_busy_i),
      .adv_over_i     (adv_over_i),
      .check_o        (check),
      .check_busy_i   (checking_q),
      .refuse_i       (refuse_i),
      .refuse_ports_i (refuse_ports_i),
      .armed_o        (armed),
      .pending_o      (pending),
      .syncing_o      (syncing),
      .last_done_o    (last_done),
      .last_error_o   (last_error),
      .list_refused_o (list_refused),
      .adv_refused_o  (adv_refused),
      .refused_ports_o(refused_ports),
      .effective_o    (effective),
      .count_o        (count),
      .done_o         (done),
      .error_o        (error),
      .ver_o          (ver),
      .flip_o         (flip),
      .cancel_o       (cancel),
      .ver_busy_i     (ver_busy_i),
      .sync_req_o     (sync_req),
      .sync_done_i    (sync_done_i)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // the block time, registered from its next value as the time unit does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_next_i;
    end
  end

  // The register block arms only an idle engine, and an ARM write has its setup phase out of
  // reset. It holds COMMIT_TIME and COMMIT_CYCLE while armed, and the sync answers only a
  // request. The list check runs from the decision that starts it until it ends at any time,
  // or until it is stopped by a cancel or by its own refusal, which names a port and comes
  // only while it runs.
  logic [7:0] time_q;
  logic [3:0] cycle_q;
  logic sync_wait_q;

  always_ff @(posedge clk_i) begin
    time_q  <= time_i;
    cycle_q <= cycle_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else if (check) begin
      checking_q <= 1'b1;
    end else if (cancel || refuse_i || check_end_i) begin
      checking_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_wait_q <= 1'b0;
    end else if (sync_req) begin
      sync_wait_q <= 1'b1;
    end else if (sync_done_i) begin
      sync_wait_q <= 1'b0;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (now_next_i <= NOW_MAX);
    if (rst_ni) begin
      if (arm_i) begin
        assume (!armed && !syncing && past_valid_q);
      end
      if (armed && !arm_i) begin
        assume ((time_i == time_q) && (cycle_i == cycle_q));
      end
      if (sync_done_i) begin
        assume (sync_wait_q && !sync_req);
      end
      if (refuse_i) begin
        assume (checking_q && (refuse_ports_i != '0));
      end
    end
  end

  // the decision as the register block sees it
  logic [7:0] lead_q;
  logic [7:0] lead_seen_q;
  logic [7:0] time_seen_q;
  logic [3:0] cycle_seen_q;
  logic late_seen_q;
  logic canceled_q;
  logic [7:0] since_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else begin
      lead_q <= now_q + 8'(LEAD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_seen_q  <= '0;
      time_seen_q  <= '0;
      cycle_seen_q <= '0;
      late_seen_q  <= 1'b0;
      canceled_q   <= 1'b0;
    end else begin
      if (u_dut.decide) begin
        lead_seen_q  <= lead_q;
        time_seen_q  <= time_i;
        cycle_seen_q <= cycle_i;
        late_seen_q  <= time_i < lead_q;
      end
      if (cancel) begin
        canceled_q <= 1'b1;
      end else if (arm_i) begin
        canceled_q <= 1'b0;
      end
    end
  end

  assign since_late = effective - time_seen_q;

  // properties
  logic past_flip_q;
  logic past_armed_q;
  logic past_end_q;
  logic past_ver_q;
  logic [APB_DW-1:0] past_count_q;
  logic past_check_q;
  logic past_refuse_q;
  logic past_adv_refuse_q;
  port_mask_t past_ports_q;

  always_ff @(posedge clk_i) begin
    past_valid_q      <= rst_ni;
    past_flip_q       <= flip;
    past_armed_q      <= armed;
    past_end_q        <= flip || cancel || error;
    past_ver_q        <= ver;
    past_count_q      <= count;
    past_check_q      <= check;
    past_refuse_q     <= refuse_i && armed && !cancel_i;
    past_adv_refuse_q <= u_dut.decide && (adv_over_i != '0);
    past_ports_q      <= u_dut.decide ? adv_over_i : refuse_ports_i;
  end

  always_comb begin
    if (rst_ni) begin
      // the effective time, once known
      if (pending) begin
        assert (effective >= lead_seen_q);
        assert (late_seen_q || (effective == time_seen_q));
        assert (!late_seen_q || ((since_late % 8'(cycle_seen_q)) == '0));
        assert (!late_seen_q || (effective - lead_seen_q < 8'(cycle_seen_q)));
      end

      // the flip, in the first cycle at or after the effective time in which the check is not
      // busy
      assert (flip == (pending && (now_q >= effective) && !checking_q));
      assert (u_dut.reached_q == (now_q >= effective));
      assert (!flip || !canceled_q);
      assert (!canceled_q || !armed);
      if (past_valid_q) begin
        assert (ver == (past_flip_q ? !past_ver_q : past_ver_q));
        assert (count == past_count_q + APB_DW'(past_flip_q));
        assert (!past_flip_q || !armed);
        assert (!(past_armed_q && !armed) || past_end_q);
        assert (!past_check_q || armed);
        assert (!past_refuse_q || (!armed && last_error && list_refused && !adv_refused
                && (refused_ports == past_ports_q)));
        assert (!past_adv_refuse_q || (!armed && last_error && adv_refused && !list_refused
                && (refused_ports == past_ports_q)));
      end

      // the check starts only at a decision that arms, runs only while armed, and a refusal
      // names its ports
      assert (!check || (u_dut.decide && (adv_over_i == '0)));
      assert (!checking_q || (armed && (u_dut.state_q != 4'd1)));
      assert (!(list_refused || adv_refused) || last_error);
      assert (!(list_refused && adv_refused));
      assert ((list_refused || adv_refused) == (refused_ports != '0));
      assert (!armed || !(list_refused || adv_refused || last_error));

      // an armed commit ends
      assert (!pending || armed);
    end
  end

  // invariants of the computation, one dividend bit a cycle
  localparam logic [3:0] ST_DIVIDE = 4'd2;
  localparam logic [3:0] ST_ADJUST = 4'd3;
  localparam logic [3:0] ST_SUM = 4'd4;

  logic [7:0] dividend;
  logic [7:0] rest;
  logic [7:0] head;

  assign dividend = lead_seen_q - time_seen_q;
  assign rest = dividend % 8'(cycle_seen_q);
  assign head = dividend >> (4'd8 - 4'(u_dut.step_q));

  always_comb begin
    if (rst_ni && (u_dut.state_q inside {ST_DIVIDE, ST_ADJUST, ST_SUM})) begin
      assert (late_seen_q && (cycle_seen_q != '0));
      assert (u_dut.cycle_q == cycle_seen_q);
      assert (u_dut.threshold_q == lead_seen_q);
    end
    if (rst_ni && (u_dut.state_q == ST_DIVIDE)) begin
      assert (u_dut.dividend_q == dividend << u_dut.step_q);
      assert (8'(u_dut.remainder_q) == ((u_dut.step_q == '0) ? '0 : head % 8'(cycle_seen_q)));
    end
    if (rst_ni && (u_dut.state_q == ST_ADJUST)) begin
      assert (8'(u_dut.remainder_q) == rest);
    end
    if (rst_ni && (u_dut.state_q == ST_SUM)) begin
      assert (8'(u_dut.remainder_q) == ((rest == '0) ? '0 : 8'(cycle_seen_q) - rest));
    end
    if (rst_ni) begin
      assert ((u_dut.lead_time_q == lead_q) && (lead_q <= NOW_MAX + 8'(LEAD)));
      assert (lead_seen_q <= NOW_MAX + 8'(LEAD));
      assert (late_seen_q == (time_seen_q < lead_seen_q));
    end
    if (rst_ni && armed) begin
      assert (u_dut.state_q inside {4'd1, ST_DIVIDE, ST_ADJUST, ST_SUM, 4'd5});
    end
  end

endmodule
