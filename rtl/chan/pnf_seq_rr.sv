module pnf_seq_rr #(
  parameter  int unsigned N     = 32,
  localparam int unsigned IDX_W = $clog2(N)
) (
  input  logic [N-1:0]     rr_req,
  input  logic [IDX_W-1:0] rr_ptr,
  output logic             rr_any,
  output logic [IDX_W-1:0] rr_idx
);

  logic             upper_any;
  logic [IDX_W-1:0] upper_idx;
  logic [IDX_W-1:0] lower_idx;

  always_comb begin
    upper_any = 1'b0;
    upper_idx = '0;
    lower_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (rr_req[i]) begin
        lower_idx = IDX_W'(i);
      end
      if (rr_req[i] && (IDX_W'(i) >= rr_ptr)) begin
        upper_any = 1'b1;
        upper_idx = IDX_W'(i);
      end
    end
  end

  assign rr_any = |rr_req;
  assign rr_idx = upper_any ? upper_idx : lower_idx;

endmodule
