`include "ct_assert.svh"

module ct_tx_edit
  import ct_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input logic frame_valid_i,
    // the stream, version, queue and tail fields of the record are not needed to edit
    /* verilator lint_off UNUSEDSIGNAL */
    input deq_rsp_t frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic start_ok_i,
    input logic first_ok_i,

    input  cell_data_t [1:0] stage_i,
    input  logic       [1:0] slot_full_i,
    input  logic             cell_due_i,
    input  logic             read_late_i,
    output logic       [1:0] release_o,
    output logic             sending_o,
    output logic             end_o,

    output logic [BEAT_W-1:0] tdata_o,
    output logic [KEEP_W-1:0] tkeep_o,
    output logic              tlast_o,
    output logic              tvalid_o,
    input  logic              tready_i
);

  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned RING_W = 4;
  localparam int unsigned HDR_BYTES = 32;
  localparam int unsigned HDR_BEATS = HDR_BYTES / BEAT_BYTES;
  localparam int unsigned WINDOW_BYTES = 48;
  localparam int unsigned MAC_BYTES = 6;
  localparam int unsigned TAG_OFFSET = 2 * MAC_BYTES;
  localparam int unsigned TCI_OFFSET = TAG_OFFSET + 2;
  localparam int unsigned INNER_TPID_OFFSET = TAG_OFFSET + VLAN_TAG_BYTES;
  localparam int unsigned RTAG_SEQ_OFFSET = 4;
  localparam int unsigned BEAT_CNT_W = 9;
  localparam int unsigned CELL_SHIFT = 6;
  localparam int unsigned BEAT_SHIFT = 3;
  localparam int unsigned SHIFT_W = 2;
  localparam int unsigned SHIFT_UNIT_BITS = 16;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned TCI_W = 16;

  typedef enum logic [1:0] {
    EDIT_IDLE,
    EDIT_PREP,
    EDIT_SEND
  } edit_state_e;

  typedef enum logic [1:0] {
    VLAN_NONE,
    VLAN_REMOVE,
    VLAN_REWRITE,
    VLAN_INSERT
  } vlan_op_e;

  typedef enum logic [1:0] {
    RTAG_NONE,
    RTAG_REMOVE,
    RTAG_REWRITE,
    RTAG_INSERT
  } rtag_op_e;

  typedef logic [7:0] byte_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;

  edit_state_e state_q;
  vlan_op_e vlan_op_q;
  rtag_op_e rtag_op_q;
  logic inner_q;
  logic slot_q;
  frame_cells_t cells_q;
  frame_cells_t released_q;
  len_t last_byte_q;
  beat_cnt_t beat_q;
  beat_cnt_t last_beat_q;
  logic [KEEP_W-1:0] last_keep_q;
  logic loaded_all_q;
  byte_t [HDR_BYTES-1:0] hdr_q;
  logic [RING_W-1:0] ring_q;
  logic [SHIFT_W-1:0] shift_q;
  len_t addr_q;

  logic out_valid_q;
  logic [BEAT_W-1:0] out_data_q;
  logic [KEEP_W-1:0] out_keep_q;
  logic out_last_q;

  // version, stream, queue fields and the ingress tail are not needed to edit
  /* verilator lint_off UNUSEDSIGNAL */
  frame_info_t info;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_data_t first_cell;
  logic start;
  logic fire;
  logic load_slot;
  logic in_header;
  logic is_last;
  logic avail;
  logic load;
  frame_cells_t cell_needed;
  frame_cells_t arrived;
  len_t last_needed;
  logic [BEAT_W-1:0] body_beat;
  logic [BEAT_W-1:0] next_data;
  logic [KEEP_W-1:0] next_keep;
  logic [1:0] release_mask;
  byte_t [HDR_BYTES-1:0] header;
  logic [OFFSET_W-1:0] body_start;

  assign info = frame_i.info;
  assign first_cell = stage_i[slot_q];

  function automatic byte_t cell_byte(input cell_data_t data, input int unsigned index);
    return data[8*index+:8];
  endfunction

  function automatic logic is_tpid(input byte_t high, input byte_t low);
    return {high, low} == ETH_TPID_CTAG || {high, low} == ETH_TPID_STAG;
  endfunction

  // start once the first cell is staged and the second is staged or in flight. The read
  // latency is fixed, so the second cell lands well before the body needs it.
  assign start = (state_q == EDIT_IDLE) && ready_i && frame_valid_i && start_ok_i
      && slot_full_i[slot_q]
      && (info.cells == frame_cells_t'(1) || slot_full_i == 2'b11 || cell_due_i);

  // frame setup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EDIT_IDLE;
      vlan_op_q <= VLAN_NONE;
      rtag_op_q <= RTAG_NONE;
      inner_q <= 1'b0;
      cells_q <= '0;
      last_byte_q <= '0;
      last_beat_q <= '0;
      last_keep_q <= '0;
    end else begin
      case (state_q)
        EDIT_IDLE: begin
          if (start) begin
            state_q <= EDIT_PREP;
          end
        end
        EDIT_PREP: state_q <= EDIT_SEND;
        default: begin
          if (end_o) begin
            state_q <= EDIT_IDLE;
          end
        end
      endcase

      if (start) begin
        if (info.tagged_in) begin
          vlan_op_q <= info.untag[PORT] ? VLAN_REMOVE : VLAN_REWRITE;
        end else begin
          vlan_op_q <= info.untag[PORT] ? VLAN_NONE : VLAN_INSERT;
        end
        if (info.rtag_in) begin
          rtag_op_q <= info.rtag_out[PORT] ? RTAG_REWRITE : RTAG_REMOVE;
        end else begin
          rtag_op_q <= info.rtag_out[PORT] ? RTAG_INSERT : RTAG_NONE;
        end
        inner_q <= info.tagged_in
            && info.length >= len_t'(INNER_TPID_OFFSET + VLAN_TAG_BYTES)
            && is_tpid(
            cell_byte(first_cell, INNER_TPID_OFFSET), cell_byte(first_cell, INNER_TPID_OFFSET + 1)
        );
        cells_q <= info.cells;
        last_byte_q <= info.length - len_t'(1);
        last_beat_q <= beat_cnt_t'((frame_i.egress_len - len_t'(1)) >> BEAT_SHIFT);
        for (int lane = 0; lane < KEEP_W; lane++) begin
          last_keep_q[lane] <= (frame_i.egress_len[BEAT_SHIFT-1:0] == '0)
              || (lane < int'(frame_i.egress_len[BEAT_SHIFT-1:0]));
        end
      end
    end
  end

  // header of HDR_BYTES output bytes, outer tag edit then R-TAG edit
  always_comb begin
    byte_t [WINDOW_BYTES-1:0] vlan_edited;
    logic [TCI_W-1:0] tci;
    byte_t [RTAG_BYTES-1:0] rtag;
    int unsigned rtag_at;

    tci  = {info.pcp, info.dei, info.vid};
    rtag = {info.seq[7:0], info.seq[15:8], 8'h00, 8'h00, ETH_TYPE_RTAG[7:0], ETH_TYPE_RTAG[15:8]};

    for (int unsigned j = 0; j < WINDOW_BYTES; j++) begin
      if (j < MAC_BYTES) begin
        vlan_edited[j] = info.rewrite_da ? info.rw_da[$bits(mac_t)-1-8*j-:8] :
            cell_byte(first_cell, j);
      end else if (j < TAG_OFFSET) begin
        vlan_edited[j] = cell_byte(first_cell, j);
      end else begin
        case (vlan_op_q)
          VLAN_REMOVE: vlan_edited[j] = cell_byte(first_cell, j + VLAN_TAG_BYTES);
          VLAN_REWRITE: begin
            if (j == TCI_OFFSET) begin
              vlan_edited[j] = tci[15:8];
            end else if (j == TCI_OFFSET + 1) begin
              vlan_edited[j] = tci[7:0];
            end else begin
              vlan_edited[j] = cell_byte(first_cell, j);
            end
          end
          VLAN_INSERT: begin
            if (j == TAG_OFFSET) begin
              vlan_edited[j] = ETH_TPID_CTAG[15:8];
            end else if (j == TAG_OFFSET + 1) begin
              vlan_edited[j] = ETH_TPID_CTAG[7:0];
            end else if (j == TCI_OFFSET) begin
              vlan_edited[j] = tci[15:8];
            end else if (j == TCI_OFFSET + 1) begin
              vlan_edited[j] = tci[7:0];
            end else begin
              vlan_edited[j] = cell_byte(first_cell, j - VLAN_TAG_BYTES);
            end
          end
          default: vlan_edited[j] = cell_byte(first_cell, j);
        endcase
      end
    end

    rtag_at = TAG_OFFSET;
    if (vlan_op_q == VLAN_REWRITE || vlan_op_q == VLAN_INSERT) begin
      rtag_at = rtag_at + VLAN_TAG_BYTES;
    end
    if (inner_q) begin
      rtag_at = rtag_at + VLAN_TAG_BYTES;
    end

    for (int unsigned j = 0; j < HDR_BYTES; j++) begin
      header[j] = vlan_edited[j];
      if (j >= rtag_at) begin
        case (rtag_op_q)
          RTAG_REMOVE: header[j] = vlan_edited[j+RTAG_BYTES];
          RTAG_REWRITE: begin
            if (j == rtag_at + RTAG_SEQ_OFFSET) begin
              header[j] = info.seq[15:8];
            end else if (j == rtag_at + RTAG_SEQ_OFFSET + 1) begin
              header[j] = info.seq[7:0];
            end
          end
          RTAG_INSERT: begin
            if (j < rtag_at + RTAG_BYTES) begin
              header[j] = rtag[j-rtag_at];
            end else if (j >= RTAG_BYTES) begin
              header[j] = vlan_edited[j-RTAG_BYTES];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // the body continues the input at a fixed byte offset after the header
  always_comb begin
    logic [OFFSET_W-1:0] growth;
    growth = '0;
    case (vlan_op_q)
      VLAN_INSERT: growth = growth + OFFSET_W'(VLAN_TAG_BYTES);
      VLAN_REMOVE: growth = growth - OFFSET_W'(VLAN_TAG_BYTES);
      default: ;
    endcase
    case (rtag_op_q)
      RTAG_INSERT: growth = growth + OFFSET_W'(RTAG_BYTES);
      RTAG_REMOVE: growth = growth - OFFSET_W'(RTAG_BYTES);
      default: ;
    endcase
    body_start = OFFSET_W'(HDR_BYTES) - growth;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q   <= '0;
      ring_q  <= '0;
      shift_q <= '0;
      addr_q  <= '0;
    end else if (state_q == EDIT_PREP) begin
      hdr_q   <= header;
      ring_q  <= {slot_q, BEAT_SHIFT'(0)} + RING_W'(body_start >> BEAT_SHIFT);
      shift_q <= body_start[BEAT_SHIFT-1:1];
      addr_q  <= len_t'(body_start);
    end else if (load && !in_header) begin
      ring_q <= ring_q + RING_W'(1);
      addr_q <= addr_q + len_t'(BEAT_BYTES);
    end
  end

  // body beat from two adjacent staged beats
  always_comb begin
    logic [  RING_W-1:0] ring_next;
    logic [2*BEAT_W-1:0] window;
    ring_next = ring_q + RING_W'(1);
    window = {
      stage_i[ring_next[RING_W-1]][BEAT_W*ring_next[RING_W-2:0]+:BEAT_W],
      stage_i[ring_q[RING_W-1]][BEAT_W*ring_q[RING_W-2:0]+:BEAT_W]
    };
    body_beat = BEAT_W'(window >> (SHIFT_UNIT_BITS * shift_q));
  end

  // a body beat waits until the cell of its last byte is staged
  assign in_header = beat_q < beat_cnt_t'(HDR_BEATS);
  assign is_last = beat_q == last_beat_q;
  assign last_needed = ((addr_q + len_t'(BEAT_BYTES - 1)) < last_byte_q)
      ? addr_q + len_t'(BEAT_BYTES - 1) : last_byte_q;
  assign cell_needed = frame_cells_t'(last_needed >> CELL_SHIFT);
  assign arrived = released_q + frame_cells_t'(slot_full_i[0]) + frame_cells_t'(slot_full_i[1]);
  assign avail = in_header || (cell_needed < arrived);

  assign fire = tvalid_o && tready_i;
  assign load_slot = !out_valid_q || fire;
  // the first beat also waits for its gate and guard band
  assign load = (state_q == EDIT_SEND) && !loaded_all_q && load_slot && avail
      && (beat_q != '0 || first_ok_i);

  assign next_keep = is_last ? last_keep_q : '1;
  always_comb begin
    logic [BEAT_W-1:0] raw;
    raw = in_header ? hdr_q[BEAT_BYTES*beat_q[1:0]+:BEAT_BYTES] : body_beat;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      next_data[8*lane+:8] = next_keep[lane] ? raw[8*lane+:8] : 8'h00;
    end
  end

  // a slot is released once no later beat reads it, the rest go with the last beat
  always_comb begin
    release_mask = '0;
    if (load && is_last) begin
      if (cells_q - released_q == frame_cells_t'(NUM_SLOTS)) begin
        release_mask = '1;
      end else begin
        release_mask[slot_q] = 1'b1;
      end
    end else if (load && !in_header && ring_q[RING_W-2:0] == '1) begin
      release_mask[ring_q[RING_W-1]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
      released_q <= '0;
      beat_q <= '0;
      loaded_all_q <= 1'b0;
    end else begin
      if (release_mask != '1) begin
        slot_q <= slot_q ^ (release_mask != '0);
      end
      if (start) begin
        released_q <= '0;
        beat_q <= '0;
        loaded_all_q <= 1'b0;
      end else if (load) begin
        released_q <= released_q + frame_cells_t'(release_mask[0]) + frame_cells_t'(release_mask[1]);
        beat_q <= beat_q + beat_cnt_t'(1);
        loaded_all_q <= is_last;
      end
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_data_q  <= '0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
    end else if (load_slot) begin
      out_valid_q <= load;
      if (load) begin
        out_data_q <= next_data;
        out_keep_q <= next_keep;
        out_last_q <= is_last;
      end
    end
  end

  assign tvalid_o = out_valid_q && ready_i;
  assign tdata_o = out_data_q;
  assign tkeep_o = out_keep_q;
  assign tlast_o = out_last_q;
  assign end_o = fire && out_last_q;
  assign release_o = release_mask;
  assign sending_o = state_q == EDIT_SEND;

  `CT_ASSERT_HOLD(a_axi_hold, tvalid_o, tready_i, {tdata_o, tkeep_o, tlast_o})
  `CT_ASSERT_KNOWN(a_tvalid_known, tvalid_o)
  // A MAC that pulls faster than the line rate can reach a cell whose read waited longer than
  // the context allows for, and the gap that follows is legal.
  `CT_ASSERT(
      a_no_underrun,
      (state_q == EDIT_SEND && beat_q != '0 && !loaded_all_q && load_slot && !read_late_i) |-> avail)
  `CT_ASSERT(
      a_keep_contiguous,
      tvalid_o |-> ((tkeep_o & (tkeep_o + KEEP_W'(1))) == '0 && tkeep_o != '0 && (tlast_o || tkeep_o == '1)))
  `CT_ASSERT(a_release_staged, (release_o & ~slot_full_i) == '0)
  `CT_ASSERT(a_release_in_order, (release_o != '0 && release_o != '1) |-> release_o[slot_q])
  `CT_ASSERT(
      a_release_count,
      (load && is_last) |-> (cells_q - released_q inside {frame_cells_t'(1), frame_cells_t'(NUM_SLOTS)}))
  `CT_ASSERT(a_frame_held, (state_q != EDIT_IDLE) |-> frame_valid_i)
  `CT_ASSERT(a_body_reads_oldest_slot, (load && !in_header) |-> (ring_q[RING_W-1] == slot_q))

endmodule
