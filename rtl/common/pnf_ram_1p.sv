// one-port synchronous ram; the behavioral array stands in for a macro
module pnf_ram_1p #(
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

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (ram_en && ram_we) begin
      mem[ram_addr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_en && !ram_we) begin
      ram_rdata <= mem[ram_addr];
    end
  end

endmodule
