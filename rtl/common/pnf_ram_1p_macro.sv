// one-port ram tiled from 256 x 256 macros, or from 256 x 32 macros when 32 bits are enough, rows
// by depth and columns by width
module pnf_ram_1p_macro #(
  parameter int unsigned DEPTH = 576,
  parameter int unsigned WIDTH = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ram_en,
  input  logic              ram_we,
  input  logic [ADDR_W-1:0] ram_addr,
  input  logic [WIDTH-1:0]  ram_wdata,
  output logic [WIDTH-1:0]  ram_rdata
);

  localparam bit NARROW = (WIDTH <= 32);
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = NARROW ? 32 : 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;
  localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + ROW_W;

  logic [WIDE_ADDR_W-1:0]         addr_wide;
  logic [ROW_W-1:0]               row;
  logic [ROW_W-1:0]               read_row_q;
  logic [PAD_WIDTH-1:0]           wdata_pad;
  logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;

  assign addr_wide = WIDE_ADDR_W'(ram_addr);
  assign row = addr_wide[WIDE_ADDR_W-1:MACRO_ADDR_W];
  assign wdata_pad = PAD_WIDTH'(ram_wdata);

  // the row of the last read picks the output, so the word holds between reads
  always_ff @(posedge clk) begin
    if (ram_en && !ram_we) begin
      read_row_q <= row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (NARROW) begin : g_narrow
        fakeram7_256x32 u_macro (
          .clk    (clk),
          .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .we_in  (ram_we),
          .ce_in  (ram_en && (row == ROW_W'(r))),
          .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_wide
        fakeram7_256x256 u_macro (
          .clk    (clk),
          .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .we_in  (ram_we),
          .ce_in  (ram_en && (row == ROW_W'(r))),
          .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign ram_rdata = row_rdata[read_row_q][WIDTH-1:0];

endmodule
