`include "ct_assert.svh"

module ct_fdb_eval
  import ct_pkg::*;
#(
    parameter int unsigned WAY_W = $clog2(FDB_WAYS)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      ver_i,
    input  logic                                      admin_i,
    input  logic                                      learn_i,
    input  logic                                      cmd_i,
    input  fdb_key_t                                  key_i,
    input  port_t                                     port_i,
    // the table id was decoded by the dispatcher
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbl_req_t                                  req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tbl_rsp_t                                  rsp_i,
    input  logic                                      sweep_active_i,
    input  logic                                      sweep_sync_i,
    input  logic                                      sweep_age_i,
    input  logic                                      sweep_flush_i,
    input  logic                                      oper_i,
    input  port_mask_t                                flush_mask_i,
    input  logic       [FDB_ROW_W-1:0]                sweep_row_i,
    input  logic                                      short_i,
    input  fdb_row_t   [ FDB_WAYS-1:0]                rd_row_i,
    input  logic       [ FDB_WAYS-1:0][FDB_ROW_W-1:0] row_i,
    input  logic                                      eval_i,
    input  logic                                      move_eval_i,
    input  logic                                      copy_i,
    input  logic                                      written_i,
    output logic       [ FDB_WAYS-1:0]                wr_mask_o,
    output fdb_row_t   [ FDB_WAYS-1:0]                wr_row_o,
    output tbl_rsp_t                                  rsp_o,
    output port_mask_t                                learn_fail_o,
    output logic                                      start_o,
    output logic                                      found_o,
    output logic                                      extend_o,
    output fdb_key_t                                  move_key_o,
    output logic       [    WAY_W-1:0]                head_way_o,
    output logic       [FDB_ROW_W-1:0]                head_row_o,
    output logic       [    WAY_W-1:0]                dest_way_o,
    output logic       [FDB_ROW_W-1:0]                dest_row_o,
    output fdb_row_t                                  place_o,
    output logic                                      copying_o,
    output logic                                      pending_o
);

  localparam int unsigned ENTRY_W = $bits(fdb_entry_t);
  // longest chain of learned entries moved to make room for one new key
  localparam int unsigned MOVE_DEPTH = 32;
  // a learn walks no further while a sweep waits for the engine, which bounds a sweep row
  localparam int unsigned SWEEP_MOVE_DEPTH = 8;
  localparam int unsigned DEPTH_W = $clog2(MOVE_DEPTH + 1);
  localparam logic [15:0] LFSR_SEED = 16'hace1;
  localparam logic [FDB_AGE_W-1:0] AGE_FULL = '1;

  typedef logic [FDB_ROW_W-1:0] row_addr_t;

  function automatic port_mask_t port_bit(input port_t port);
    return port_mask_t'(1) << port;
  endfunction

  // first way of mask at or after start, wrapping
  function automatic logic [WAY_W-1:0] pick_way(input logic [FDB_WAYS-1:0] mask,
                                                input logic [WAY_W-1:0] start);
    logic [WAY_W-1:0] way;
    logic [WAY_W-1:0] pick;
    pick = start;
    for (int step = FDB_WAYS - 1; step >= 0; step--) begin
      way = start + WAY_W'(step);
      if (mask[way]) pick = way;
    end
    return pick;
  endfunction

  function automatic tbl_data_t entry_data(input fdb_row_t row, input logic bank);
    fdb_entry_t entry;
    tbl_data_t  data;
    entry.is_static = row.is_static;
    entry.ports = row.is_static ? row.ports[bank] : (row.valid != '0) ? port_bit(row.port) : '0;
    entry.vid = row.key.vid;
    entry.mac = row.key.mac;
    data = '0;
    data[ENTRY_W-1:0] = entry;
    data[ENTRY_W+:FDB_AGE_W] = row.age;
    data[TBL_DATA_W-1] = row.valid[bank];
    return data;
  endfunction

  fdb_row_t  [FDB_WAYS-1:0] rd_row;
  row_addr_t [FDB_WAYS-1:0] op_row;

  assign rd_row = rd_row_i;
  assign op_row = row_i;

  // relocation: the path is a stack of occupied slots, newest at index 0
  logic [MOVE_DEPTH-1:0][WAY_W-1:0] path_way_q, path_way_d;
  row_addr_t [MOVE_DEPTH-1:0] path_row_q, path_row_d;
  logic [DEPTH_W-1:0] path_len_q, path_len_d;
  logic [WAY_W-1:0] dest_way_q, dest_way_d;
  row_addr_t dest_row_q, dest_row_d;
  fdb_key_t move_key_q, move_key_d;
  port_t move_port_q, move_port_d;
  fdb_row_t place_row_q, place_row_d;
  logic copying_q, copying_d;
  logic [15:0] lfsr_q;
  logic [FDB_WAYS-1:0] in_path;
  logic [FDB_WAYS-1:0] same_side;
  logic [DEPTH_W-1:0] depth_limit;
  logic sweep_bound;

  logic [FDB_WAYS-1:0] match;
  logic [FDB_WAYS-1:0] free;
  logic [FDB_WAYS-1:0] movable;
  logic [FDB_WAYS-1:0] alt_free;
  logic [FDB_WAYS-1:0] alt_move;
  logic [WAY_W-1:0] match_way;
  logic [WAY_W-1:0] free_way;
  logic [WAY_W-1:0] alt_way;
  logic [WAY_W-1:0] move_way;
  logic [WAY_W-1:0] read_way;
  logic start_move;
  fdb_row_t row;

  assign depth_limit = short_i ? DEPTH_W'(SWEEP_MOVE_DEPTH) : DEPTH_W'(MOVE_DEPTH);

  // slots a moving entry may take
  assign sweep_bound = sweep_active_i
      && (sweep_age_i || (sweep_flush_i && flush_mask_i[move_port_q]));

  always_comb begin
    for (int unsigned way = 0; way < FDB_WAYS; way++) begin
      in_path[way] = 1'b0;
      for (int unsigned depth = 0; depth < MOVE_DEPTH; depth++) begin
        if ((DEPTH_W'(depth) < path_len_q) && (path_way_q[depth] == WAY_W'(way))
            && (path_row_q[depth] == op_row[way])) begin
          in_path[way] = 1'b1;
        end
      end
      // An entry the running sweep acts on never crosses the sweep's next row, so the sweep
      // visits it exactly once. The sync leaves learned entries alone.
      same_side[way] = !sweep_bound
          || ((op_row[way] < sweep_row_i) == (path_row_q[0] < sweep_row_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LFSR_SEED;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  // slots of the row just read
  always_comb begin
    match = '0;
    free  = '0;
    for (int unsigned way = 0; way < FDB_WAYS; way++) begin
      match[way] = (rd_row[way].valid != '0) && (rd_row[way].key == key_i);
      free[way] = (rd_row[way].valid == '0);
      movable[way] = !free[way] && !rd_row[way].is_static;
      alt_free[way] = free[way] && (WAY_W'(way) != path_way_q[0]) && same_side[way];
      alt_move[way] = movable[way] && (WAY_W'(way) != path_way_q[0]) && same_side[way]
          && !in_path[way];
    end
    match_way = '0;
    free_way  = '0;
    alt_way   = '0;
    for (int way = FDB_WAYS - 1; way >= 0; way--) begin
      if (match[way]) match_way = WAY_W'(way);
      if (free[way]) free_way = WAY_W'(way);
      if (alt_free[way]) alt_way = WAY_W'(way);
    end
    move_way = pick_way(eval_i ? movable : alt_move, lfsr_q[WAY_W-1:0]);
    read_way = req_i.index[FDB_ROW_W+:WAY_W];
  end

  // new contents of the row just read
  always_comb begin
    // insert makes every entry static, so the command's is_static bit is not read
    /* verilator lint_off UNUSEDSIGNAL */
    fdb_entry_t entry;
    /* verilator lint_on UNUSEDSIGNAL */

    wr_mask_o    = '0;
    wr_row_o     = rd_row;
    rsp_o        = rsp_i;
    learn_fail_o = '0;
    start_move   = 1'b0;
    entry        = fdb_entry_t'(req_i.data[ENTRY_W-1:0]);
    row          = '0;

    if (learn_i) begin
      if (match != '0) begin
        row = rd_row[match_way];
        if (!row.is_static && ((row.port != port_i) || (row.age != AGE_FULL))) begin
          row.port = port_i;
          row.age = AGE_FULL;
          wr_row_o[match_way] = row;
          wr_mask_o[match_way] = 1'b1;
        end
      end else begin
        row.valid = '1;
        row.port  = port_i;
        row.age   = AGE_FULL;
        row.key   = key_i;
        if (free != '0) begin
          wr_row_o[free_way]  = row;
          wr_mask_o[free_way] = 1'b1;
        end else if (movable != '0) begin
          start_move = 1'b1;
        end else begin
          learn_fail_o = port_bit(port_i);
        end
      end
    end else if (cmd_i) begin
      rsp_o.status = TST_OK;
      unique case (req_i.op)
        TOP_READ: begin
          rsp_o.data = entry_data(rd_row[read_way], req_i.view ? ver_i : !ver_i);
        end
        TOP_LOOKUP: begin
          rsp_o.index = TBL_INDEX_W'({match_way, op_row[match_way]});
          rsp_o.data  = entry_data(rd_row[match_way], req_i.view ? ver_i : !ver_i);
          if ((match == '0) || !rd_row[match_way].valid[req_i.view?ver_i : !ver_i]) begin
            rsp_o.status = TST_NOT_FOUND;
            rsp_o.index  = req_i.index;
            rsp_o.data   = '0;
          end
        end
        TOP_DELETE: begin
          row = rd_row[match_way];
          rsp_o.index = TBL_INDEX_W'({match_way, op_row[match_way]});
          if ((match == '0) || (row.is_static && !row.valid[admin_i])) begin
            rsp_o.status = TST_NOT_FOUND;
            rsp_o.index  = req_i.index;
          end else begin
            row.valid[admin_i] = 1'b0;
            if (!row.is_static || (row.valid == '0)) begin
              row = '0;
            end
            wr_row_o[match_way]  = row;
            wr_mask_o[match_way] = 1'b1;
          end
        end
        default: begin
          if (match != '0) begin
            row = rd_row[match_way];
            if (!row.is_static) begin
              row.is_static = 1'b1;
              row.ports[!admin_i] = port_bit(row.port);
            end
            row.valid[admin_i] = 1'b1;
            row.ports[admin_i] = entry.ports;
            wr_row_o[match_way] = row;
            wr_mask_o[match_way] = 1'b1;
            rsp_o.index = TBL_INDEX_W'({match_way, op_row[match_way]});
          end else begin
            row.valid[admin_i] = 1'b1;
            row.is_static = 1'b1;
            row.ports[admin_i] = entry.ports;
            row.key = key_i;
            if (free != '0) begin
              wr_row_o[free_way] = row;
              wr_mask_o[free_way] = 1'b1;
              rsp_o.index = TBL_INDEX_W'({free_way, op_row[free_way]});
            end else if (movable != '0) begin
              start_move  = 1'b1;
              rsp_o.index = TBL_INDEX_W'({move_way, op_row[move_way]});
            end else begin
              rsp_o.status = TST_FULL;
            end
          end
        end
      endcase
    end else begin
      for (int unsigned way = 0; way < FDB_WAYS; way++) begin
        row = rd_row[way];
        if (sweep_sync_i) begin
          row.valid[!oper_i] = row.valid[oper_i];
          row.ports[!oper_i] = row.ports[oper_i];
        end else if (sweep_age_i) begin
          if ((row.valid != '0) && !row.is_static) begin
            if (row.age == '0) begin
              row = '0;
            end else begin
              row.age = row.age - FDB_AGE_W'(1);
            end
          end
        end else begin
          if ((row.valid != '0) && !row.is_static && flush_mask_i[row.port]) begin
            row = '0;
          end
        end
        wr_row_o[way]  = row;
        wr_mask_o[way] = (row != rd_row[way]);
      end
    end
  end

  assign start_o  = start_move;
  assign found_o  = (alt_free != '0);
  assign extend_o = (alt_move != '0) && (path_len_q < depth_limit);

  // relocation walk
  always_comb begin
    path_way_d  = path_way_q;
    path_row_d  = path_row_q;
    path_len_d  = path_len_q;
    dest_way_d  = dest_way_q;
    dest_row_d  = dest_row_q;
    move_key_d  = move_key_q;
    move_port_d = move_port_q;
    place_row_d = place_row_q;
    copying_d   = copying_q;

    if (eval_i && start_move) begin
      place_row_d = row;
      path_way_d  = {path_way_q[MOVE_DEPTH-2:0], move_way};
      path_row_d  = {path_row_q[MOVE_DEPTH-2:0], op_row[move_way]};
      path_len_d  = DEPTH_W'(1);
      move_key_d  = rd_row[move_way].key;
      move_port_d = rd_row[move_way].port;
    end

    if (written_i) begin
      copying_d = 1'b0;
    end

    if (move_eval_i) begin
      if (found_o) begin
        dest_way_d = alt_way;
        dest_row_d = op_row[alt_way];
      end else if (extend_o) begin
        path_way_d  = {path_way_q[MOVE_DEPTH-2:0], move_way};
        path_row_d  = {path_row_q[MOVE_DEPTH-2:0], op_row[move_way]};
        path_len_d  = path_len_q + DEPTH_W'(1);
        move_key_d  = rd_row[move_way].key;
        move_port_d = rd_row[move_way].port;
      end else begin
        path_len_d = '0;
      end
    end

    // relocation moves, newest path entry first
    if (copy_i) begin
      dest_way_d = path_way_q[0];
      dest_row_d = path_row_q[0];
      path_way_d = {WAY_W'(0), path_way_q[MOVE_DEPTH-1:1]};
      path_row_d = {row_addr_t'(0), path_row_q[MOVE_DEPTH-1:1]};
      path_len_d = path_len_q - DEPTH_W'(1);
      copying_d  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_way_q  <= '0;
      path_row_q  <= '0;
      path_len_q  <= '0;
      dest_way_q  <= '0;
      dest_row_q  <= '0;
      move_key_q  <= '0;
      move_port_q <= '0;
      place_row_q <= '0;
      copying_q   <= 1'b0;
    end else begin
      path_way_q  <= path_way_d;
      path_row_q  <= path_row_d;
      path_len_q  <= path_len_d;
      dest_way_q  <= dest_way_d;
      dest_row_q  <= dest_row_d;
      move_key_q  <= move_key_d;
      move_port_q <= move_port_d;
      place_row_q <= place_row_d;
      copying_q   <= copying_d;
    end
  end

  assign move_key_o = move_key_q;
  assign head_way_o = path_way_q[0];
  assign head_row_o = path_row_q[0];
  assign dest_way_o = dest_way_q;
  assign dest_row_o = dest_row_q;
  assign place_o    = place_row_q;
  assign copying_o  = copying_q;
  assign pending_o  = (path_len_q != '0);

  `CT_ASSERT(a_move_learned,
             copy_i |-> !rd_row[path_way_q[0]].is_static && (rd_row[path_way_q[0]].valid == '1))
  `CT_ASSERT(a_path_bound, path_len_q <= DEPTH_W'(MOVE_DEPTH))
  // a chain runs to its end before the sweep takes another row
  `CT_ASSERT(a_sweep_holds, ((path_len_q != '0) || copying_q) |=> $stable(sweep_row_i))
  `CT_ASSERT(
      a_move_same_side,
      copy_i && sweep_active_i && (sweep_age_i || (sweep_flush_i && flush_mask_i[rd_row[path_way_q[0]].port])) |-> ((path_row_q[0] < sweep_row_i) == (dest_row_q < sweep_row_i)))

endmodule
