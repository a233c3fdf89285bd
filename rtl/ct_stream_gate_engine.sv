`include "ct_assert.svh"

module ct_stream_gate_engine
  import ct_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,
    input logic  ver_i,
    input time_t commit_eff_i,
    input logic  time_step_i,
    input logic  tables_ready_i,

    // commit and step flags, those of one gate for the gate in gate_o
    input logic  live_i,
    input logic  pending_i,
    input time_t known_i,
    input logic  switch_i,
    input logic  first_ready_i,
    input time_t frozen_time_i,
    input time_t restart_time_i,

    output gate_t                  gate_o,
    output logic                   gate_rd_en_o,
    output logic                   gate_rd_bank_o,
    input  gate_entry_t            gate_entry_i,
    output logic                   list_rd_en_o,
    output logic                   list_rd_bank_o,
    output logic             [9:0] list_rd_addr_o,
    input  gate_list_entry_t       list_entry_i,

    output logic        view_write_o,
    output logic        view_init_o,
    output gate_view_t  view_o,
    output logic        integrated_o,
    output logic        first_valid_o,
    output gate_t       first_gate_o,
    output gate_state_t first_state_o,
    output logic        restarted_o,
    output logic        step_last_o,
    output logic        ready_o
);

  // a transition is kept this long after it passes, for frames looked up late
  localparam time_t LOOK_BACK_NS = 64'd8192;
  localparam time_t NEVER = '1;
  localparam int unsigned POOL_W = 10;
  localparam int unsigned DIV_STEPS = TIME_W;
  localparam int unsigned DIV_W = $clog2(DIV_STEPS + 1);

  localparam int unsigned REM_W = 33;

  typedef logic [POOL_W-1:0] pool_t;
  typedef logic [REM_W-1:0] rem_t;

  // the engine's copy adds the list position of the entry that starts at t2
  typedef struct packed {
    time_t       base;
    logic        run;
    pool_t       index;
    time_t       cycle_start;
    logic [31:0] interval;
    gate_view_t  view;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  typedef enum logic [3:0] {
    ST_INIT,
    ST_WAIT,
    ST_READ,
    ST_PARAMS,
    ST_DECIDE,
    ST_WRITE,
    ST_STEP_READ,
    ST_STEP_PARAMS,
    ST_STEP_DIVIDE,
    ST_STEP_FETCH,
    ST_STEP_WRITE
  } state_e;

  function automatic logic [31:0] remainder_step(input logic [31:0] rem, input logic bit_in,
                                                 input logic [31:0] divisor);
    rem_t shifted;
    shifted = {rem, bit_in};
    return (shifted >= rem_t'(divisor)) ? 32'(shifted - rem_t'(divisor)) : shifted[31:0];
  endfunction

  state_e state_q;
  gate_t gate_q;
  logic gate_rd_en;
  logic gate_rd_bank;
  logic list_rd_en;
  logic list_rd_bank;
  pool_t list_rd_addr;
  logic view_write;
  gate_view_t view_wdata;

  // records, one per gate
  logic record_en, record_we;
  record_t record_wdata, record_rdata;

  ct_ram_sp #(
      .DEPTH(NUM_GATES),
      .WIDTH(RECORD_W)
  ) u_record (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (record_en),
      .we_i   (record_we),
      .addr_i (gate_q),
      .wdata_i(record_wdata),
      .rdata_o(record_rdata)
  );

  // engine registers
  logic live_read_q;
  logic switch_read_q;
  logic ver_read_q;
  record_t rec_q;
  gate_entry_t cur_q;
  gate_entry_t new_q;
  time_t normal_end_q;
  time_t stretch_end_q;
  time_t entry_end_q;
  time_t due_q;
  logic last_entry_q;
  logic integrate_q;
  logic advance_q;
  logic prefetch_q;
  logic fetch_q;
  record_t next_q;
  logic first_fetch_q;
  gate_t first_gate_q;
  logic [31:0] div_rem_q;
  time_t div_num_q;
  logic [DIV_W-1:0] div_count_q;
  logic step_back_q;
  time_t step_distance_q;
  logic step_skip;
  logic step_last;
  time_t restart_boundary;

  // decision of one visit; the sums were formed a cycle earlier, so only compares remain
  logic integrate, advance, prefetch;
  logic applies, known, stretch, cut, ends_cycle;
  time_t cycle_end, next_time;
  pool_t   next_index;
  record_t next_record;
  logic has_list_cur, has_list_new;

  assign has_list_cur = (cur_q.count != '0) && (cur_q.cycle_time != '0);
  assign has_list_new = (new_q.count != '0) && (new_q.cycle_time != '0);

  always_comb begin
    integrate = switch_read_q && live_read_q;
    prefetch = switch_read_q && !live_read_q && !first_ready_i;
    advance = !integrate && (rec_q.view.t2 != NEVER) && (now_i >= due_q);

    applies = switch_read_q && !live_read_q;
    known = pending_i && (known_i <= rec_q.cycle_start);
    stretch = applies && known && (commit_eff_i <= stretch_end_q);
    cut = applies && (commit_eff_i < normal_end_q);
    cycle_end = (stretch || cut) ? commit_eff_i : normal_end_q;
    ends_cycle = last_entry_q || (entry_end_q >= normal_end_q) || (cut && (entry_end_q >= commit_eff_i));
    next_time = ends_cycle ? cycle_end : entry_end_q;
    next_index = ends_cycle ? '0 : rec_q.index + 1'b1;

    next_record = rec_q;
    next_record.view.s0 = rec_q.view.s1;
    next_record.view.t1 = rec_q.view.t2;
    next_record.view.s1 = rec_q.view.s2;
    if (integrate) begin
      next_record.base = commit_eff_i;
      next_record.run = has_list_cur;
      next_record.index = '0;
      next_record.cycle_start = commit_eff_i;
      next_record.view.s0 = gate_state_at(rec_q.view, commit_eff_i - 1'b1);
      next_record.view.t1 = commit_eff_i;
      next_record.view.s1 = cur_q.state;
      next_record.view.t2 = has_list_cur ? commit_eff_i : NEVER;
      next_record.view.s2 = cur_q.state;
    end else if (!rec_q.run) begin
      next_record.view.t2 = NEVER;
    end else begin
      next_record.index = next_index;
      next_record.cycle_start = ends_cycle ? cycle_end : rec_q.cycle_start;
      next_record.view.t2 = next_time;
    end
  end

  // list reads: the engine takes the pool for one cycle of a visit, the prefetch for another
  always_comb begin
    gate_rd_en = 1'b0;
    gate_rd_bank = ver_i;
    list_rd_en = 1'b0;
    list_rd_bank = ver_read_q;
    list_rd_addr = '0;
    record_en = 1'b0;
    record_we = 1'b0;
    record_wdata = next_q;
    view_write = 1'b0;
    view_wdata = next_q.view;
    unique case (state_q)
      ST_INIT: begin
        record_en = 1'b1;
        record_we = 1'b1;
        record_wdata = '{
            base: '0,
            run: 1'b0,
            index: '0,
            cycle_start: '0,
            interval: '0,
            view: '{s0: '0, t1: '0, s1: '0, t2: NEVER, s2: '0}
        };
        view_write = 1'b1;
        view_wdata = record_wdata.view;
      end
      ST_READ, ST_STEP_READ: begin
        record_en  = 1'b1;
        gate_rd_en = 1'b1;
      end
      ST_PARAMS: begin
        gate_rd_en   = 1'b1;
        gate_rd_bank = !ver_read_q;
      end
      ST_DECIDE: begin
        list_rd_en   = (integrate && has_list_cur) || (advance && rec_q.run);
        list_rd_addr = integrate ? cur_q.start : cur_q.start + next_index;
      end
      ST_WRITE: begin
        record_en = integrate_q || advance_q;
        record_we = integrate_q || advance_q;
        view_write = integrate_q || advance_q;
        list_rd_en = prefetch_q && has_list_new;
        list_rd_bank = !ver_read_q;
        list_rd_addr = new_q.start;
      end
      ST_STEP_FETCH: begin
        list_rd_en   = 1'b1;
        list_rd_bank = ver_i;
        list_rd_addr = cur_q.start;
      end
      ST_STEP_WRITE: begin
        record_en  = 1'b1;
        record_we  = 1'b1;
        view_write = 1'b1;
      end
      default: ;
    endcase

    // the pool entry read in the decide cycle arrives here
    if (fetch_q) begin
      record_wdata.view.s2 = list_entry_i.state;
      record_wdata.interval = list_entry_i.interval;
      view_wdata.s2 = list_entry_i.state;
    end
  end

  // engine sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_INIT;
      gate_q <= '0;
      live_read_q <= 1'b0;
      switch_read_q <= 1'b0;
      ver_read_q <= 1'b0;
      rec_q <= '0;
      cur_q <= '0;
      new_q <= '0;
      normal_end_q <= '0;
      stretch_end_q <= '0;
      entry_end_q <= '0;
      due_q <= '0;
      last_entry_q <= 1'b0;
      integrate_q <= 1'b0;
      advance_q <= 1'b0;
      prefetch_q <= 1'b0;
      fetch_q <= 1'b0;
      next_q <= '0;
      first_fetch_q <= 1'b0;
      first_gate_q <= '0;
      div_rem_q <= '0;
      div_num_q <= '0;
      div_count_q <= '0;
      step_back_q <= 1'b0;
      step_distance_q <= '0;
    end else begin
      fetch_q <= 1'b0;
      first_fetch_q <= 1'b0;
      unique case (state_q)
        ST_INIT: begin
          gate_q <= gate_q + 1'b1;
          if (gate_q == gate_t'(NUM_GATES - 1)) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (tables_ready_i) begin
            state_q <= ST_READ;
          end
        end

        // the commit flags are sampled with the parameter read, so a visit decides on one view
        // even when a flip or the next arm lands in the middle of it
        ST_READ: begin
          live_read_q <= live_i;
          switch_read_q <= switch_i;
          ver_read_q <= ver_i;
          state_q <= ST_PARAMS;
        end

        ST_PARAMS: begin
          rec_q <= record_rdata;
          cur_q <= gate_entry_i;
          normal_end_q <= record_rdata.cycle_start + time_t'(gate_entry_i.cycle_time);
          stretch_end_q <= record_rdata.cycle_start + time_t'(gate_entry_i.cycle_time)
              + time_t'(gate_entry_i.cycle_ext);
          entry_end_q <= record_rdata.view.t2 + time_t'(record_rdata.interval);
          due_q <= record_rdata.view.t2 + LOOK_BACK_NS;
          last_entry_q <= (record_rdata.index == (gate_entry_i.count - 1'b1));
          state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          new_q <= gate_entry_i;
          integrate_q <= integrate;
          advance_q <= advance;
          prefetch_q <= prefetch;
          fetch_q <= (integrate && has_list_cur) || (advance && rec_q.run);
          next_q <= next_record;
          state_q <= ST_WRITE;
        end

        ST_WRITE: begin
          first_fetch_q <= prefetch_q && has_list_new;
          first_gate_q <= gate_q;
          gate_q <= gate_q + 1'b1;
          state_q <= ST_READ;
        end

        // restart after a time step, one gate after the other
        ST_STEP_READ: begin
          state_q <= ST_STEP_PARAMS;
        end

        ST_STEP_PARAMS: begin
          rec_q <= record_rdata;
          cur_q <= gate_entry_i;
          step_back_q <= (restart_time_i < record_rdata.base);
          step_distance_q <= (restart_time_i < record_rdata.base) ?
              record_rdata.base - restart_time_i : restart_time_i - record_rdata.base;
          if (step_skip) begin
            gate_q  <= gate_q + 1'b1;
            state_q <= step_last ? ST_READ : ST_STEP_READ;
          end else begin
            div_rem_q <= '0;
            div_count_q <= '0;
            state_q <= ST_STEP_DIVIDE;
          end
        end

        ST_STEP_DIVIDE: begin
          if (div_count_q == DIV_W'(DIV_STEPS)) begin
            state_q <= ST_STEP_FETCH;
          end else begin
            div_count_q <= div_count_q + 1'b1;
          end
          if (div_count_q == '0) begin
            div_num_q <= step_distance_q;
          end else begin
            div_num_q <= div_num_q << 1;
            div_rem_q <= remainder_step(div_rem_q, div_num_q[TIME_W-1], cur_q.cycle_time);
          end
        end

        ST_STEP_FETCH: begin
          next_q <= rec_q;
          next_q.run <= 1'b1;
          next_q.index <= '0;
          next_q.cycle_start <= restart_boundary;
          next_q.view <= '{
              s0: gate_state_at(rec_q.view, frozen_time_i),
              t1: restart_time_i,
              s1: gate_state_at(rec_q.view, frozen_time_i),
              t2: restart_boundary,
              s2: '0
          };
          fetch_q <= 1'b1;
          state_q <= ST_STEP_WRITE;
        end

        ST_STEP_WRITE: begin
          gate_q  <= gate_q + 1'b1;
          state_q <= step_last ? ST_READ : ST_STEP_READ;
        end

        default: state_q <= ST_READ;
      endcase

      // a new step starts the restart over
      if (time_step_i && (state_q != ST_INIT) && (state_q != ST_WAIT)) begin
        gate_q  <= '0;
        state_q <= ST_STEP_READ;
      end
    end
  end

  // gates without a running list have nothing to restart
  assign step_skip = !record_rdata.run || switch_i;
  assign step_last = (gate_q == gate_t'(NUM_GATES - 1))
                   && ((state_q == ST_STEP_WRITE) || ((state_q == ST_STEP_PARAMS) && step_skip));

  always_comb begin
    if (step_back_q) begin
      restart_boundary = restart_time_i + time_t'(div_rem_q);
    end else if (div_rem_q == '0) begin
      restart_boundary = restart_time_i;
    end else begin
      restart_boundary = restart_time_i + time_t'(cur_q.cycle_time) - time_t'(div_rem_q);
    end
  end

  // outputs
  assign gate_o = gate_q;
  assign gate_rd_en_o = gate_rd_en;
  assign gate_rd_bank_o = gate_rd_bank;
  assign list_rd_en_o = list_rd_en;
  assign list_rd_bank_o = list_rd_bank;
  assign list_rd_addr_o = list_rd_addr;
  assign view_write_o = view_write;
  assign view_init_o = (state_q == ST_INIT);
  assign view_o = view_wdata;
  assign integrated_o = (state_q == ST_WRITE) && integrate_q;
  assign restarted_o = (state_q == ST_STEP_WRITE) || ((state_q == ST_STEP_PARAMS) && step_skip);
  assign step_last_o = step_last;
  assign ready_o = (state_q != ST_INIT) && (state_q != ST_WAIT);

  // a gate without a list shows its fixed state first, one with a list its first pool entry
  always_comb begin
    first_valid_o = first_fetch_q || ((state_q == ST_WRITE) && prefetch_q && !has_list_new);
    first_gate_o  = first_fetch_q ? first_gate_q : gate_q;
    first_state_o = first_fetch_q ? list_entry_i.state : new_q.state;
  end

  // the extension is used only through stretch_end_q
  logic unused;
  assign unused = ^{cur_q.cycle_ext, new_q.cycle_ext};

  `CT_ASSERT(a_one_first_source, !(first_fetch_q && (state_q == ST_WRITE)))
  `CT_ASSERT_KNOWN(a_state_known, state_q)

endmodule
