`include "ct_assert.svh"

module ct_gcl_eval
  import ct_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned REM_W = 36,
    parameter int unsigned TTC_W = 20
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [     SLOTS-1:0][NUM_TC+REM_W+1:0] slots_i,
    input logic     [           1:0]                   first_i,
    input logic                                        freeze_i,
    input logic                                        blind_i,
    input logic                                        far_valid_i,
    input gcl_run_t [    NUM_TC-1:0]                   far_i,
    input logic     [HOLD_ADV_W-1:0]                   hold_adv_i,
    input logic     [HOLD_ADV_W-1:0]                   rel_adv_i,
    input logic     [    NUM_TC-1:0]                   tc_preempt_i,
    input logic     [           1:0][     WIRE_NS_W:0] busy_ns_i,

    output logic [NUM_TC-1:0]            gate_o,
    output logic [NUM_TC-1:0][TTC_W-1:0] ttc_o,
    output logic [NUM_TC-1:0]            gate_ahead_o,
    output logic [NUM_TC-1:0][TTC_W-1:0] ttc_ahead_o,
    output logic                         hold_o
);

  // the first check of a frame chosen at an opening is based on the block time before it,
  // which a normal advance puts at most this far below the look-ahead time
  localparam int unsigned LEAD_SLACK_NS = 4;
  localparam int unsigned IDX_W = $clog2(SLOTS);
  localparam int unsigned BASE_W = WIRE_NS_W + 2;
  localparam gcl_run_t RUN_MAX = '1;

  typedef logic signed [REM_W-1:0] rem_t;
  typedef logic signed [BASE_W-1:0] base_t;

  // the engine's window, in the same layout
  typedef struct packed {
    logic              valid;
    logic [NUM_TC-1:0] gates;
    logic              hold;
    rem_t              rem;
  } slot_t;

  slot_t [SLOTS-1:0] slots;
  logic [SLOTS-1:0] valid;
  logic [SLOTS-1:0][NUM_TC-1:0] gates;
  logic [SLOTS-1:0] hold;
  gcl_run_t [SLOTS-1:0] ends;

  // slot ends as closes, which saturate like the far close
  always_comb begin
    slots = slots_i;
    for (int slot = 0; slot < SLOTS; slot++) begin
      valid[slot] = slots[slot].valid;
      gates[slot] = slots[slot].gates;
      hold[slot]  = slots[slot].hold;
      if (slots[slot].rem <= 0) begin
        ends[slot] = '0;
      end else if (slots[slot].rem >= rem_t'(RUN_MAX)) begin
        ends[slot] = RUN_MAX;
      end else begin
        ends[slot] = GCL_RUN_W'(slots[slot].rem);
      end
    end
  end

  logic [NUM_TC-1:0] gate_d;
  logic [NUM_TC-1:0][TTC_W-1:0] ttc_d;
  logic [NUM_TC-1:0] gate_ahead_d;
  logic [NUM_TC-1:0][TTC_W-1:0] ttc_ahead_d;
  logic hold_d;
  logic [IDX_W-1:0] first_slot;

  // End of the open run of a class from slot first. When the class is open in every slot up
  // to the last one built, the run goes on to the far close.
  function automatic gcl_run_t run_end(input int unsigned first, input tc_t tc);
    gcl_run_t value;
    logic through;
    value   = '0;
    through = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot >= first && valid[slot]) begin
        if (through && gates[slot][tc]) begin
          value = ends[slot];
        end else begin
          through = 1'b0;
        end
      end
    end
    if (through && far_valid_i) begin
      value = far_i[tc];
    end
    return value;
  endfunction

  // hold state at the previous now plus an advance; past the window, that of the last slot
  function automatic logic hold_at(input logic [HOLD_ADV_W-1:0] advance);
    logic found;
    logic value;
    found = 1'b0;
    value = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (!found && valid[slot]) begin
        value = hold[slot];
        if (ends[slot] > GCL_RUN_W'(advance)) begin
          found = 1'b1;
        end
      end
    end
    return value;
  endfunction

  always_comb begin
    logic found;
    int unsigned ahead_first;
    logic [NUM_TC-1:0] opens;
    base_t opening;
    base_t ahead_base;
    base_t ahead_room;

    first_slot = IDX_W'(first_i);
    gate_d = valid[first_slot] ? gates[first_slot] : '0;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      ttc_d[tc] = TTC_W'(run_end(int'(first_i), tc_t'(tc)));
    end

    found = 1'b0;
    ahead_first = SLOTS - 1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (!found && valid[slot] && ends[slot] > GCL_RUN_W'(EGRESS_LEAD_NS)) begin
        found = 1'b1;
        ahead_first = slot;
      end
    end
    opens   = '0;
    opening = '0;
    for (int unsigned slot = 1; slot < SLOTS; slot++) begin
      if (slot == ahead_first && valid[slot-1]) begin
        opens   = ~gates[slot-1];
        opening = base_t'(ends[slot-1]) - base_t'(1);
      end
    end

    // The close is measured from the look-ahead time, from 1 ns before a gate that opens
    // inside the lead, or from the end of the frames held on the class's stream, whichever
    // is latest, so a chosen frame still passes its start check when its turn comes.
    for (int tc = 0; tc < NUM_TC; tc++) begin
      gate_ahead_d[tc] = found && gates[ahead_first][tc];
      ahead_base = base_t'(EGRESS_LEAD_NS) - base_t'(LEAD_SLACK_NS);
      if (opens[tc] && opening > ahead_base) begin
        ahead_base = opening;
      end
      if (base_t'(busy_ns_i[tc_preempt_i[tc]]) > ahead_base) begin
        ahead_base = base_t'(busy_ns_i[tc_preempt_i[tc]]);
      end
      ahead_room = base_t'(run_end(ahead_first, tc_t'(tc))) - ahead_base;
      ttc_ahead_d[tc] = (gate_ahead_d[tc] && ahead_room > 0) ? TTC_W'(ahead_room) : '0;
    end

    if (hold_adv_i >= rel_adv_i) begin
      hold_d = hold_at(hold_adv_i) || hold_at(rel_adv_i);
    end else begin
      hold_d = hold_at(hold_adv_i) && hold_at(rel_adv_i);
    end
  end

  // In the cycle that starts a resume the countdowns can be stale, so the states are kept
  // and no close time is given. While the effective time is unknown after a step, no class
  // is shown open ahead and no close time is given.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_o       <= '1;
      ttc_o        <= {NUM_TC{TTC_W'(RUN_MAX)}};
      gate_ahead_o <= '1;
      ttc_ahead_o  <= {NUM_TC{TTC_W'(RUN_MAX)}};
      hold_o       <= 1'b0;
    end else if (freeze_i) begin
      ttc_o       <= '0;
      ttc_ahead_o <= '0;
    end else if (blind_i) begin
      gate_o       <= gate_d;
      ttc_o        <= '0;
      gate_ahead_o <= '0;
      ttc_ahead_o  <= '0;
      hold_o       <= hold_d;
    end else begin
      gate_o       <= gate_d;
      ttc_o        <= ttc_d;
      gate_ahead_o <= gate_ahead_d;
      ttc_ahead_o  <= ttc_ahead_d;
      hold_o       <= hold_d;
    end
  end

  `CT_ASSERT_KNOWN(a_outputs_known, {gate_o, hold_o})
  for (genvar tc = 0; tc < NUM_TC; tc++) begin : g_check
    `CT_ASSERT(a_close_saturates,
               ttc_o[tc] <= TTC_W'(RUN_MAX) && ttc_ahead_o[tc] <= TTC_W'(RUN_MAX))
  end

endmodule
