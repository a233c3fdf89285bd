// Stream gate resume against a copy that differs only in the reset value of its cycle
// registers. The outputs must agree in every cycle after the first reset.
module resume_cycle_equiv
  import ct_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    start_i,
    input time_t                   resume_time_i,
    input time_t                   frozen_time_i,
    input logic                    ver_i,
    input logic                    live_i,
    input time_t                   commit_eff_i,
    input logic                    switch_i,
    input logic                    resumed_i,
    input logic                    hold_i,
    input logic             [31:0] hold_span_i,
    input gate_state_t             hold_state_i,
    input gate_state_t             first_state_i,
    input time_t                   base_i,
    input logic                    run_i,
    input gate_view_t              view_i,
    input gate_entry_t             gate_entry_i,
    input gate_list_entry_t        list_entry_i
);

  localparam int unsigned UNITS = 16;

  // state_e of the resume, which cannot be named across the hierarchy
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LOAD = 3'd1;
  localparam logic [2:0] ST_LOAD_LAST = 3'd2;

  typedef struct packed {
    gate_t       gate;
    logic        read;
    logic        read_bank;
    logic        list_rd_en;
    logic        list_rd_bank;
    logic [9:0]  list_rd_addr;
    logic        write;
    logic        taken;
    logic        run;
    logic [9:0]  index;
    time_t       cycle_start;
    logic [31:0] interval;
    gate_view_t  view;
    logic        busy;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  // reset in the first cycle, and at any time after
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (started_q || !rst_ni);

  ct_stream_gate_resume_gold gold (
      .*,
      .gate_o        (gold_out.gate),
      .read_o        (gold_out.read),
      .read_bank_o   (gold_out.read_bank),
      .list_rd_en_o  (gold_out.list_rd_en),
      .list_rd_bank_o(gold_out.list_rd_bank),
      .list_rd_addr_o(gold_out.list_rd_addr),
      .write_o       (gold_out.write),
      .taken_o       (gold_out.taken),
      .run_o         (gold_out.run),
      .index_o       (gold_out.index),
      .cycle_start_o (gold_out.cycle_start),
      .interval_o    (gold_out.interval),
      .view_o        (gold_out.view),
      .busy_o        (gold_out.busy)
  );

  ct_stream_gate_resume_gate gate (
      .*,
      .gate_o        (gate_out.gate),
      .read_o        (gate_out.read),
      .read_bank_o   (gate_out.read_bank),
      .list_rd_en_o  (gate_out.list_rd_en),
      .list_rd_bank_o(gate_out.list_rd_bank),
      .list_rd_addr_o(gate_out.list_rd_addr),
      .write_o       (gate_out.write),
      .taken_o       (gate_out.taken),
      .run_o         (gate_out.run),
      .index_o       (gate_out.index),
      .cycle_start_o (gate_out.cycle_start),
      .interval_o    (gate_out.interval),
      .view_o        (gate_out.view),
      .busy_o        (gate_out.busy)
  );

  always_comb assert (gold_out == gate_out);

  // every other register agrees, as listed by prove.sh
  always_comb begin
    `include "same_registers.svh"
  end

  // A cycle register may differ only while its gate waits for its load. Idle and the load
  // states are the only ones in which that can be so, and the walk never starts from them.
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    logic loading;

    assign loading = (gold.state_q == ST_IDLE)
        || ((gold.state_q == ST_LOAD) && (unit >= gold.unit_q))
        || ((gold.state_q inside {ST_LOAD, ST_LOAD_LAST}) && gold.load_q
            && (gold.load_unit_q == unit));

    always_comb assert (loading || (gold.cycle_q[unit] == gate.cycle_q[unit]));
  end

endmodule
