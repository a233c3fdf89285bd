`include "ct_assert.svh"

module ct_tx_ctx
  import ct_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic   clk_i,
    input logic   rst_ni,
    input logic   ready_i,
    input speed_e speed_i,

    input  logic     rsp_valid_i,
    input  deq_rsp_t rsp_i,
    output logic     free_o,

    output logic       rd_valid_o,
    output cell_t      rd_cell_o,
    output logic       rd_urgent_o,
    input  logic       rd_ready_i,
    input  logic       rd_data_valid_i,
    input  cell_data_t rd_data_i,
    input  cell_t      rd_next_i,

    output logic  done_valid_o,
    output done_t done_o,
    input  logic  done_ready_i,

    output logic [BEAT_W-1:0] tdata_o,
    output logic [KEEP_W-1:0] tkeep_o,
    output logic              tlast_o,
    output logic              tvalid_o,
    input  logic              tready_i,
    input  logic              first_ok_i,
    input  logic              discard_i,

    output len_t               head_len_o,
    output logic               frame_end_o,
    output logic               sent_o,
    output logic               dropped_o,
    output len_t               bytes_o,
    output logic [WIRE_NS_W:0] busy_ns_o
);

  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned DEPTH = 2;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned CELL_SHIFT = 6;
  localparam int unsigned SUM_W = LEN_W + 1;
  // cycles from a response until the stream time that counts its frame reaches the scheduler
  localparam int unsigned SETTLE_CYCLES = 5;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  // cycles a head must be in place before the discard check, which arrives through the
  // scheduler's class order and two registers, is taken as its own
  localparam int unsigned HEAD_AGE = 4;
  localparam int unsigned AGE_W = $clog2(HEAD_AGE + 1);

  typedef logic [PTR_W-1:0] ptr_t;

  // frames held: the one being sent (rd_ptr) and the one being read (reader_ptr)
  deq_rsp_t [DEPTH-1:0] entry_q;
  ptr_t wr_ptr_q;
  ptr_t rd_ptr_q;
  ptr_t reader_ptr_q;

  // reader
  logic reader_active_q;
  cell_t reader_cell_q;
  frame_cells_t reader_left_q;
  logic inflight_q;
  logic inflight_last_q;
  ptr_t inflight_ptr_q;
  logic [BUF_RD_LAT-1:0] grant_pipe_q;
  logic cell_due;
  logic read_late;
  logic fetch;
  logic skip;
  logic skip_fill;
  logic cell_taken;

  // cell staging
  cell_data_t [NUM_SLOTS-1:0] stage_q;
  logic [NUM_SLOTS-1:0] slot_full_q;
  logic wr_slot_q;

  // time until the stream is free, for the guard band of the next frame
  len_t sent_q;
  logic started_q;
  logic [SETTLE_W-1:0] settle_q;
  logic [WIRE_NS_W-1:0] rest_q;
  logic [WIRE_NS_W-1:0] queued_q;
  logic [WIRE_NS_W:0] busy_q;
  len_t head_left;

  logic done_valid_q;
  done_t done_q;
  logic frame_end_q;
  logic dropped_q;
  len_t bytes_q;

  // discard of a head that never fits: its beats run through the editor and are not shown
  logic [AGE_W-1:0] head_age_q;
  logic drain_q;
  logic drain_start;
  logic edit_first_ok;
  logic edit_tready;
  logic edit_tvalid;

  ptr_t count;
  deq_rsp_t head;
  cell_t next_head;
  frame_cells_t next_cells;
  logic rd_fire;
  logic [NUM_SLOTS-1:0] release_slots;
  logic sending;
  logic frame_done;
  logic rsp_length_ok;

  function automatic frame_cells_t cells_of(input len_t length);
    return frame_cells_t'((SUM_W'(length) + SUM_W'(CELL_BYTES - 1)) >> CELL_SHIFT);
  endfunction

  assign count = wr_ptr_q - rd_ptr_q;
  assign head = entry_q[rd_ptr_q[0]];
  // an idle reader starts on a response in the cycle it arrives
  assign next_head = (reader_ptr_q == wr_ptr_q) ? rsp_i.head : entry_q[reader_ptr_q[0]].head;
  assign next_cells = (reader_ptr_q == wr_ptr_q) ? cells_of(
      rsp_i.info.length
  ) : entry_q[reader_ptr_q[0]].info.cells;

  // frame queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      // the cell count is taken from the received length
      if (rsp_valid_i) begin
        entry_q[wr_ptr_q[0]] <= rsp_i;
        entry_q[wr_ptr_q[0]].info.cells <= cells_of(rsp_i.info.length);
        wr_ptr_q <= wr_ptr_q + ptr_t'(1);
      end
      if (frame_done) begin
        rd_ptr_q <= rd_ptr_q + ptr_t'(1);
      end
    end
  end

  // A new frame is taken only when every cell of the one in hand is requested, that frame
  // has started or is free to start, and the stream time counts the last response. A frame
  // waiting for its gate would otherwise end later than the stream time says.
  assign free_o = settle_q == '0 && ((count == '0) || (count == ptr_t'(1)
      && reader_ptr_q == wr_ptr_q && (started_q || drain_q || first_ok_i)));

  // One read in flight, because the next address comes back with the data. The cells of a
  // drained head that are not read yet are marked staged without a read, one a cycle, and
  // its completion takes the tail from the frame table entry of its response.
  assign fetch = ready_i && reader_active_q && !inflight_q && !slot_full_q[wr_slot_q];
  assign skip = drain_q && (reader_ptr_q == rd_ptr_q);
  assign skip_fill = fetch && skip;
  assign rd_valid_o = fetch && !skip;
  assign rd_cell_o = reader_cell_q;
  assign rd_urgent_o = rd_valid_o && sending && !drain_q && (reader_ptr_q == rd_ptr_q);
  assign rd_fire = rd_valid_o && rd_ready_i;
  assign cell_taken = rd_fire || skip_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_ptr_q <= '0;
      reader_active_q <= 1'b0;
      reader_cell_q <= '0;
      reader_left_q <= '0;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_ptr_q <= '0;
      grant_pipe_q <= '0;
    end else begin
      grant_pipe_q <= {grant_pipe_q[BUF_RD_LAT-2:0], rd_fire};
      if (!reader_active_q && (reader_ptr_q != wr_ptr_q || rsp_valid_i)) begin
        reader_active_q <= 1'b1;
        reader_cell_q   <= next_head;
        reader_left_q   <= next_cells;
      end else if (cell_taken) begin
        reader_left_q <= reader_left_q - frame_cells_t'(1);
        if (reader_left_q == frame_cells_t'(1)) begin
          reader_active_q <= 1'b0;
          reader_ptr_q <= reader_ptr_q + ptr_t'(1);
        end
      end else if (rd_data_valid_i && !inflight_last_q) begin
        reader_cell_q <= rd_next_i;
      end
      if (rd_fire) begin
        inflight_q <= 1'b1;
        inflight_last_q <= reader_left_q == frame_cells_t'(1);
        inflight_ptr_q <= reader_ptr_q;
      end else if (rd_data_valid_i) begin
        inflight_q <= 1'b0;
      end
    end
  end

  assign cell_due = inflight_q && inflight_ptr_q == rd_ptr_q;

`ifndef SYNTHESIS
  // An urgent read granted within URGENT_WAIT cycles lands before a MAC that takes a beat in
  // every cycle needs it. A read still open READ_DUE cycles after its request waited longer.
  // Only the underrun assertion of the editor reads the age.
  localparam int unsigned URGENT_WAIT = 3;
  localparam int unsigned READ_DUE = URGENT_WAIT + BUF_RD_LAT + 1;
  localparam int unsigned READ_AGE_W = $clog2(READ_DUE + 1);

  logic [READ_AGE_W-1:0] read_age_q;

  // age of the read in hand, from its request to its data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_age_q <= '0;
    end else if (rd_data_valid_i || !(rd_valid_o || inflight_q)) begin
      read_age_q <= '0;
    end else if (read_age_q != READ_AGE_W'(READ_DUE)) begin
      read_age_q <= read_age_q + READ_AGE_W'(1);
    end
  end

  assign read_late = read_age_q == READ_AGE_W'(READ_DUE)
      && ((rd_valid_o && reader_ptr_q == rd_ptr_q) || cell_due);
`else
  assign read_late = 1'b0;
`endif

  // staging slots, filled in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_full_q <= '0;
      wr_slot_q   <= 1'b0;
    end else begin
      slot_full_q <= slot_full_q & ~release_slots;
      if (rd_data_valid_i || skip_fill) begin
        slot_full_q[wr_slot_q] <= 1'b1;
        wr_slot_q <= !wr_slot_q;
      end
    end
  end

  // Cell data is not reset, because a slot is read only after its full flag is set. A slot
  // filled for a drained head keeps its old data, which is never shown.
  always_ff @(posedge clk_i) begin
    if (rd_data_valid_i) begin
      stage_q[wr_slot_q] <= rd_data_i;
    end
  end

  ct_tx_edit #(
      .PORT(PORT)
  ) u_edit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready_i),
      .frame_valid_i(count != '0),
      .frame_i      (head),
      .start_ok_i   (!done_valid_q),
      .first_ok_i   (edit_first_ok),
      .stage_i      (stage_q),
      .slot_full_i  (slot_full_q),
      .cell_due_i   (cell_due),
      .read_late_i  (read_late),
      .release_o    (release_slots),
      .sending_o    (sending),
      .end_o        (frame_done),
      .tdata_o      (tdata_o),
      .tkeep_o      (tkeep_o),
      .tlast_o      (tlast_o),
      .tvalid_o     (edit_tvalid),
      .tready_i     (edit_tready)
  );

  // A drain starts only before the first beat is loaded, and never in a cycle that could
  // load it for real.
  assign drain_start = ready_i && discard_i && !drain_q && count != '0 && head_age_q == AGE_W'(HEAD_AGE)
      && !started_q && !edit_tvalid && !first_ok_i && !frame_done;
  assign edit_first_ok = first_ok_i || drain_q;
  // A drained frame is taken only while its next beat is staged, because the editor would
  // otherwise run ahead of the cells marked staged.
  assign edit_tready = drain_q ? (slot_full_q == 2'b11 || (reader_ptr_q != rd_ptr_q && !cell_due))
      : tready_i;
  assign tvalid_o = edit_tvalid && !drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_age_q <= '0;
      drain_q <= 1'b0;
    end else begin
      if (count == '0 || frame_done) begin
        head_age_q <= '0;
      end else if (head_age_q != AGE_W'(HEAD_AGE)) begin
        head_age_q <= head_age_q + AGE_W'(1);
      end
      if (frame_done) begin
        drain_q <= 1'b0;
      end else if (drain_start) begin
        drain_q <= 1'b1;
      end
    end
  end

  // completion to the queue manager and the statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
      frame_end_q <= 1'b0;
      dropped_q <= 1'b0;
      bytes_q <= '0;
    end else begin
      if (frame_done) begin
        done_valid_q <= 1'b1;
        done_q.head  <= head.head;
        done_q.tail  <= head.info.tail;
        done_q.cells <= head.info.cells;
      end else if (done_ready_i) begin
        done_valid_q <= 1'b0;
      end
      frame_end_q <= frame_done;
      dropped_q <= frame_done && drain_q;
      bytes_q <= (frame_done && !drain_q) ? head.egress_len : '0;
    end
  end

  // stream time: the rest of the head frame, then the whole frame behind it
  assign head_left = (head.egress_len > sent_q) ? head.egress_len - sent_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q    <= '0;
      started_q <= 1'b0;
      settle_q  <= '0;
      rest_q    <= '0;
      queued_q  <= '0;
      busy_q    <= '0;
    end else begin
      if (frame_done) begin
        sent_q    <= '0;
        started_q <= 1'b0;
      end else if (tvalid_o) begin
        started_q <= 1'b1;
        if (tready_i) begin
          sent_q <= sent_q + len_t'(BEAT_BYTES);
        end
      end
      if (rsp_valid_i) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
      // a head that has not started yet can still wait up to the egress lead for its cells
      if (count == '0) begin
        rest_q <= '0;
      end else if (started_q) begin
        rest_q <= wire_ns_unpadded(head_left, speed_i);
      end else begin
        rest_q <= wire_ns(head.egress_len, speed_i) + WIRE_NS_W'(EGRESS_LEAD_NS);
      end
      queued_q <= (count == ptr_t'(DEPTH)) ? wire_ns(
          entry_q[!rd_ptr_q[0]].egress_len, speed_i
      ) : '0;
      busy_q <= (WIRE_NS_W + 1)'(rest_q) + (WIRE_NS_W + 1)'(queued_q);
    end
  end

  assign rsp_length_ok = rsp_i.egress_len == copy_len(rsp_i.info, port_t'(PORT));

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign frame_end_o = frame_end_q;
  assign sent_o = frame_end_q && !dropped_q;
  assign dropped_o = dropped_q;
  assign head_len_o = head.egress_len;
  assign bytes_o = bytes_q;
  assign busy_ns_o = busy_q;

  `CT_ASSERT(a_rsp_space, rsp_valid_i |-> (count < ptr_t'(DEPTH)))
  `CT_ASSERT(a_rsp_length, rsp_valid_i |-> rsp_length_ok)
  `CT_ASSERT(a_rsp_known, rsp_valid_i |-> !$isunknown({rsp_i.head, rsp_i.egress_len}))
  `CT_ASSERT(a_count_range, count <= ptr_t'(DEPTH))
  `CT_ASSERT(a_reader_behind_writer, (reader_ptr_q - rd_ptr_q) <= count)
  `CT_ASSERT(a_grant_needs_request, rd_ready_i |-> rd_valid_o)
  `CT_ASSERT_HOLD(a_rd_hold, rd_valid_o, rd_ready_i, rd_cell_o)
  `CT_ASSERT(a_rd_data_expected, rd_data_valid_i == grant_pipe_q[BUF_RD_LAT-1])
  `CT_ASSERT(a_rd_data_slot_free, rd_data_valid_i |-> !slot_full_q[wr_slot_q])
  `CT_ASSERT_HOLD(a_done_hold, done_valid_o, done_ready_i, done_o)
  `CT_ASSERT(a_done_once, frame_done |-> !done_valid_q)
  `CT_ASSERT(a_done_read, frame_done |-> (reader_ptr_q != rd_ptr_q))
  `CT_ASSERT(a_drain_no_beat, drain_q |-> !tvalid_o)
  `CT_ASSERT(a_drain_before_first_beat, drain_start |-> (!started_q && sent_q == '0))
  `CT_ASSERT(a_drain_ends_once, (drain_q && frame_done) |=> !drain_q)
  `CT_ASSERT(a_drain_no_read, (drain_q && reader_ptr_q == rd_ptr_q) |-> !rd_valid_o)
  `CT_ASSERT(a_fill_one_source, !(rd_data_valid_i && skip_fill))
  `CT_ASSERT(
      a_tail_in_table,
      (rd_fire && reader_left_q == frame_cells_t'(1)) |-> (reader_cell_q == entry_q[reader_ptr_q[0]].info.tail))

endmodule
