// 1r1w ram tiled from 128 x 64 register file macros, rows by depth and columns by width
module pnf_ram_1r1w_macro #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 68,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ram_we,
  input  logic [ADDR_W-1:0] ram_waddr,
  input  logic [WIDTH-1:0]  ram_wdata,
  input  logic              ram_re,
  input  logic [ADDR_W-1:0] ram_raddr,
  output logic [WIDTH-1:0]  ram_rdata
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;
  localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + ROW_W;

  logic [WIDE_ADDR_W-1:0]                  waddr_wide;
  logic [WIDE_ADDR_W-1:0]                  raddr_wide;
  logic [ROW_W-1:0]                        write_row;
  logic [ROW_W-1:0]                        read_row;
  logic [ROW_W-1:0]                        read_row_q;
  logic [PAD_WIDTH-1:0]                    wdata_pad;
  logic [ROWS-1:0][PAD_WIDTH-1:0]          row_rdata;

  assign waddr_wide = WIDE_ADDR_W'(ram_waddr);
  assign raddr_wide = WIDE_ADDR_W'(ram_raddr);
  assign write_row = waddr_wide[WIDE_ADDR_W-1:MACRO_ADDR_W];
  assign read_row = raddr_wide[WIDE_ADDR_W-1:MACRO_ADDR_W];
  assign wdata_pad = PAD_WIDTH'(ram_wdata);

  // the row of the last read picks the output, so the word holds between reads
  always_ff @(posedge clk) begin
    if (ram_re) begin
      read_row_q <= read_row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
        .wen_in   (ram_we && (write_row == ROW_W'(r))),
        .ren_in   (ram_re && (read_row == ROW_W'(r))),
        .raddr_in (raddr_wide[MACRO_ADDR_W-1:0]),
        .waddr_in (waddr_wide[MACRO_ADDR_W-1:0]),
        .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in ('1)
      );
    end
  end

  assign ram_rdata = row_rdata[read_row_q][WIDTH-1:0];

endmodule
