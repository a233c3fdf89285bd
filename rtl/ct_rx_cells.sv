`include "ct_assert.svh"

module ct_rx_cells
  import ct_pkg::*;
#(
    parameter int unsigned INDEX_W = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       beat_valid_i,
    input  logic         [ BEAT_W-1:0] beat_data_i,
    input  logic         [ KEEP_W-1:0] beat_keep_i,
    input  logic                       beat_last_i,
    input  logic                       beat_ver_i,
    input  len_t                       limit_i,
    input  logic                       admit_ok_i,
    input  logic                       alloc_valid_i,
    input  cell_t                      alloc_cell_i,
    output logic                       alloc_pop_o,
    output logic                       cell_wr_valid_o,
    output cell_wr_t                   cell_wr_o,
    input  logic                       cell_wr_ready_i,
    output logic                       fragment_beat_o,
    output logic                       frame_beat_o,
    output logic                       sof_o,
    output logic                       eof_o,
    output logic                       admit_o,
    output logic                       frame_ver_o,
    output logic         [INDEX_W-1:0] index_o,
    output len_t                       len_o,
    output logic                       over_o,
    output logic                       nobuf_o,
    output logic                       start_o,
    output frame_cells_t               cells_o,
    output cell_t                      pre_o,
    output cell_t                      head_o,
    output cell_t                      tail_o,
    output logic                       last_cell_done_o,
    output logic                       prev_done_o
);

  localparam int unsigned LANE_W = $clog2(BEATS_PER_CELL);
  localparam int unsigned SUM_W = LEN_W + 1;
  localparam int unsigned STAGING = 2;
  localparam int unsigned KEEP_CNT_W = $clog2(KEEP_W + 1);

  typedef enum logic [1:0] {
    STG_EMPTY,
    STG_FILL,
    STG_QUEUED
  } stg_state_e;

  // frame tracking
  logic sync_q;
  logic busy_q;
  len_t len_q;
  logic [LANE_W-1:0] lane_q;
  logic [INDEX_W-1:0] index_q;
  len_t limit_q;
  logic admit_q;
  logic store_q;
  logic nobuf_q;
  logic over_q;
  logic frame_ver_q;
  cell_t head_q;
  cell_t tail_q;
  frame_cells_t cells_q;
  cell_t pre_q;
  logic pre_valid_q;

  logic fragment_beat;
  logic frame_beat;
  logic sof;
  logic eof;
  logic [KEEP_CNT_W-1:0] beat_count;
  logic has_bytes;
  logic [SUM_W-1:0] len_sum;
  len_t len_next;
  len_t limit;
  logic over_now;
  logic over;
  logic admit;
  logic frame_ver;
  logic store_pre;
  logic store_beat;
  logic new_cell;
  logic cell_ok;
  logic start;
  logic nobuf_now;
  logic refill;

  stg_state_e [STAGING-1:0] stg_q;
  logic fill_q;
  logic wr_q;
  logic prev_waiting;
  logic fill_open;

  always_comb begin
    beat_count = '0;
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      beat_count = beat_count + KEEP_CNT_W'(beat_keep_i[lane]);
    end
  end

  assign fragment_beat = beat_valid_i && sync_q;
  assign frame_beat = beat_valid_i && !sync_q;
  assign sof = frame_beat && !busy_q;
  assign eof = beat_valid_i && beat_last_i;
  assign has_bytes = beat_keep_i[0];
  assign len_sum = {1'b0, len_q} + SUM_W'(beat_count);
  assign len_next = len_sum[LEN_W] ? '1 : len_sum[LEN_W-1:0];
  assign limit = sof ? limit_i : limit_q;
  assign over_now = frame_beat && (len_sum > SUM_W'(limit));
  assign over = over_q || over_now;
  assign admit = sof ? admit_ok_i : admit_q;
  assign frame_ver = sof ? beat_ver_i : frame_ver_q;
  assign store_pre = sof ? admit_ok_i : store_q;
  assign store_beat = frame_beat && store_pre && !over_now && has_bytes;
  assign new_cell = store_beat && (lane_q == '0);
  assign cell_ok = pre_valid_q && alloc_valid_i && (stg_q[fill_q] == STG_EMPTY);
  assign start = new_cell && cell_ok;
  assign nobuf_now = new_cell && !cell_ok;
  assign refill = !pre_valid_q && alloc_valid_i;
  assign alloc_pop_o = start || refill;

  assign fill_open = (stg_q[fill_q] == STG_FILL);

  // staging actions
  logic write_beat;
  logic close;
  logic complete;
  logic complete_last;
  logic prev_end;
  logic prev_mark;
  logic prev_done;

  // A frame that stops on a cell boundary has already queued its last cell. That cell is
  // marked as the last one, or counted at once if its write is already done.
  always_comb begin
    write_beat = store_beat && ((lane_q != '0) || cell_ok);
    close = frame_beat && store_pre && (over_now || nobuf_now || (eof && !has_bytes));
    complete = (write_beat && (eof || (lane_q == LANE_W'(BEATS_PER_CELL - 1)))) ||
        (close && fill_open);
    complete_last = eof || close;
    prev_end = close && !fill_open && (cells_q != '0);
    prev_mark = prev_end && prev_waiting;
    prev_done = prev_end && !prev_waiting;
  end

  // frame state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q      <= 1'b1;
      busy_q      <= 1'b0;
      len_q       <= '0;
      lane_q      <= '0;
      index_q     <= '0;
      limit_q     <= '0;
      admit_q     <= 1'b0;
      store_q     <= 1'b0;
      nobuf_q     <= 1'b0;
      over_q      <= 1'b0;
      frame_ver_q <= 1'b0;
      head_q      <= '0;
      tail_q      <= '0;
      cells_q     <= '0;
      pre_q       <= '0;
      pre_valid_q <= 1'b0;
    end else begin
      if (beat_valid_i) begin
        if (eof) begin
          sync_q  <= 1'b0;
          busy_q  <= 1'b0;
          len_q   <= '0;
          lane_q  <= '0;
          index_q <= '0;
          store_q <= 1'b0;
          nobuf_q <= 1'b0;
          over_q  <= 1'b0;
          cells_q <= '0;
        end else begin
          busy_q <= !sync_q;
          len_q  <= len_next;
          if (has_bytes) begin
            lane_q <= lane_q + 1'b1;
            if (index_q != '1) begin
              index_q <= index_q + 1'b1;
            end
          end
          store_q <= store_pre && !close;
          nobuf_q <= nobuf_q || nobuf_now || (sof && !admit_ok_i);
          over_q  <= over;
          if (start) begin
            cells_q <= cells_q + 1'b1;
          end
        end
      end
      if (sof) begin
        limit_q     <= limit_i;
        admit_q     <= admit_ok_i;
        frame_ver_q <= beat_ver_i;
      end
      if (start) begin
        if (cells_q == '0) begin
          head_q <= pre_q;
        end
        tail_q <= pre_q;
      end
      if (alloc_pop_o) begin
        pre_q       <= alloc_cell_i;
        pre_valid_q <= 1'b1;
      end
    end
  end

  // two cells of staging, written to the buffer in fill order
  cell_t [STAGING-1:0] stg_addr_q;
  cell_t [STAGING-1:0] stg_next_q;
  logic [STAGING-1:0] stg_last_q;
  cell_data_t stg_data_q[STAGING];
  logic cell_wr_fire;
  logic last_cell_done;

  assign cell_wr_valid_o = (stg_q[wr_q] == STG_QUEUED);
  assign cell_wr_fire = cell_wr_valid_o && cell_wr_ready_i;
  assign last_cell_done = cell_wr_fire && stg_last_q[wr_q];
  assign prev_waiting = (stg_q[!fill_q] == STG_QUEUED) && !(cell_wr_fire && (wr_q == !fill_q));

  always_comb begin
    cell_wr_o.addr = stg_addr_q[wr_q];
    cell_wr_o.next = stg_next_q[wr_q];
    cell_wr_o.data = stg_data_q[wr_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_q      <= {STAGING{STG_EMPTY}};
      stg_addr_q <= '0;
      stg_next_q <= '0;
      stg_last_q <= '0;
      fill_q     <= 1'b0;
      wr_q       <= 1'b0;
    end else begin
      if (cell_wr_fire) begin
        stg_q[wr_q] <= STG_EMPTY;
        wr_q        <= !wr_q;
      end
      if (prev_mark) begin
        stg_last_q[!fill_q] <= 1'b1;
      end
      if (start) begin
        stg_q[fill_q]      <= STG_FILL;
        stg_addr_q[fill_q] <= pre_q;
        stg_next_q[fill_q] <= alloc_cell_i;
      end
      if (complete) begin
        stg_q[fill_q]      <= STG_QUEUED;
        stg_last_q[fill_q] <= complete_last;
        fill_q             <= !fill_q;
      end
    end
  end

  // bytes past the frame end stay zero
  always_ff @(posedge clk_i) begin
    if (write_beat) begin
      for (int unsigned lane = 0; lane < BEATS_PER_CELL; lane++) begin
        if (lane_q == LANE_W'(lane)) begin
          stg_data_q[fill_q][lane*BEAT_W+:BEAT_W] <= beat_data_i;
        end else if (lane_q == '0) begin
          stg_data_q[fill_q][lane*BEAT_W+:BEAT_W] <= '0;
        end
      end
    end
  end

  // frame view for the parser and the frame end
  assign fragment_beat_o  = fragment_beat;
  assign frame_beat_o     = frame_beat;
  assign sof_o            = sof;
  assign eof_o            = eof;
  assign admit_o          = admit;
  assign frame_ver_o      = frame_ver;
  assign index_o          = index_q;
  assign len_o            = len_next;
  assign over_o           = over;
  assign nobuf_o          = nobuf_q || nobuf_now;
  assign start_o          = start;
  assign cells_o          = cells_q;
  assign pre_o            = pre_q;
  assign head_o           = head_q;
  assign tail_o           = tail_q;
  assign last_cell_done_o = last_cell_done;
  assign prev_done_o      = prev_done;

  `CT_ASSERT_HOLD(a_cell_wr_hold, cell_wr_valid_o, cell_wr_ready_i, cell_wr_o)
  `CT_ASSERT(a_staging_order, (stg_q[wr_q] == STG_EMPTY) |-> (stg_q[!wr_q] != STG_QUEUED))
  `CT_ASSERT(a_one_filling, !((stg_q[0] == STG_FILL) && (stg_q[1] == STG_FILL)))
  `CT_ASSERT(a_one_credit, !(last_cell_done && prev_done))
  `CT_ASSERT(a_pop_needs_cell, alloc_pop_o |-> alloc_valid_i)
  `CT_ASSERT(a_cells_bound, cells_q <= frame_cells_t'(MAX_FRAME_CELLS))
  `CT_COVER(c_staging_full, new_cell && pre_valid_q && alloc_valid_i && !cell_ok)
  `CT_COVER(c_no_cell, new_cell && !(pre_valid_q && alloc_valid_i))
  `CT_COVER(c_cut, frame_beat && store_pre && over_now && !eof)
  `CT_COVER(c_last_marked, prev_mark)
  `CT_COVER(c_last_counted, prev_done)
  `CT_COVER(c_two_queued, (stg_q[0] == STG_QUEUED) && (stg_q[1] == STG_QUEUED))

endmodule
