module pnf_ring_if_cover #(
  parameter int unsigned PTR_W = 15
) (
  input logic clk,
  input logic rst_n,

  input logic [PTR_W-1:0] sq_head_q,
  input logic             cq_phase_q,
  input logic             cq_full,
  input logic             fe_ring_cqe_valid
);

  logic [PTR_W-1:0] sq_head_last_q;
  logic             cq_phase_last_q;
  logic             running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_head_last_q <= '0;
      cq_phase_last_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      sq_head_last_q <= sq_head_q;
      cq_phase_last_q <= cq_phase_q;
      running_q <= 1'b1;
    end
  end

  cover_sq_wrap: cover property (@(posedge clk) running_q && sq_head_q < sq_head_last_q);
  cover_cq_wrap: cover property (@(posedge clk) running_q && cq_phase_q != cq_phase_last_q);
  cover_cq_full: cover property (@(posedge clk) fe_ring_cqe_valid && cq_full);

endmodule

bind pnf_ring_if pnf_ring_if_cover #(
  .PTR_W(PTR_W)
) u_cover (
  .clk              (clk),
  .rst_n            (rst_n),
  .sq_head_q        (sq_head_q),
  .cq_phase_q       (cq_phase_q),
  .cq_full          (cq_full),
  .fe_ring_cqe_valid(fe_ring_cqe_valid)
);
