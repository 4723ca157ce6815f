// simulation model of the platform's one-port 256 x 32 RAM macro
module fakeram7_256x32 (
  input  logic         clk,
  output logic [31:0]  rd_out,
  input  logic         we_in,
  input  logic         ce_in,
  input  logic [7:0]   addr_in,
  input  logic [31:0]  wd_in
);

  logic [31:0] mem [256];

  // a write leaves the read data as it was
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
