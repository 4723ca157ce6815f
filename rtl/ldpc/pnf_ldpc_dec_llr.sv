// hard channel values from page-buffer bits
module pnf_ldpc_dec_llr
  import pnf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic                      rd_llr_valid,
  input  logic [LDPC_LOAD_BITS-1:0] rd_llr_bits,
  input  logic [LDPC_MAG_W-1:0]     ctl_llr_mag,

  output logic                                       llr_fill_valid,
  output logic [LDPC_LOAD_BITS-1:0][LDPC_LLR_W-1:0] llr_fill_llr
);

  logic [LDPC_MAG_W-1:0] llr_mag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_fill_valid <= 1'b0;
    end else begin
      llr_fill_valid <= rd_llr_valid;
    end
  end

  // a magnitude of 0 would decide every bit 0 and pass every check, so it is taken as 1
  assign llr_mag = (ctl_llr_mag == '0) ? LDPC_MAG_W'(1) : ctl_llr_mag;

  always_ff @(posedge clk) begin
    if (rd_llr_valid) begin
      for (int m = 0; m < int'(LDPC_LOAD_BITS); m++) begin
        llr_fill_llr[m] <= {rd_llr_bits[m], llr_mag};
      end
    end
  end

endmodule
