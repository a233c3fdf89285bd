// tiles one single-port array over the platform's fakeram macros, which have no write mask
module ct_ram_sp_asap7 #(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 512,
    localparam int unsigned AW = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // Arrays of 2048 rows or more are tiled from 2048x39 macros at any width, so the read
  // data passes at most a 2:1 row multiplexer. The access time equals that of the 256-row
  // macros, and a 4096 x 524 array needs 28 macros instead of 48.
  localparam bit DEEP = (DEPTH >= 2048);
  localparam int unsigned MACRO_DEPTH = DEEP ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = DEEP ? 39 : (WIDTH > 128) ? 256 : (WIDTH > 64) ? 128 : 64;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS <= 2) ? 1 : $clog2(ROWS);
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  logic [ROW_W-1:0] row_sel;
  logic [ROW_W-1:0] row_sel_q;
  logic [MACRO_AW-1:0] macro_addr;
  logic [PAD_W-1:0] wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0] row_rdata;

  assign macro_addr = MACRO_AW'(addr_i);
  assign wdata_pad  = PAD_W'(wdata_i);

  if (ROWS > 1) begin : g_row_sel
    assign row_sel = ROW_W'(addr_i >> MACRO_AW);
  end else begin : g_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      row_sel_q <= row_sel;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_en;
    assign row_en = en_i && (row_sel == ROW_W'(row));
    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (DEEP) begin : g_2048x39
        fakeram7_2048x39 u_ram (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_WIDTH == 256) begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_WIDTH == 128) begin : g_256x128
        fakeram_256x128 u_ram (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_256x64
        fakeram_256x64 u_ram (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign rdata_o = WIDTH'(row_rdata[row_sel_q]);

endmodule
