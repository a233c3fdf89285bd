`include "ct_assert.svh"

// table target of a unit that is not built: every command ends with TST_BAD_OP
module ct_tbl_stub
  import ct_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     req_valid_i,
    // only the index is echoed
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbl_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     req_ready_o,
    output logic     rsp_valid_o,
    output tbl_rsp_t rsp_o,
    input  logic     sync_req_i,
    output logic     sync_done_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
      sync_done_o <= 1'b0;
    end else begin
      rsp_valid_o <= req_valid_i;
      rsp_o <= '{status: TST_BAD_OP, index: req_i.index, data: '0};
      sync_done_o <= sync_req_i;
    end
  end

  assign req_ready_o = !rsp_valid_o;

endmodule
