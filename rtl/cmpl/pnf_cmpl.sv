module pnf_cmpl
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input  logic clk,
  input  logic rst_n,

  input  logic      fe_cmpl_valid,
  output logic      cmpl_fe_ready,
  input  pnf_done_t fe_cmpl_done,

  input  logic      sched_cmpl_valid,
  output logic      cmpl_sched_ready,
  input  pnf_done_t sched_cmpl_done,

  input  logic         [NUM_CH-1:0] seq_cmpl_evt_valid,
  output logic         [NUM_CH-1:0] cmpl_seq_evt_ready,
  input  pnf_seq_evt_t [NUM_CH-1:0] seq_cmpl_evt,

  input  logic      dmover_cmpl_valid,
  output logic      cmpl_dmover_ready,
  input  pnf_done_t dmover_cmpl_done,

  output logic          cmpl_fe_rec_valid,
  input  logic          fe_cmpl_rec_ready,
  output pnf_cmpl_rec_t cmpl_fe_rec,

  output logic [NUM_LUNS-1:0][15:0] cmpl_cfg_err_count
);
endmodule
