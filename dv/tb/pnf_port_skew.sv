module pnf_port_skew #(
  parameter int unsigned WIDTH = 1
) (
  input  logic             clk,
  input  logic             enable,
  input  logic [WIDTH-1:0] model,
  output logic [WIDTH-1:0] dut
);

  logic [WIDTH-1:0] late;

  // While enabled the top sees the model's value from the falling edge on. It is the same value at
  // the next rising edge, so only an output that follows this input within the clock can tell.
  always @(negedge clk) late <= model;

  assign dut = enable ? late : model;

endmodule
