// The pointer moves only between clocks, so a requester's ready never
// depends on its own valid.
module pnf_dmover_arb #(
  parameter int unsigned N = 16,
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic clk,
  input  logic rst_n,

  input  logic [N-1:0] req_valid,
  input  logic [N-1:0] req_enable,
  output logic [N-1:0] req_ready,

  output logic               grant_valid,
  output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] ptr_q;
  logic [N-1:0]       eligible;
  logic [N-1:0]       candidates;
  logic               next_found;
  logic [INDEX_W-1:0] next_index;

  assign eligible = req_valid & req_enable;

  always_comb begin
    req_ready = '0;
    req_ready[ptr_q] = req_enable[ptr_q];
  end

  assign grant_valid = eligible[ptr_q];
  assign grant_index = ptr_q;

  // next eligible requester after the pointer
  always_comb begin
    candidates = eligible;
    candidates[ptr_q] = 1'b0;
    next_found = 1'b0;
    next_index = ptr_q;
    for (int step = 1; step < N; step++) begin
      logic [INDEX_W:0] index;
      index = (INDEX_W + 1)'(ptr_q) + (INDEX_W + 1)'(step);
      if (index >= (INDEX_W + 1)'(N)) begin
        index = index - (INDEX_W + 1)'(N);
      end
      if (!next_found && candidates[index[INDEX_W-1:0]]) begin
        next_found = 1'b1;
        next_index = index[INDEX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (next_found) begin
      ptr_q <= next_index;
    end
  end

endmodule
