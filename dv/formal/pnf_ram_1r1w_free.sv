// stands in for the ram wrapper in proofs that never depend on table contents; every read returns
// a free value, and writes go nowhere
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

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign ram_rdata = free_data;

  logic unused;
  assign unused = ^{clk, ram_we, ram_waddr, ram_wdata, ram_re, ram_raddr};

endmodule
