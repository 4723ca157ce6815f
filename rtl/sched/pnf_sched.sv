module pnf_sched
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_CE = RING_NUM_CE,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input  logic clk,
  input  logic rst_n,

  // intake
  input  logic             fe_sched_valid,
  output logic             sched_fe_ready,
  input  pnf_sched_entry_t fe_sched_entry,

  // ops to the channel sequencers
  output logic        [NUM_CH-1:0] sched_seq_valid,
  input  logic        [NUM_CH-1:0] seq_sched_ready,
  output pnf_seq_op_t [NUM_CH-1:0] sched_seq_op,
  input  logic        [NUM_CH-1:0] seq_sched_init_done,

  // sequencer events
  input  logic         [NUM_CH-1:0] seq_sched_evt_valid,
  output logic         [NUM_CH-1:0] sched_seq_evt_ready,
  input  pnf_seq_evt_t [NUM_CH-1:0] seq_sched_evt,

  // page buffers
  output logic            sched_dmover_assign_valid,
  input  logic            dmover_sched_assign_ready,
  output pnf_buf_assign_t sched_dmover_assign,
  input  logic            dmover_sched_staged_valid,
  output logic            sched_dmover_staged_ready,
  input  pnf_buf_event_t  dmover_sched_staged,
  input  logic            dmover_sched_release_valid,
  output logic            sched_dmover_release_ready,
  input  pnf_buf_event_t  dmover_sched_release,

  // read recovery
  input  logic            rrm_sched_retry_valid,
  output logic            sched_rrm_retry_ready,
  input  pnf_retry_req_t  rrm_sched_retry,
  input  logic            rrm_sched_final_valid,
  output logic            sched_rrm_final_ready,
  input  pnf_read_final_t rrm_sched_final,

  // swept entries
  output logic      sched_cmpl_valid,
  input  logic      cmpl_sched_ready,
  output pnf_done_t sched_cmpl_done,

  // configuration
  input  logic             [NUM_CH-1:0][EPOCH_W-1:0] cfg_ch_epoch,
  input  pnf_entry_table_t [NUM_CH-1:0][1:0]         cfg_ch_entries,
  input  logic             [NUM_CH-1:0]              cfg_ch_offline,
  input  logic             [NUM_CH-1:0]              cfg_ch_abort,
  input  pnf_lun_limits_t  [NUM_LUNS-1:0]            cfg_lun_limits,
  input  logic             [NUM_LUNS-1:0]            cfg_lun_clear_failed,
  output logic             [NUM_LUNS-1:0]            sched_cfg_lun_failed,
  output logic             [NUM_CH-1:0][1:0]         sched_cfg_bank_busy,
  output logic             [NUM_CH-1:0]              sched_cfg_sweep_busy
);
endmodule
