module pnf_sched_rr #(
  parameter int unsigned WIDTH = 8,
  localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic [WIDTH-1:0]   request,
  input  logic               advance,
  output logic               grant_valid,
  output logic [INDEX_W-1:0] grant_index
);

  logic [WIDTH-1:0]   above_mask;
  logic [WIDTH-1:0]   upper;
  logic [INDEX_W-1:0] pointer_q;
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] lower_index;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      above_mask[i] = INDEX_W'(i) >= pointer_q;
    end
  end

  assign upper = request & above_mask;

  always_comb begin
    upper_index = '0;
    lower_index = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_index = INDEX_W'(i);
      end
      if (request[i]) begin
        lower_index = INDEX_W'(i);
      end
    end
  end

  assign grant_valid = |request;
  assign grant_index = (|upper) ? upper_index : lower_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance && grant_valid) begin
      pointer_q <= (grant_index == INDEX_W'(WIDTH - 1)) ? '0 : grant_index + INDEX_W'(1);
    end
  end

endmodule
