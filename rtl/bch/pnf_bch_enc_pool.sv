module pnf_bch_enc_pool
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_ENCODERS = NUM_ENC
) (
  input  logic clk,
  input  logic rst_n,

  input  logic         dmover_enc_job_valid,
  output logic         enc_dmover_job_ready,
  input  pnf_ecc_job_t dmover_enc_job,
  output logic         enc_dmover_done_valid,
  input  logic         dmover_enc_done_ready,
  output pnf_ecc_job_t enc_dmover_done,

  output logic          [NUM_CH-1:0]                enc_pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_enc_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                enc_pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_enc_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_enc_rdata
);
endmodule
