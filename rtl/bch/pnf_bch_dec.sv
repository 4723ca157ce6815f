module pnf_bch_dec
  import pnf_pkg::*;
  import pnf_bch_gf_pkg::*;
  import pnf_bch_dec_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic         pool_dec_job_valid,
  output logic         dec_pool_job_ready,
  input  pnf_ecc_job_t pool_dec_job,
  output logic         dec_pool_idle,

  output logic                 syn_pbuf_valid,
  input  logic                 pbuf_syn_ready,
  output pnf_pbuf_req_t        syn_pbuf_req,
  output logic [CH_W-1:0]      syn_pbuf_ch,
  input  logic                 pbuf_syn_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_syn_rdata,

  output logic                 fix_pbuf_valid,
  input  logic                 pbuf_fix_ready,
  output pnf_pbuf_req_t        fix_pbuf_req,
  output logic [CH_W-1:0]      fix_pbuf_ch,
  input  logic                 pbuf_fix_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_fix_rdata,

  output logic                 dec_pool_result_valid,
  input  logic                 pool_dec_result_ready,
  output pnf_dec_result_t      dec_pool_result
);

  logic            syn_bm_valid;
  logic            bm_syn_ready;
  pnf_ecc_job_t    syn_bm_job;
  gf_t [T_MAX-1:0] syn_bm_odd;
  logic            syn_idle;

  logic                      bm_chien_valid;
  logic                      chien_bm_ready;
  pnf_ecc_job_t              bm_chien_job;
  gf_t [BCH_LOCATOR_LEN-1:0] bm_chien_locator;
  logic [BCH_LEN_W-1:0]      bm_chien_len;

  logic                  chien_ram_we;
  logic [FIX_ADDR_W-1:0] chien_ram_waddr;
  pnf_bch_fix_entry_t    chien_ram_wdata;
  logic                  fix_ram_re;
  logic [FIX_ADDR_W-1:0] fix_ram_raddr;
  pnf_bch_fix_entry_t    ram_fix_rdata;

  logic              chien_fix_valid;
  pnf_bch_fix_info_t chien_fix_info;
  logic              fix_chien_release;

  pnf_bch_dec_syn u_syn (
    .clk                (clk),
    .rst_n              (rst_n),
    .pool_syn_job_valid (pool_dec_job_valid),
    .syn_pool_job_ready (dec_pool_job_ready),
    .pool_syn_job       (pool_dec_job),
    .syn_pool_idle      (syn_idle),
    .syn_pbuf_valid     (syn_pbuf_valid),
    .pbuf_syn_ready     (pbuf_syn_ready),
    .syn_pbuf_req       (syn_pbuf_req),
    .syn_pbuf_ch        (syn_pbuf_ch),
    .pbuf_syn_rvalid    (pbuf_syn_rvalid),
    .pbuf_syn_rdata     (pbuf_syn_rdata),
    .syn_bm_valid       (syn_bm_valid),
    .bm_syn_ready       (bm_syn_ready),
    .syn_bm_job         (syn_bm_job),
    .syn_bm_odd         (syn_bm_odd)
  );

  pnf_bch_dec_bm u_bm (
    .clk              (clk),
    .rst_n            (rst_n),
    .syn_bm_valid     (syn_bm_valid),
    .bm_syn_ready     (bm_syn_ready),
    .syn_bm_job       (syn_bm_job),
    .syn_bm_odd       (syn_bm_odd),
    .bm_chien_valid   (bm_chien_valid),
    .chien_bm_ready   (chien_bm_ready),
    .bm_chien_job     (bm_chien_job),
    .bm_chien_locator (bm_chien_locator),
    .bm_chien_len     (bm_chien_len)
  );

  pnf_bch_dec_chien u_chien (
    .clk               (clk),
    .rst_n             (rst_n),
    .bm_chien_valid    (bm_chien_valid),
    .chien_bm_ready    (chien_bm_ready),
    .bm_chien_job      (bm_chien_job),
    .bm_chien_locator  (bm_chien_locator),
    .bm_chien_len      (bm_chien_len),
    .chien_ram_we      (chien_ram_we),
    .chien_ram_waddr   (chien_ram_waddr),
    .chien_ram_wdata   (chien_ram_wdata),
    .chien_fix_valid   (chien_fix_valid),
    .chien_fix_info    (chien_fix_info),
    .fix_chien_release (fix_chien_release)
  );

  // flip list, two banks of one slot each
  pnf_ram_1r1w #(
    .DEPTH (FIX_DEPTH),
    .WIDTH ($bits(pnf_bch_fix_entry_t))
  ) u_fix_ram (
    .clk       (clk),
    .ram_we    (chien_ram_we),
    .ram_waddr (chien_ram_waddr),
    .ram_wdata (chien_ram_wdata),
    .ram_re    (fix_ram_re),
    .ram_raddr (fix_ram_raddr),
    .ram_rdata (ram_fix_rdata)
  );

  pnf_bch_dec_fix u_fix (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .chien_fix_valid       (chien_fix_valid),
    .chien_fix_info        (chien_fix_info),
    .fix_chien_release     (fix_chien_release),
    .fix_ram_re            (fix_ram_re),
    .fix_ram_raddr         (fix_ram_raddr),
    .ram_fix_rdata         (ram_fix_rdata),
    .fix_pbuf_valid        (fix_pbuf_valid),
    .pbuf_fix_ready        (pbuf_fix_ready),
    .fix_pbuf_req          (fix_pbuf_req),
    .fix_pbuf_ch           (fix_pbuf_ch),
    .pbuf_fix_rvalid       (pbuf_fix_rvalid),
    .pbuf_fix_rdata        (pbuf_fix_rdata),
    .fix_pool_result_valid (dec_pool_result_valid),
    .pool_fix_result_ready (pool_dec_result_ready),
    .fix_pool_result       (dec_pool_result)
  );

  assign dec_pool_idle = syn_idle;

endmodule
