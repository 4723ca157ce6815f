module pnf_ring_if
  import pnf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic          cfg_init_done,
  input  pnf_ring_cfg_t cfg_ring,
  input  logic          cfg_sq_doorbell_valid,
  input  logic [15:0]   cfg_sq_doorbell_tail,
  input  logic          cfg_cq_doorbell_valid,
  input  logic [15:0]   cfg_cq_doorbell_head,
  output logic [15:0]   ring_cfg_sq_head,
  output logic [15:0]   ring_cfg_cq_tail,

  output logic      ring_fe_desc_valid,
  input  logic      fe_ring_desc_ready,
  output pnf_desc_t ring_fe_desc,
  input  logic      fe_ring_cqe_valid,
  output logic      ring_fe_cqe_ready,
  input  pnf_cqe_t  fe_ring_cqe,

  output logic            ring_hmem_ar_valid,
  input  logic            hmem_ring_ar_ready,
  output pnf_hmem_req_t   ring_hmem_ar,
  input  logic            hmem_ring_r_valid,
  output logic            ring_hmem_r_ready,
  input  pnf_hmem_rdata_t hmem_ring_r,
  output logic            ring_hmem_aw_valid,
  input  logic            hmem_ring_aw_ready,
  output pnf_hmem_req_t   ring_hmem_aw,
  output logic            ring_hmem_w_valid,
  input  logic            hmem_ring_w_ready,
  output pnf_hmem_wdata_t ring_hmem_w,
  input  logic            hmem_ring_b_valid,
  output logic            ring_hmem_b_ready,
  input  pnf_hmem_wresp_t hmem_ring_b
);
endmodule
