module pnf_rrm
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input  logic clk,
  input  logic rst_n,

  input  logic             dmover_rrm_page_valid,
  output logic             rrm_dmover_page_ready,
  input  pnf_page_result_t dmover_rrm_page,
  output logic             rrm_dmover_final_valid,
  input  logic             dmover_rrm_final_ready,
  output pnf_read_final_t  rrm_dmover_final,

  output logic            rrm_sched_retry_valid,
  input  logic            sched_rrm_retry_ready,
  output pnf_retry_req_t  rrm_sched_retry,
  output logic            rrm_sched_final_valid,
  input  logic            sched_rrm_final_ready,
  output pnf_read_final_t rrm_sched_final,

  input  logic [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len
);
endmodule
