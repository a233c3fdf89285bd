`include "ct_assert.svh"

module ct_stream_gates
  import ct_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,
    input logic  ver_i,
    input logic  flip_i,
    input logic  commit_pending_i,
    input time_t commit_eff_i,
    input logic  time_step_i,

    input  logic        query_valid_i,
    input  gate_t       query_gate_i,
    input  time_t       query_time_i,
    output gate_state_t state_o,

    input  logic     gate_cmd_valid_i,
    input  logic     list_cmd_valid_i,
    input  tbl_req_t cmd_i,
    output logic     rsp_valid_o,
    output tbl_rsp_t rsp_o,
    input  logic     sync_req_i,
    output logic     sync_done_o,
    output logic     init_done_o
);

  // a transition is kept this long after it passes, for frames looked up late
  localparam time_t LOOK_BACK_NS = 64'd8192;
  // first cycle boundary after a time step is at least this far from the step
  localparam time_t RESTART_NS = 64'd65536;
  localparam time_t NEVER = '1;
  localparam int unsigned GATE_ENTRY_W = $bits(gate_entry_t);
  localparam int unsigned LIST_ENTRY_W = $bits(gate_list_entry_t);
  localparam int unsigned POOL_W = 10;
  localparam int unsigned DIV_STEPS = TIME_W;
  localparam int unsigned DIV_W = $clog2(DIV_STEPS + 1);

  localparam int unsigned REM_W = 33;

  typedef logic [POOL_W-1:0] pool_t;
  typedef logic [REM_W-1:0] rem_t;

  // what a query needs: the state before t1, from t1, and from t2
  typedef struct packed {
    gate_state_t s0;
    time_t       t1;
    gate_state_t s1;
    time_t       t2;
    gate_state_t s2;
  } view_t;

  // the engine's copy adds the list position of the entry that starts at t2
  typedef struct packed {
    time_t       base;
    logic        run;
    pool_t       index;
    time_t       cycle_start;
    logic [31:0] interval;
    view_t       view;
  } record_t;

  localparam int unsigned VIEW_W = $bits(view_t);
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

  function automatic gate_state_t state_at(input view_t view, input time_t at);
    if (at < view.t1) begin
      return view.s0;
    end else if (at < view.t2) begin
      return view.s1;
    end
    return view.s2;
  endfunction

  function automatic logic [31:0] remainder_step(input logic [31:0] rem, input logic bit_in,
                                                 input logic [31:0] divisor);
    rem_t shifted;
    shifted = {rem, bit_in};
    return (shifted >= rem_t'(divisor)) ? 32'(shifted - rem_t'(divisor)) : shifted[31:0];
  endfunction

  // parameter banks
  logic gate_rd_en;
  logic gate_rd_bank;
  logic [GATE_ENTRY_W-1:0] gate_rdata;
  logic gate_rsp_valid;
  tbl_rsp_t gate_rsp;
  logic gate_sync_done;
  logic gate_init_done;
  logic gate_starve;
  logic list_rd_en;
  logic list_rd_bank;
  pool_t list_rd_addr;
  logic [LIST_ENTRY_W-1:0] list_rdata;
  logic list_rsp_valid;
  tbl_rsp_t list_rsp;
  logic list_sync_done;
  logic list_init_done;
  logic list_starve;

  state_e state_q;
  gate_t gate_q;
  gate_entry_t gate_entry;
  gate_list_entry_t list_entry;

  assign gate_entry = gate_entry_t'(gate_rdata);
  assign list_entry = gate_list_entry_t'(list_rdata);

  ct_lkp_bank_table #(
      .DEPTH     (NUM_GATES),
      .WIDTH     (GATE_ENTRY_W),
      .INIT_INDEX(0),
      .INIT_VALUE('0)
  ) u_gate_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ver_i      (ver_i),
      .rd_en_i    (gate_rd_en),
      .rd_bank_i  (gate_rd_bank),
      .rd_addr_i  (gate_q),
      .rd_data_o  (gate_rdata),
      .cmd_valid_i(gate_cmd_valid_i),
      .cmd_i      (cmd_i),
      .rsp_valid_o(gate_rsp_valid),
      .rsp_o      (gate_rsp),
      .sync_req_i (sync_req_i),
      .sync_done_o(gate_sync_done),
      .init_done_o(gate_init_done),
      .starve_o   (gate_starve)
  );

  ct_lkp_bank_table #(
      .DEPTH     (GATE_POOL),
      .WIDTH     (LIST_ENTRY_W),
      .INIT_INDEX(0),
      .INIT_VALUE('0)
  ) u_list_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ver_i      (ver_i),
      .rd_en_i    (list_rd_en),
      .rd_bank_i  (list_rd_bank),
      .rd_addr_i  (list_rd_addr),
      .rd_data_o  (list_rdata),
      .cmd_valid_i(list_cmd_valid_i),
      .cmd_i      (cmd_i),
      .rsp_valid_o(list_rsp_valid),
      .rsp_o      (list_rsp),
      .sync_req_i (sync_req_i),
      .sync_done_o(list_sync_done),
      .init_done_o(list_init_done),
      .starve_o   (list_starve)
  );

  assign rsp_valid_o = gate_rsp_valid || list_rsp_valid;
  assign rsp_o = gate_rsp_valid ? gate_rsp : list_rsp;

  // the sync is over when both banks are copied
  logic [1:0] sync_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_seen_q <= '0;
      sync_done_o <= 1'b0;
    end else begin
      sync_done_o <= 1'b0;
      if ((sync_seen_q | {gate_sync_done, list_sync_done}) == 2'b11) begin
        sync_seen_q <= '0;
        sync_done_o <= 1'b1;
      end else begin
        sync_seen_q <= sync_seen_q | {gate_sync_done, list_sync_done};
      end
    end
  end

  // commit tracking: gates written in the staging switch at the effective time, shown through
  // the first state below until the engine has rebuilt their record after the flip
  logic [NUM_GATES-1:0] staged_q;
  logic [NUM_GATES-1:0] switch_q;
  logic [NUM_GATES-1:0] first_ready_q;
  gate_state_t [NUM_GATES-1:0] first_q;
  logic pending_q;
  logic flip_q;
  logic live_q;
  time_t known_q;

  // time steps: a gate that the restart has not reached yet shows its state at the step
  logic [NUM_GATES-1:0] restarted_q;
  logic frozen_q;
  time_t frozen_time_q;
  time_t restart_time_q;
  time_t last_now_q;

  // engine records, and two copies of the query view so that a query never waits for a write
  logic record_en, record_we;
  record_t record_wdata, record_rdata;
  logic [1:0] view_en, view_we;
  gate_t [1:0] view_addr;
  view_t [1:0] view_rdata;
  view_t view_wdata;
  logic view_write;
  logic [NUM_GATES-1:0] where_q;
  logic query_bank;
  logic write_bank;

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

  assign query_bank = where_q[query_gate_i];
  assign write_bank = query_valid_i ? !query_bank : !where_q[gate_q];

  for (genvar bank = 0; bank < 2; bank++) begin : g_view
    always_comb begin
      view_en[bank]   = 1'b0;
      view_we[bank]   = 1'b0;
      view_addr[bank] = query_gate_i;
      if (query_valid_i && (query_bank == bank[0])) begin
        view_en[bank] = 1'b1;
      end else if (view_write && ((state_q == ST_INIT) || (write_bank == bank[0]))) begin
        view_en[bank]   = 1'b1;
        view_we[bank]   = 1'b1;
        view_addr[bank] = gate_q;
      end
    end

    ct_ram_sp #(
        .DEPTH(NUM_GATES),
        .WIDTH(VIEW_W)
    ) u_view (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (view_en[bank]),
        .we_i   (view_we[bank]),
        .addr_i (view_addr[bank]),
        .wdata_i(view_wdata),
        .rdata_o(view_rdata[bank])
    );
  end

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
    prefetch = switch_read_q && !live_read_q && !first_ready_q[gate_q];
    advance = !integrate && (rec_q.view.t2 != NEVER) && (now_i >= due_q);

    applies = switch_read_q && !live_read_q;
    known = pending_q && (known_q <= rec_q.cycle_start);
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
      next_record.view.s0 = state_at(rec_q.view, commit_eff_i - 1'b1);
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
      record_wdata.view.s2 = list_entry.state;
      record_wdata.interval = list_entry.interval;
      view_wdata.s2 = list_entry.state;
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
          if (gate_init_done && list_init_done) begin
            state_q <= ST_READ;
          end
        end

        // the commit flags are sampled with the parameter read, so a visit decides on one view
        // even when a flip or the next arm lands in the middle of it
        ST_READ: begin
          live_read_q <= live_q;
          switch_read_q <= switch_q[gate_q];
          ver_read_q <= ver_i;
          state_q <= ST_PARAMS;
        end

        ST_PARAMS: begin
          rec_q <= record_rdata;
          cur_q <= gate_entry;
          normal_end_q <= record_rdata.cycle_start + time_t'(gate_entry.cycle_time);
          stretch_end_q <= record_rdata.cycle_start + time_t'(gate_entry.cycle_time)
              + time_t'(gate_entry.cycle_ext);
          entry_end_q <= record_rdata.view.t2 + time_t'(record_rdata.interval);
          due_q <= record_rdata.view.t2 + LOOK_BACK_NS;
          last_entry_q <= (record_rdata.index == (gate_entry.count - 1'b1));
          state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          new_q <= gate_entry;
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
          cur_q <= gate_entry;
          step_back_q <= (restart_time_q < record_rdata.base);
          step_distance_q <= (restart_time_q < record_rdata.base) ?
              record_rdata.base - restart_time_q : restart_time_q - record_rdata.base;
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
              s0: state_at(rec_q.view, frozen_time_q),
              t1: restart_time_q,
              s1: state_at(rec_q.view, frozen_time_q),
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
  assign step_skip = !record_rdata.run || switch_q[gate_q];
  assign step_last = (gate_q == gate_t'(NUM_GATES - 1))
                   && ((state_q == ST_STEP_WRITE) || ((state_q == ST_STEP_PARAMS) && step_skip));

  always_comb begin
    if (step_back_q) begin
      restart_boundary = restart_time_q + time_t'(div_rem_q);
    end else if (div_rem_q == '0) begin
      restart_boundary = restart_time_q;
    end else begin
      restart_boundary = restart_time_q + time_t'(cur_q.cycle_time) - time_t'(div_rem_q);
    end
  end

  // commit, step and per-gate flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
      switch_q <= '0;
      first_ready_q <= '0;
      first_q <= '0;
      pending_q <= 1'b0;
      flip_q <= 1'b0;
      live_q <= 1'b0;
      known_q <= '0;
      restarted_q <= '1;
      frozen_q <= 1'b0;
      frozen_time_q <= '0;
      restart_time_q <= '0;
      last_now_q <= '0;
      where_q <= '0;
    end else begin
      pending_q  <= commit_pending_i;
      flip_q     <= flip_i;
      last_now_q <= now_i;

      if (gate_cmd_valid_i && (cmd_i.op == TOP_WRITE) && (32'(cmd_i.index) < NUM_GATES)) begin
        staged_q[cmd_i.index[GATE_W-1:0]] <= 1'b1;
      end

      // the switch set is fixed when the effective time becomes known
      if (commit_pending_i && !pending_q) begin
        switch_q <= staged_q;
        first_ready_q <= '0;
        live_q <= 1'b0;
        known_q <= now_i;
      end
      if (flip_i) begin
        live_q   <= 1'b1;
        staged_q <= '0;
      end
      if (pending_q && !commit_pending_i && !flip_q) begin
        switch_q <= '0;
      end

      if ((state_q == ST_WRITE) && integrate_q) begin
        switch_q[gate_q] <= 1'b0;
      end
      if ((state_q == ST_WRITE) && prefetch_q && !has_list_new) begin
        first_q[gate_q] <= new_q.state;
        first_ready_q[gate_q] <= 1'b1;
      end
      if (first_fetch_q) begin
        first_q[first_gate_q] <= list_entry.state;
        first_ready_q[first_gate_q] <= 1'b1;
      end

      if (view_write && (state_q != ST_INIT)) begin
        where_q[gate_q] <= write_bank;
      end

      if ((state_q == ST_STEP_WRITE) || ((state_q == ST_STEP_PARAMS) && step_skip)) begin
        restarted_q[gate_q] <= 1'b1;
      end
      if (step_last) begin
        frozen_q <= 1'b0;
      end
      if (time_step_i && (state_q != ST_INIT) && (state_q != ST_WAIT)) begin
        restarted_q <= '0;
        frozen_q <= 1'b1;
        if (!frozen_q) begin
          frozen_time_q <= last_now_q;
        end
        restart_time_q <= now_i + RESTART_NS;
      end
    end
  end

  // query: the view is read in the query cycle and the state registered a cycle later
  logic q_valid_q;
  logic q_bank_q;
  time_t q_time_q;
  logic q_switch_q;
  gate_state_t q_first_q;
  gate_state_t q_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q  <= 1'b0;
      q_bank_q   <= 1'b0;
      q_time_q   <= '0;
      q_switch_q <= 1'b0;
      q_first_q  <= '0;
      state_o    <= '0;
    end else begin
      q_valid_q <= query_valid_i;
      if (query_valid_i) begin
        q_bank_q   <= query_bank;
        q_time_q   <= (frozen_q && !restarted_q[query_gate_i]) ? frozen_time_q : query_time_i;
        q_switch_q <= switch_q[query_gate_i] && (query_time_i >= commit_eff_i);
        q_first_q  <= first_q[query_gate_i];
      end
      if (q_valid_q) begin
        state_o <= q_state;
      end
    end
  end

  assign q_state = q_switch_q ? q_first_q : state_at(view_rdata[q_bank_q], q_time_q);

  assign init_done_o = (state_q != ST_INIT) && (state_q != ST_WAIT);

  // the engine has no bubble to ask for, so a table command waits for a cycle it leaves free;
  // the extension is used only through stretch_end_q
  logic unused;
  assign unused = ^{gate_starve, list_starve, cur_q.cycle_ext, new_q.cycle_ext};

  `CT_ASSERT(a_no_query_in_init, query_valid_i |-> init_done_o)
  `CT_ASSERT(a_one_view_write, !(view_we[0] && view_we[1]) || (state_q == ST_INIT))
  `CT_ASSERT(a_view_write_served, (view_write && (state_q != ST_INIT)) |-> (view_we != '0))
  `CT_ASSERT(
      a_first_ready_at_eff,
      (switch_q != '0) && pending_q && (now_i >= commit_eff_i) |-> ((switch_q & ~first_ready_q) == '0))
  `CT_ASSERT(a_one_rsp, !(gate_rsp_valid && list_rsp_valid))
  `CT_ASSERT_KNOWN(a_ctrl_known, {query_valid_i, gate_cmd_valid_i, list_cmd_valid_i, time_step_i})

  // the new lists go live only at a flip
`ifndef SYNTHESIS
  logic flip_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_seen_q <= 1'b0;
    end else if (flip_i) begin
      flip_seen_q <= 1'b1;
    end
  end

  `CT_ASSERT(a_live_after_flip, live_q |-> flip_seen_q)
`endif

endmodule
