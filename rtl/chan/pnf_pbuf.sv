module pnf_pbuf
  import pnf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // nand side, highest priority
  input  logic                 seq_pbuf_valid,
  output logic                 pbuf_seq_ready,
  input  pnf_pbuf_req_t        seq_pbuf_req,
  output logic                 pbuf_seq_rvalid,
  output logic [WORD_BITS-1:0] pbuf_seq_rdata,

  // decoder
  input  logic                 dec_pbuf_valid,
  output logic                 pbuf_dec_ready,
  input  pnf_pbuf_req_t        dec_pbuf_req,
  output logic                 pbuf_dec_rvalid,
  output logic [WORD_BITS-1:0] pbuf_dec_rdata,

  // encoder
  input  logic                 enc_pbuf_valid,
  output logic                 pbuf_enc_ready,
  input  pnf_pbuf_req_t        enc_pbuf_req,
  output logic                 pbuf_enc_rvalid,
  output logic [WORD_BITS-1:0] pbuf_enc_rdata,

  // host side
  input  logic                 dmover_pbuf_valid,
  output logic                 pbuf_dmover_ready,
  input  pnf_pbuf_req_t        dmover_pbuf_req,
  output logic                 pbuf_dmover_rvalid,
  output logic [WORD_BITS-1:0] pbuf_dmover_rdata
);
endmodule
