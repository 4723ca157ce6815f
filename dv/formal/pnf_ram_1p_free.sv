// stands in for the one-port ram wrapper in proofs that never depend on table contents; every read
// returns a free value, and writes go nowhere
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

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign ram_rdata = free_data;

  logic unused;
  assign unused = ^{clk, ram_en, ram_we, ram_addr, ram_wdata};

endmodule
