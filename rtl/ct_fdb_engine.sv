`include "ct_assert.svh"

module ct_fdb_engine
  import ct_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     ver_i,
    input  logic                                     age_en_i,
    input  logic                                     period_end_i,
    input  logic                                     learn_pend_i,
    input  fdb_key_t                                 learn_key_i,
    input  port_t                                    learn_port_i,
    output logic                                     learn_pop_o,
    output port_mask_t                               learn_fail_o,
    input  logic                                     cmd_valid_i,
    input  tbl_req_t                                 cmd_i,
    output logic                                     rsp_valid_o,
    output tbl_rsp_t                                 rsp_o,
    input  logic                                     sync_req_i,
    output logic                                     sync_done_o,
    output logic                                     init_done_o,
    output logic                                     starve_o,
    output fdb_key_t                                 hash_key_o,
    input  logic       [FDB_WAYS-1:0][FDB_ROW_W-1:0] hash_row_i,
    input  logic                                     gnt_i,
    input  fdb_row_t   [FDB_WAYS-1:0]                rd_row_i,
    output logic                                     read_o,
    output logic                                     write_o,
    output logic       [FDB_WAYS-1:0]                write_mask_o,
    output logic       [FDB_WAYS-1:0][FDB_ROW_W-1:0] row_o,
    output fdb_row_t   [FDB_WAYS-1:0]                wdata_o
);

  typedef enum logic [3:0] {
    ST_INIT,
    ST_IDLE,
    ST_HASH,
    ST_READ,
    ST_EVAL,
    ST_WRITE,
    ST_MOVE_HASH,
    ST_MOVE_READ,
    ST_MOVE_EVAL,
    ST_COPY_READ,
    ST_COPY_EVAL
  } state_e;

  typedef enum logic [1:0] {
    OP_LEARN,
    OP_CMD,
    OP_SWEEP
  } op_e;

  typedef enum logic [1:0] {
    SWEEP_SYNC,
    SWEEP_AGE,
    SWEEP_FLUSH
  } sweep_e;

  localparam int unsigned ENTRY_W = $bits(fdb_entry_t);
  localparam int unsigned WAY_W = $clog2(FDB_WAYS);
  localparam int unsigned STARVE_CYCLES = 8;
  localparam int unsigned WAIT_W = $clog2(STARVE_CYCLES + 1);
  // A waiting sweep takes the engine once learning has used this many cycles since the
  // sweep's last row. That is three plain learns, so learning keeps up with the worst-case
  // frame rate, and a single relocating learn is enough.
  localparam int unsigned SWEEP_SHARE = 9;
  localparam int unsigned SHARE_W = $clog2(SWEEP_SHARE + 1);

  typedef logic [FDB_ROW_W-1:0] row_addr_t;

  function automatic port_mask_t port_bit(input port_t port);
    return port_mask_t'(1) << port;
  endfunction

  fdb_row_t [FDB_WAYS-1:0] rd_row;

  // engine
  state_e state_q, state_d;
  op_e op_q, op_d;
  fdb_key_t op_key_q, op_key_d;
  port_t op_port_q, op_port_d;
  row_addr_t [FDB_WAYS-1:0] op_row_q, op_row_d;
  logic [FDB_WAYS-1:0] wr_mask_q, wr_mask_d;
  fdb_row_t [FDB_WAYS-1:0] wr_row_q, wr_row_d;
  logic admin_q, admin_d;
  // the table id was decoded by the dispatcher
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_req_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_pend_q, cmd_pend_d;
  tbl_rsp_t rsp_hold_q, rsp_hold_d;
  logic rsp_valid_d;
  logic sweep_active_q, sweep_active_d;
  sweep_e sweep_q, sweep_d;
  row_addr_t sweep_row_q, sweep_row_d;
  logic oper_q, oper_d;
  port_mask_t flush_mask_q, flush_mask_d;
  logic sync_pend_q, sync_pend_d;
  logic age_pend_q, age_pend_d;
  logic [SHARE_W-1:0] share_q, share_d;
  logic share_due;
  logic sweep_wait;
  logic init_done_q, init_done_d;
  logic sync_done_d;
  logic [WAIT_W-1:0] wait_q, wait_d;

  // row evaluation and relocation walk
  logic [FDB_WAYS-1:0] eval_mask;
  fdb_row_t [FDB_WAYS-1:0] eval_row;
  tbl_rsp_t eval_rsp;
  port_mask_t eval_fail;
  logic start_move;
  logic move_found;
  logic move_extend;
  fdb_key_t move_key;
  logic [WAY_W-1:0] head_way;
  row_addr_t head_row;
  logic [WAY_W-1:0] dest_way;
  row_addr_t dest_row;
  fdb_row_t place_row;
  logic copying;
  logic path_pending;
  // insert makes every entry static, so the command's is_static bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  fdb_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */

  logic bg_read;
  logic bg_write;
  logic bg_gnt;
  logic finish;
  logic read_next;
  row_addr_t sweep_next;
  logic sweep_on;

  // a learn is hashed straight from the queue head, a command or a moving entry a cycle after
  // its key is registered
  always_comb begin
    unique case (state_q)
      ST_HASH: hash_key_o = op_key_q;
      ST_MOVE_HASH: hash_key_o = move_key;
      default: hash_key_o = learn_key_i;
    endcase
  end

  assign rd_row = rd_row_i;
  assign bg_gnt = gnt_i;
  assign sweep_next = sweep_row_q + row_addr_t'(1);
  assign share_due = (share_q == SHARE_W'(SWEEP_SHARE));
  assign sweep_wait = sweep_active_q || sync_pend_q || (age_pend_q && age_en_i);
  assign sweep_on = (op_q == OP_SWEEP) && (sweep_row_q != row_addr_t'(FDB_ROWS - 1))
      && !learn_pend_i && !cmd_pend_q;

  assign entry = fdb_entry_t'(cmd_q.data[ENTRY_W-1:0]);

  ct_fdb_eval u_eval (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ver_i         (ver_i),
      .admin_i       (admin_q),
      .learn_i       (op_q == OP_LEARN),
      .cmd_i         (op_q == OP_CMD),
      .key_i         (op_key_q),
      .port_i        (op_port_q),
      .req_i         (cmd_q),
      .rsp_i         (rsp_hold_q),
      .sweep_active_i(sweep_active_q),
      .sweep_sync_i  (sweep_q == SWEEP_SYNC),
      .sweep_age_i   (sweep_q == SWEEP_AGE),
      .sweep_flush_i (sweep_q == SWEEP_FLUSH),
      .oper_i        (oper_q),
      .flush_mask_i  (flush_mask_q),
      .sweep_row_i   (sweep_row_q),
      .short_i       ((op_q == OP_LEARN) && sweep_wait),
      .rd_row_i      (rd_row),
      .row_i         (op_row_q),
      .eval_i        (state_q == ST_EVAL),
      .move_eval_i   (state_q == ST_MOVE_EVAL),
      .copy_i        (state_q == ST_COPY_EVAL),
      .written_i     ((state_q == ST_WRITE) && bg_gnt),
      .wr_mask_o     (eval_mask),
      .wr_row_o      (eval_row),
      .rsp_o         (eval_rsp),
      .learn_fail_o  (eval_fail),
      .start_o       (start_move),
      .found_o       (move_found),
      .extend_o      (move_extend),
      .move_key_o    (move_key),
      .head_way_o    (head_way),
      .head_row_o    (head_row),
      .dest_way_o    (dest_way),
      .dest_row_o    (dest_row),
      .place_o       (place_row),
      .copying_o     (copying),
      .pending_o     (path_pending)
  );

  // engine: one read-modify-write of the four ways at a time
  always_comb begin
    state_d        = state_q;
    op_d           = op_q;
    op_key_d       = op_key_q;
    op_port_d      = op_port_q;
    op_row_d       = op_row_q;
    wr_mask_d      = wr_mask_q;
    wr_row_d       = wr_row_q;
    admin_d        = admin_q;
    cmd_pend_d     = cmd_pend_q || cmd_valid_i;
    rsp_hold_d     = rsp_hold_q;
    rsp_valid_d    = 1'b0;
    sweep_active_d = sweep_active_q;
    sweep_d        = sweep_q;
    sweep_row_d    = sweep_row_q;
    oper_d         = oper_q;
    flush_mask_d   = flush_mask_q;
    sync_pend_d    = sync_pend_q || sync_req_i;
    age_pend_d     = age_pend_q;
    share_d        = share_q;
    init_done_d    = init_done_q;
    sync_done_d    = 1'b0;
    bg_read        = 1'b0;
    bg_write       = 1'b0;
    finish         = 1'b0;
    read_next      = 1'b0;
    learn_fail_o   = '0;
    learn_pop_o    = 1'b0;

    if (period_end_i) begin
      age_pend_d = 1'b1;
    end

    unique case (state_q)
      ST_INIT: begin
        bg_write  = 1'b1;
        wr_mask_d = '1;
        wr_row_d  = '0;
        if (bg_gnt) begin
          op_row_d = {FDB_WAYS{op_row_q[0] + row_addr_t'(1)}};
          if (op_row_q[0] == row_addr_t'(FDB_ROWS - 1)) begin
            init_done_d = 1'b1;
            state_d = ST_IDLE;
          end
        end
      end

      ST_IDLE: begin
        admin_d = !ver_i;
        if (cmd_pend_q && (cmd_q.op != TOP_FLUSH)) begin
          cmd_pend_d = 1'b0;
          op_d = OP_CMD;
          op_key_d = '{vid: entry.vid, mac: entry.mac};
          op_row_d = {FDB_WAYS{cmd_q.index[FDB_ROW_W-1:0]}};
          rsp_hold_d = '0;
          rsp_hold_d.index = cmd_q.index;
          unique case (cmd_q.op)
            TOP_READ: begin
              if (32'(cmd_q.index) >= FDB_ENTRIES) begin
                rsp_hold_d.status = TST_BAD_INDEX;
                rsp_valid_d = 1'b1;
              end else begin
                state_d = ST_READ;
              end
            end
            TOP_INSERT, TOP_DELETE, TOP_LOOKUP: state_d = ST_HASH;
            default: begin
              rsp_hold_d.status = TST_BAD_OP;
              rsp_valid_d = 1'b1;
            end
          endcase
        end else if (cmd_pend_q && !sweep_active_q) begin
          cmd_pend_d = 1'b0;
          sweep_active_d = 1'b1;
          sweep_d = SWEEP_FLUSH;
          sweep_row_d = '0;
          flush_mask_d = (entry.ports == '0) ? '1 : entry.ports;
        end else if (sweep_active_q && (share_due || !learn_pend_i)) begin
          share_d = '0;
          op_d = OP_SWEEP;
          op_row_d = {FDB_WAYS{sweep_row_q}};
          state_d = ST_READ;
        end else if (!sweep_active_q && sync_pend_q && (share_due || !learn_pend_i)) begin
          sync_pend_d = 1'b0;
          sweep_active_d = 1'b1;
          sweep_d = SWEEP_SYNC;
          sweep_row_d = '0;
          oper_d = ver_i;
        end else if (!sweep_active_q && age_pend_q && age_en_i
                     && (share_due || !learn_pend_i)) begin
          age_pend_d = 1'b0;
          sweep_active_d = 1'b1;
          sweep_d = SWEEP_AGE;
          sweep_row_d = '0;
        end else if (learn_pend_i) begin
          learn_pop_o = 1'b1;
          op_d = OP_LEARN;
          op_key_d = learn_key_i;
          op_port_d = learn_port_i;
          op_row_d = hash_row_i;
          state_d = ST_READ;
        end
      end

      ST_HASH: begin
        op_row_d = hash_row_i;
        state_d  = ST_READ;
      end

      ST_READ: begin
        bg_read = 1'b1;
        if (bg_gnt) begin
          state_d = ST_EVAL;
        end
      end

      // While nothing else waits, a sweep reads its next row in the evaluate cycle of the
      // current one, so an idle sweep takes a cycle a row. The read is wasted when the current
      // row needs a write, which keeps the decision off the RAM address path.
      ST_EVAL: begin
        if (sweep_on) begin
          read_next = 1'b1;
          bg_read   = 1'b1;
        end
        wr_mask_d    = eval_mask;
        wr_row_d     = eval_row;
        rsp_hold_d   = eval_rsp;
        learn_fail_o = eval_fail;
        if (start_move) begin
          state_d = ST_MOVE_HASH;
        end else if (wr_mask_d == '0) begin
          finish = 1'b1;
        end else begin
          state_d = ST_WRITE;
        end
      end

      // The last copy is written first, so every moved entry is held in its new slot before
      // its old one is overwritten and a lookup finds it at every cycle.
      ST_WRITE: begin
        bg_write = 1'b1;
        if (bg_gnt) begin
          if (!copying) begin
            finish = 1'b1;
          end else if (path_pending) begin
            op_row_d[head_way] = head_row;
            state_d = ST_COPY_READ;
          end else begin
            wr_mask_d = '0;
            wr_mask_d[dest_way] = 1'b1;
            wr_row_d[dest_way] = place_row;
            op_row_d[dest_way] = dest_row;
          end
        end
      end

      // relocation search: the newest entry of the path looks for a free slot of its own
      ST_MOVE_HASH: begin
        op_row_d = hash_row_i;
        state_d  = ST_MOVE_READ;
      end

      ST_MOVE_READ: begin
        bg_read = 1'b1;
        if (bg_gnt) begin
          state_d = ST_MOVE_EVAL;
        end
      end

      ST_MOVE_EVAL: begin
        if (move_found) begin
          op_row_d[head_way] = head_row;
          state_d = ST_COPY_READ;
        end else if (move_extend) begin
          state_d = ST_MOVE_HASH;
        end else begin
          finish = 1'b1;
          if (op_q == OP_CMD) begin
            rsp_hold_d.status = TST_FULL;
            rsp_hold_d.index  = cmd_q.index;
          end else begin
            learn_fail_o = port_bit(op_port_q);
          end
        end
      end

      // relocation moves, newest path entry first
      ST_COPY_READ: begin
        bg_read = 1'b1;
        if (bg_gnt) begin
          state_d = ST_COPY_EVAL;
        end
      end

      ST_COPY_EVAL: begin
        wr_mask_d = '0;
        wr_mask_d[dest_way] = 1'b1;
        wr_row_d[dest_way] = rd_row[head_way];
        op_row_d[dest_way] = dest_row;
        state_d = ST_WRITE;
      end

      default: state_d = ST_IDLE;
    endcase

    if (finish) begin
      state_d = ST_IDLE;
      if (op_q == OP_CMD) begin
        rsp_valid_d = 1'b1;
      end
      // learns follow each other without an idle cycle while no command or sweep is due
      if ((op_q == OP_LEARN) && learn_pend_i && !cmd_pend_q && !(share_due && sweep_wait)) begin
        learn_pop_o = 1'b1;
        op_key_d = learn_key_i;
        op_port_d = learn_port_i;
        op_row_d = hash_row_i;
        state_d = ST_READ;
      end
      if (op_q == OP_SWEEP) begin
        sweep_row_d = sweep_row_q + row_addr_t'(1);
        if (sweep_row_q == row_addr_t'(FDB_ROWS - 1)) begin
          sweep_active_d = 1'b0;
          if (sweep_q == SWEEP_SYNC) begin
            sync_done_d = 1'b1;
          end
          if (sweep_q == SWEEP_FLUSH) begin
            rsp_valid_d = 1'b1;
            rsp_hold_d = '0;
            rsp_hold_d.status = TST_OK;
            rsp_hold_d.index = cmd_q.index;
          end
        end else if (sweep_on) begin
          op_row_d = {FDB_WAYS{sweep_next}};
          state_d  = (read_next && bg_gnt) ? ST_EVAL : ST_READ;
        end
      end
    end

    if ((op_q == OP_LEARN) && (state_q != ST_IDLE) && !share_due) begin
      share_d = share_q + SHARE_W'(1);
    end

    if ((bg_read || bg_write) && !bg_gnt) begin
      wait_d = (wait_q == WAIT_W'(STARVE_CYCLES)) ? wait_q : wait_q + WAIT_W'(1);
    end else begin
      wait_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_INIT;
      op_q           <= OP_SWEEP;
      op_key_q       <= '0;
      op_port_q      <= '0;
      op_row_q       <= '0;
      wr_mask_q      <= '1;
      wr_row_q       <= '0;
      admin_q        <= 1'b1;
      cmd_q          <= '0;
      cmd_pend_q     <= 1'b0;
      rsp_hold_q     <= '0;
      rsp_valid_o    <= 1'b0;
      sweep_active_q <= 1'b0;
      sweep_q        <= SWEEP_SYNC;
      sweep_row_q    <= '0;
      oper_q         <= 1'b0;
      flush_mask_q   <= '0;
      sync_pend_q    <= 1'b0;
      age_pend_q     <= 1'b0;
      share_q        <= '0;
      init_done_q    <= 1'b0;
      sync_done_o    <= 1'b0;
      wait_q         <= '0;
    end else begin
      state_q        <= state_d;
      op_q           <= op_d;
      op_key_q       <= op_key_d;
      op_port_q      <= op_port_d;
      op_row_q       <= op_row_d;
      wr_mask_q      <= wr_mask_d;
      wr_row_q       <= wr_row_d;
      admin_q        <= admin_d;
      cmd_pend_q     <= cmd_pend_d;
      rsp_hold_q     <= rsp_hold_d;
      rsp_valid_o    <= rsp_valid_d;
      sweep_active_q <= sweep_active_d;
      sweep_q        <= sweep_d;
      sweep_row_q    <= sweep_row_d;
      oper_q         <= oper_d;
      flush_mask_q   <= flush_mask_d;
      sync_pend_q    <= sync_pend_d;
      age_pend_q     <= age_pend_d;
      share_q        <= share_d;
      init_done_q    <= init_done_d;
      sync_done_o    <= sync_done_d;
      wait_q         <= wait_d;
      if (cmd_valid_i) begin
        cmd_q <= cmd_i;
      end
    end
  end

  assign rsp_o        = rsp_hold_q;
  assign init_done_o  = init_done_q;
  assign starve_o     = (wait_q == WAIT_W'(STARVE_CYCLES));
  assign read_o       = bg_read;
  assign write_o      = bg_write;
  assign write_mask_o = wr_mask_q;
  assign row_o        = read_next ? {FDB_WAYS{sweep_next}} : op_row_q;
  assign wdata_o      = wr_row_q;

  `CT_ASSERT(a_one_cmd, cmd_valid_i |-> !cmd_pend_q && (state_q == ST_IDLE || op_q != OP_CMD))
  `CT_ASSERT(a_rsp_pulse, rsp_valid_o |=> !rsp_valid_o)

endmodule
