module tb_sched;
  import pnf_pkg::*;

  localparam int unsigned NUM_CH = 2;
  localparam int unsigned NUM_CE = 8;
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH;
  localparam int unsigned WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic             fe_sched_valid;
  logic             sched_fe_ready;
  pnf_sched_entry_t fe_sched_entry;
  logic         [NUM_CH-1:0] sched_seq_valid;
  logic         [NUM_CH-1:0] seq_sched_ready;
  pnf_seq_op_t  [NUM_CH-1:0] sched_seq_op;
  logic         [NUM_CH-1:0] seq_sched_init_done;
  logic         [NUM_CH-1:0] seq_sched_evt_valid;
  logic         [NUM_CH-1:0] sched_seq_evt_ready;
  pnf_seq_evt_t [NUM_CH-1:0] seq_sched_evt;
  logic            sched_dmover_assign_valid;
  logic            dmover_sched_assign_ready;
  pnf_buf_assign_t sched_dmover_assign;
  logic            dmover_sched_staged_valid;
  logic            sched_dmover_staged_ready;
  pnf_buf_event_t  dmover_sched_staged;
  logic            dmover_sched_release_valid;
  logic            sched_dmover_release_ready;
  pnf_buf_event_t  dmover_sched_release;
  logic            rrm_sched_retry_valid;
  logic            sched_rrm_retry_ready;
  pnf_retry_req_t  rrm_sched_retry;
  logic            rrm_sched_final_valid;
  logic            sched_rrm_final_ready;
  pnf_read_final_t rrm_sched_final;
  logic [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req;
  logic [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant;
  logic            sched_cmpl_valid;
  logic            cmpl_sched_ready;
  pnf_done_t       sched_cmpl_done;
  logic             [NUM_CH-1:0][EPOCH_W-1:0] cfg_ch_epoch;
  pnf_entry_table_t [NUM_CH-1:0][1:0]         cfg_ch_entries;
  logic             [NUM_CH-1:0]              cfg_ch_offline;
  logic             [NUM_CH-1:0]              cfg_ch_abort;
  pnf_lun_limits_t  [NUM_LUNS-1:0]            cfg_lun_limits;
  logic             [NUM_LUNS-1:0]            cfg_lun_clear_failed;
  logic             [NUM_LUNS-1:0]            sched_cfg_lun_failed;
  logic             [NUM_CH-1:0][1:0]         sched_cfg_bank_busy;
  logic             [NUM_CH-1:0]              sched_cfg_sweep_busy;

  pnf_sched #(
    .NUM_CH(NUM_CH),
    .NUM_CE(NUM_CE)
  ) dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .fe_sched_valid            (fe_sched_valid),
    .sched_fe_ready            (sched_fe_ready),
    .fe_sched_entry            (fe_sched_entry),
    .sched_seq_valid           (sched_seq_valid),
    .seq_sched_ready           (seq_sched_ready),
    .sched_seq_op              (sched_seq_op),
    .seq_sched_init_done       (seq_sched_init_done),
    .seq_sched_evt_valid       (seq_sched_evt_valid),
    .sched_seq_evt_ready       (sched_seq_evt_ready),
    .seq_sched_evt             (seq_sched_evt),
    .sched_dmover_assign_valid (sched_dmover_assign_valid),
    .dmover_sched_assign_ready (dmover_sched_assign_ready),
    .sched_dmover_assign       (sched_dmover_assign),
    .dmover_sched_staged_valid (dmover_sched_staged_valid),
    .sched_dmover_staged_ready (sched_dmover_staged_ready),
    .dmover_sched_staged       (dmover_sched_staged),
    .dmover_sched_release_valid(dmover_sched_release_valid),
    .sched_dmover_release_ready(sched_dmover_release_ready),
    .dmover_sched_release      (dmover_sched_release),
    .rrm_sched_retry_valid     (rrm_sched_retry_valid),
    .sched_rrm_retry_ready     (sched_rrm_retry_ready),
    .rrm_sched_retry           (rrm_sched_retry),
    .rrm_sched_final_valid     (rrm_sched_final_valid),
    .sched_rrm_final_ready     (sched_rrm_final_ready),
    .rrm_sched_final           (rrm_sched_final),
    .sched_soft_req            (sched_soft_req),
    .soft_sched_grant          (soft_sched_grant),
    .sched_cmpl_valid          (sched_cmpl_valid),
    .cmpl_sched_ready          (cmpl_sched_ready),
    .sched_cmpl_done           (sched_cmpl_done),
    .cfg_ch_epoch              (cfg_ch_epoch),
    .cfg_ch_entries            (cfg_ch_entries),
    .cfg_ch_offline            (cfg_ch_offline),
    .cfg_ch_abort              (cfg_ch_abort),
    .cfg_lun_limits            (cfg_lun_limits),
    .cfg_lun_clear_failed      (cfg_lun_clear_failed),
    .sched_cfg_lun_failed      (sched_cfg_lun_failed),
    .sched_cfg_bank_busy       (sched_cfg_bank_busy),
    .sched_cfg_sweep_busy      (sched_cfg_sweep_busy)
  );

  `include "sched_env.svh"
  `include "sched_tests.svh"

endmodule
