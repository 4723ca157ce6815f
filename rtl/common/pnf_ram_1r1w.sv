// one read port and one write port; a read of the address written in the same clock returns the old word
module pnf_ram_1r1w #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 32,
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

  // The layout flow refuses arrays above 4,096 bits, so it defines PNF_RAM_MACROS
  // and gets platform macros. Simulation, lint and the other Yosys flows keep the array.
  // A layout may also define PNF_RAM_MACRO_BITS, the fewest bits that make a macro, to
  // take smaller arrays out of flip-flops.
`ifdef PNF_RAM_MACROS
`ifdef PNF_RAM_MACRO_BITS
  localparam bit USE_MACRO = (DEPTH * WIDTH) >= `PNF_RAM_MACRO_BITS;
`else
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`endif
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    pnf_ram_1r1w_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_macro (
      .clk      (clk),
      .ram_we   (ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_re   (ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata)
    );
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_we) begin
        mem[ram_waddr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_re) begin
        ram_rdata <= mem[ram_raddr];
      end
    end
  end

endmodule
