module pnf_dmover_merge #(
  parameter int unsigned N = 16,
  parameter int unsigned WIDTH = 8
) (
  input logic clk,
  input logic rst_n,

  input  logic [N-1:0]            in_valid,
  output logic [N-1:0]            in_ready,
  input  logic [N-1:0][WIDTH-1:0] in_data,

  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data,
  output logic [(N > 1 ? $clog2(N) : 1)-1:0] out_index
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic               load_enable;
  logic               grant_valid;
  logic [INDEX_W-1:0] grant_index;

  assign load_enable = !out_valid || out_ready;

  pnf_dmover_arb #(
    .N(N)
  ) u_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (in_valid),
    .req_enable ({N{load_enable}}),
    .req_ready  (in_ready),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data <= '0;
      out_index <= '0;
    end else if (load_enable) begin
      out_valid <= grant_valid;
      if (grant_valid) begin
        out_data <= in_data[grant_index];
        out_index <= grant_index;
      end
    end
  end

endmodule
