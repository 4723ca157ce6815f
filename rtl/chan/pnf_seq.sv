module pnf_seq
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  // configuration
  input  logic                   cfg_init_done,
  input  pnf_profile_t     [1:0] cfg_profile,
  input  pnf_entry_table_t [1:0] cfg_entries,
  input  logic [NUM_CE-1:0]      cfg_ce_enable,
  output logic                   seq_cfg_mi_req,
  output logic                   seq_cfg_mi_bank,
  output logic [SEQ_PC_W-1:0]    seq_cfg_mi_pc,
  input  logic [31:0]            cfg_seq_mi_data,
  output logic                   seq_cfg_retry_req,
  output logic                   seq_cfg_retry_bank,
  output logic [CLUN_W-1:0]      seq_cfg_retry_lun,
  output logic [RETRY_STEP_W-1:0] seq_cfg_retry_step,
  input  logic [31:0]            cfg_seq_retry_data,

  // scheduler
  output logic         seq_init_done,
  input  logic         sched_seq_valid,
  output logic         seq_sched_ready,
  input  pnf_seq_op_t  sched_seq_op,
  output logic         seq_sched_evt_valid,
  input  logic         sched_seq_evt_ready,
  output pnf_seq_evt_t seq_sched_evt,

  // data mover
  output logic            seq_dmover_evt_valid,
  input  logic            dmover_seq_evt_ready,
  output pnf_seq_dm_evt_t seq_dmover_evt,

  // page buffer, nand side
  output logic                 seq_pbuf_valid,
  input  logic                 pbuf_seq_ready,
  output pnf_pbuf_req_t        seq_pbuf_req,
  input  logic                 pbuf_seq_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_seq_rdata,

  // timing and phy interface
  output logic              seq_phy_valid,
  input  logic              phy_seq_ready,
  output pnf_bus_cyc_t      seq_phy_cyc,
  input  logic              phy_seq_rdata_valid,
  input  logic [DQ_W-1:0]   phy_seq_rdata,
  input  logic [NUM_CE-1:0] phy_seq_rb_n,
  input  logic              phy_seq_idle
);
endmodule
