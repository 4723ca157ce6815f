module pnf_dmover
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input  logic clk,
  input  logic rst_n,

  // scheduler
  input  logic            sched_dmover_assign_valid,
  output logic            dmover_sched_assign_ready,
  input  pnf_buf_assign_t sched_dmover_assign,
  output logic            dmover_sched_staged_valid,
  input  logic            sched_dmover_staged_ready,
  output pnf_buf_event_t  dmover_sched_staged,
  output logic            dmover_sched_release_valid,
  input  logic            sched_dmover_release_ready,
  output pnf_buf_event_t  dmover_sched_release,

  // sequencer events
  input  logic            [NUM_CH-1:0] seq_dmover_evt_valid,
  output logic            [NUM_CH-1:0] dmover_seq_evt_ready,
  input  pnf_seq_dm_evt_t [NUM_CH-1:0] seq_dmover_evt,

  // descriptor reads
  output logic             dmover_fe_desc_valid,
  input  logic             fe_dmover_desc_ready,
  output logic [TAG_W-1:0] dmover_fe_desc_tag,
  input  logic             fe_dmover_desc_rvalid,
  input  pnf_desc_t        fe_dmover_desc,

  // encoder pool
  output logic         dmover_enc_job_valid,
  input  logic         enc_dmover_job_ready,
  output pnf_ecc_job_t dmover_enc_job,
  input  logic         enc_dmover_done_valid,
  output logic         dmover_enc_done_ready,
  input  pnf_ecc_job_t enc_dmover_done,

  // decoder pool
  output logic            dmover_dec_job_valid,
  input  logic            dec_dmover_job_ready,
  output pnf_ecc_job_t    dmover_dec_job,
  input  logic            dec_dmover_result_valid,
  output logic            dmover_dec_result_ready,
  input  pnf_dec_result_t dec_dmover_result,

  // read recovery
  output logic             dmover_rrm_page_valid,
  input  logic             rrm_dmover_page_ready,
  output pnf_page_result_t dmover_rrm_page,
  input  logic             rrm_dmover_final_valid,
  output logic             dmover_rrm_final_ready,
  input  pnf_read_final_t  rrm_dmover_final,

  // completion
  output logic      dmover_cmpl_valid,
  input  logic      cmpl_dmover_ready,
  output pnf_done_t dmover_cmpl_done,

  // page buffers, host side
  output logic          [NUM_CH-1:0]                dmover_pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_dmover_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                dmover_pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_dmover_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dmover_rdata,

  // host memory
  output logic            dmover_hmem_ar_valid,
  input  logic            hmem_dmover_ar_ready,
  output pnf_hmem_req_t   dmover_hmem_ar,
  input  logic            hmem_dmover_r_valid,
  output logic            dmover_hmem_r_ready,
  input  pnf_hmem_rdata_t hmem_dmover_r,
  output logic            dmover_hmem_aw_valid,
  input  logic            hmem_dmover_aw_ready,
  output pnf_hmem_req_t   dmover_hmem_aw,
  output logic            dmover_hmem_w_valid,
  input  logic            hmem_dmover_w_ready,
  output pnf_hmem_wdata_t dmover_hmem_w,
  input  logic            hmem_dmover_b_valid,
  output logic            dmover_hmem_b_ready,
  input  pnf_hmem_wresp_t hmem_dmover_b
);
endmodule
