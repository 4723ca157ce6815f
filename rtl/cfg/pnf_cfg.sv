module pnf_cfg
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_CE = RING_NUM_CE,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input  logic clk,
  input  logic rst_n,

  // axi4-lite slave
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic [2:0]             s_axil_awprot,
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  input  logic [31:0]            s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  output logic [1:0]             s_axil_bresp,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic [2:0]             s_axil_arprot,
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [31:0]            s_axil_rdata,
  output logic [1:0]             s_axil_rresp,

  // global
  output logic          cfg_init_done,
  output pnf_ring_cfg_t cfg_ring,
  output logic          cfg_sq_doorbell_valid,
  output logic [15:0]   cfg_sq_doorbell_tail,
  output logic          cfg_cq_doorbell_valid,
  output logic [15:0]   cfg_cq_doorbell_head,
  input  logic [15:0]   ring_cfg_sq_head,
  input  logic [15:0]   ring_cfg_cq_tail,
  output pnf_irq_cfg_t  cfg_irq,
  output logic          cfg_irq_clear,
  input  logic          fe_cfg_irq_status,
  input  logic [8:0]    fe_cfg_tags_free,

  // per channel
  output logic             [NUM_CH-1:0]                   cfg_ch_offline,
  output logic             [NUM_CH-1:0]                   cfg_ch_abort,
  output logic             [NUM_CH-1:0][NUM_CE-1:0]       cfg_ch_ce_enable,
  output logic             [NUM_CH-1:0]                   cfg_ch_wp,
  output logic             [NUM_CH-1:0][EPOCH_W-1:0]      cfg_ch_epoch,
  output pnf_profile_t     [NUM_CH-1:0][1:0]              cfg_ch_profile,
  output pnf_entry_table_t [NUM_CH-1:0][1:0]              cfg_ch_entries,
  output logic             [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len,
  input  logic             [NUM_CH-1:0]                   seq_cfg_init_done,

  // sequence table read ports, data one clock after the request
  input  logic [NUM_CH-1:0]               seq_cfg_mi_req,
  input  logic [NUM_CH-1:0]               seq_cfg_mi_bank,
  input  logic [NUM_CH-1:0][SEQ_PC_W-1:0] seq_cfg_mi_pc,
  output logic [NUM_CH-1:0][31:0]         cfg_seq_mi_data,

  // retry table read ports, data one clock after the request
  input  logic [NUM_CH-1:0]                   seq_cfg_retry_req,
  input  logic [NUM_CH-1:0]                   seq_cfg_retry_bank,
  input  logic [NUM_CH-1:0][CLUN_W-1:0]       seq_cfg_retry_lun,
  input  logic [NUM_CH-1:0][RETRY_STEP_W-1:0] seq_cfg_retry_step,
  output logic [NUM_CH-1:0][31:0]             cfg_seq_retry_data,

  // bank occupancy
  input  logic [NUM_CH-1:0][1:0] sched_cfg_bank_busy,
  input  logic [NUM_CH-1:0]      sched_cfg_sweep_busy,

  // per lun, indexed by {channel, ce, lun}
  output pnf_lun_limits_t [NUM_LUNS-1:0]       cfg_lun_limits,
  output logic            [NUM_LUNS-1:0]       cfg_lun_clear_failed,
  input  logic            [NUM_LUNS-1:0]       sched_cfg_lun_failed,
  input  logic            [NUM_LUNS-1:0][15:0] cmpl_cfg_err_count
);
endmodule
