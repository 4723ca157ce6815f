// Oldest requester first. A requester is ready when no older enabled one is
// requesting, so its ready never depends on its own valid.
module pnf_dmover_age #(
  parameter int unsigned N = 16,
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic clk,
  input logic rst_n,

  input logic               touch_valid,
  input logic [INDEX_W-1:0] touch_index,

  input  logic [N-1:0] req_valid,
  input  logic [N-1:0] req_enable,
  output logic [N-1:0] req_ready,

  output logic               grant_valid,
  output logic [INDEX_W-1:0] grant_index
);

  // older_q[i][j] is set when requester j is older than requester i
  logic [N-1:0][N-1:0] older_q;

  always_comb begin
    grant_valid = 1'b0;
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      req_ready[i] = req_enable[i] && ((req_valid & req_enable & older_q[i]) == '0);
      if (req_ready[i] && req_valid[i]) begin
        grant_valid = 1'b1;
        grant_index = INDEX_W'(i);
      end
    end
  end

  // the touched requester becomes the youngest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        for (int j = 0; j < N; j++) begin
          older_q[i][j] <= (j < i);
        end
      end
    end else if (touch_valid) begin
      for (int j = 0; j < N; j++) begin
        older_q[touch_index][j] <= (j != int'(touch_index));
        if (j != int'(touch_index)) begin
          older_q[j][touch_index] <= 1'b0;
        end
      end
    end
  end

endmodule
