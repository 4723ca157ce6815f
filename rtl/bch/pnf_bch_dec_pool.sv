module pnf_bch_dec_pool
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC
) (
  input  logic clk,
  input  logic rst_n,

  input  logic            dmover_dec_job_valid,
  output logic            dec_dmover_job_ready,
  input  pnf_ecc_job_t    dmover_dec_job,
  output logic            dec_dmover_result_valid,
  input  logic            dmover_dec_result_ready,
  output pnf_dec_result_t dec_dmover_result,

  output logic          [NUM_CH-1:0]                dec_pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_dec_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                dec_pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_dec_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dec_rdata
);
endmodule
