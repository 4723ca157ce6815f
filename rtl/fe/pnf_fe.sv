module pnf_fe
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  // descriptors from the host adapter
  input  logic      host_fe_desc_valid,
  output logic      fe_host_desc_ready,
  input  pnf_desc_t host_fe_desc,

  // completion entries to the host adapter
  output logic     fe_host_cqe_valid,
  input  logic     host_fe_cqe_ready,
  output pnf_cqe_t fe_host_cqe,

  // scheduler intake
  output logic             fe_sched_valid,
  input  logic             sched_fe_ready,
  output pnf_sched_entry_t fe_sched_entry,

  // intake rejects
  output logic      fe_cmpl_valid,
  input  logic      cmpl_fe_ready,
  output pnf_done_t fe_cmpl_done,

  // completion records
  input  logic          cmpl_fe_rec_valid,
  output logic          fe_cmpl_rec_ready,
  input  pnf_cmpl_rec_t cmpl_fe_rec,

  // descriptor reads by the data mover
  input  logic             dmover_fe_desc_valid,
  output logic             fe_dmover_desc_ready,
  input  logic [TAG_W-1:0] dmover_fe_desc_tag,
  output logic             fe_dmover_desc_rvalid,
  output pnf_desc_t        fe_dmover_desc,

  // configuration
  input  logic                          cfg_init_done,
  input  logic [NUM_CH-1:0]             cfg_ch_offline,
  input  logic [NUM_CH-1:0][NUM_CE-1:0] cfg_ch_ce_enable,
  input  pnf_irq_cfg_t                  cfg_irq,
  input  logic                          cfg_irq_clear,
  output logic                          fe_cfg_irq_status,
  output logic [8:0]                    fe_cfg_tags_free,

  output logic irq
);
endmodule
