`include "ct_assert.svh"

module ct_tbl_route
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     req_valid_i,
    input  tbl_req_t req_i,
    output logic     req_ready_o,
    output logic     rsp_valid_o,
    output tbl_rsp_t rsp_o,
    input  logic     sync_req_i,
    output logic     sync_done_o,

    output logic     [NUM_TBL_TGT-1:0] tgt_req_valid_o,
    input  logic     [NUM_TBL_TGT-1:0] tgt_req_ready_i,
    input  logic     [NUM_TBL_TGT-1:0] tgt_rsp_valid_i,
    input  tbl_rsp_t [NUM_TBL_TGT-1:0] tgt_rsp_i,
    input  logic     [NUM_TBL_TGT-1:0] tgt_sync_done_i,

    // every completed command with its response, for units that track staged writes
    output logic     done_valid_o,
    output tbl_req_t done_req_o,
    output tbl_rsp_t done_rsp_o
);

  tbl_tgt_e target;
  logic accept;
  logic busy_q;
  tbl_req_t cmd_q;
  logic [NUM_TBL_TGT-1:0] sync_seen_q;

  assign target = tbl_target(req_i.tbl);
  assign req_ready_o = !busy_q && tgt_req_ready_i[target];
  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    tgt_req_valid_o = '0;
    tgt_req_valid_o[target] = req_valid_i && !busy_q;
  end

  // one command outstanding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
    end else if (rsp_valid_o) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q <= req_i;
    end
  end

  always_comb begin
    rsp_valid_o = |tgt_rsp_valid_i;
    rsp_o = '0;
    for (int unsigned tgt = 0; tgt < NUM_TBL_TGT; tgt++) begin
      if (tgt_rsp_valid_i[tgt]) begin
        rsp_o = tgt_rsp_i[tgt];
      end
    end
  end

  assign done_valid_o = rsp_valid_o;
  assign done_req_o   = cmd_q;
  assign done_rsp_o   = rsp_o;

  // the sync ends when every target has finished its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_seen_q <= '0;
      sync_done_o <= 1'b0;
    end else begin
      sync_done_o <= 1'b0;
      if (sync_req_i) begin
        sync_seen_q <= '0;
      end else if ((sync_seen_q | tgt_sync_done_i) == '1) begin
        sync_seen_q <= '0;
        sync_done_o <= 1'b1;
      end else begin
        sync_seen_q <= sync_seen_q | tgt_sync_done_i;
      end
    end
  end

  `CT_ASSERT(a_one_rsp, $onehot0(tgt_rsp_valid_i))
  `CT_ASSERT(a_rsp_expected, rsp_valid_o |-> busy_q)
  `CT_ASSERT(a_one_req, $onehot0(tgt_req_valid_o))
  `CT_ASSERT_KNOWN(a_req_known, req_valid_i)

endmodule
