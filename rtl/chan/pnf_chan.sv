module pnf_chan
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  // configuration
  input  logic                    cfg_init_done,
  input  pnf_profile_t     [1:0]  cfg_profile,
  input  pnf_entry_table_t [1:0]  cfg_entries,
  input  logic [NUM_CE-1:0]       cfg_ce_enable,
  input  logic                    cfg_wp,
  output logic                    seq_cfg_mi_req,
  output logic                    seq_cfg_mi_bank,
  output logic [SEQ_PC_W-1:0]     seq_cfg_mi_pc,
  input  logic [31:0]             cfg_seq_mi_data,
  output logic                    seq_cfg_retry_req,
  output logic                    seq_cfg_retry_soft,
  output logic                    seq_cfg_retry_bank,
  output logic [CLUN_W-1:0]       seq_cfg_retry_lun,
  output logic [RETRY_STEP_W-1:0] seq_cfg_retry_step,
  input  logic [31:0]             cfg_seq_retry_data,

  // scheduler
  output logic         seq_init_done,
  input  logic         sched_seq_valid,
  output logic         seq_sched_ready,
  input  pnf_seq_op_t  sched_seq_op,
  output logic         seq_sched_evt_valid,
  input  logic         sched_seq_evt_ready,
  output pnf_seq_evt_t seq_sched_evt,

  // data mover events
  output logic            seq_dmover_evt_valid,
  input  logic            dmover_seq_evt_ready,
  output pnf_seq_dm_evt_t seq_dmover_evt,

  // page buffer ports
  input  logic                 dec_pbuf_valid,
  output logic                 pbuf_dec_ready,
  input  pnf_pbuf_req_t        dec_pbuf_req,
  output logic                 pbuf_dec_rvalid,
  output logic [WORD_BITS-1:0] pbuf_dec_rdata,
  input  logic                 enc_pbuf_valid,
  output logic                 pbuf_enc_ready,
  input  pnf_pbuf_req_t        enc_pbuf_req,
  output logic                 pbuf_enc_rvalid,
  output logic [WORD_BITS-1:0] pbuf_enc_rdata,
  input  logic                 dmover_pbuf_valid,
  output logic                 pbuf_dmover_ready,
  input  pnf_pbuf_req_t        dmover_pbuf_req,
  output logic                 pbuf_dmover_rvalid,
  output logic [WORD_BITS-1:0] pbuf_dmover_rdata,

  // phy
  output logic [NUM_CE-1:0]  phy_ce_n,
  output logic               phy_cle,
  output logic               phy_ale,
  output logic               phy_we_n,
  output logic               phy_re_n,
  output logic               phy_wp_n,
  output logic               phy_dq_oe,
  output logic [DQ_W-1:0]    phy_dq_out,
  output logic               phy_dq_out_valid,
  input  logic [DQ_W-1:0]    phy_dq_in,
  input  logic               phy_dq_in_valid,
  input  logic [NUM_CE-1:0]  phy_rb_n,
  output logic [EPOCH_W-1:0] phy_epoch,
  output pnf_cyc_type_e      phy_cyc_type,
  output logic [1:0]         phy_phase,
  output logic               phy_phase_start
);

  logic                 seq_pbuf_valid;
  logic                 pbuf_seq_ready;
  pnf_pbuf_req_t        seq_pbuf_req;
  logic                 pbuf_seq_rvalid;
  logic [WORD_BITS-1:0] pbuf_seq_rdata;

  logic              seq_phy_valid;
  logic              phy_seq_ready;
  pnf_bus_cyc_t      seq_phy_cyc;
  logic              phy_seq_rdata_valid;
  logic [DQ_W-1:0]   phy_seq_rdata;
  logic [NUM_CE-1:0] phy_seq_rb_n;
  logic              phy_seq_idle;

  pnf_seq #(
    .NUM_CE(NUM_CE)
  ) u_seq (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_init_done       (cfg_init_done),
    .cfg_profile         (cfg_profile),
    .cfg_entries         (cfg_entries),
    .cfg_ce_enable       (cfg_ce_enable),
    .seq_cfg_mi_req      (seq_cfg_mi_req),
    .seq_cfg_mi_bank     (seq_cfg_mi_bank),
    .seq_cfg_mi_pc       (seq_cfg_mi_pc),
    .cfg_seq_mi_data     (cfg_seq_mi_data),
    .seq_cfg_retry_req   (seq_cfg_retry_req),
    .seq_cfg_retry_soft  (seq_cfg_retry_soft),
    .seq_cfg_retry_bank  (seq_cfg_retry_bank),
    .seq_cfg_retry_lun   (seq_cfg_retry_lun),
    .seq_cfg_retry_step  (seq_cfg_retry_step),
    .cfg_seq_retry_data  (cfg_seq_retry_data),
    .seq_init_done       (seq_init_done),
    .sched_seq_valid     (sched_seq_valid),
    .seq_sched_ready     (seq_sched_ready),
    .sched_seq_op        (sched_seq_op),
    .seq_sched_evt_valid (seq_sched_evt_valid),
    .sched_seq_evt_ready (sched_seq_evt_ready),
    .seq_sched_evt       (seq_sched_evt),
    .seq_dmover_evt_valid(seq_dmover_evt_valid),
    .dmover_seq_evt_ready(dmover_seq_evt_ready),
    .seq_dmover_evt      (seq_dmover_evt),
    .seq_pbuf_valid      (seq_pbuf_valid),
    .pbuf_seq_ready      (pbuf_seq_ready),
    .seq_pbuf_req        (seq_pbuf_req),
    .pbuf_seq_rvalid     (pbuf_seq_rvalid),
    .pbuf_seq_rdata      (pbuf_seq_rdata),
    .seq_phy_valid       (seq_phy_valid),
    .phy_seq_ready       (phy_seq_ready),
    .seq_phy_cyc         (seq_phy_cyc),
    .phy_seq_rdata_valid (phy_seq_rdata_valid),
    .phy_seq_rdata       (phy_seq_rdata),
    .phy_seq_rb_n        (phy_seq_rb_n),
    .phy_seq_idle        (phy_seq_idle)
  );

  pnf_phy_if #(
    .NUM_CE(NUM_CE)
  ) u_phy_if (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_profile        (cfg_profile),
    .cfg_wp             (cfg_wp),
    .seq_phy_valid      (seq_phy_valid),
    .phy_seq_ready      (phy_seq_ready),
    .seq_phy_cyc        (seq_phy_cyc),
    .phy_seq_rdata_valid(phy_seq_rdata_valid),
    .phy_seq_rdata      (phy_seq_rdata),
    .phy_seq_rb_n       (phy_seq_rb_n),
    .phy_seq_idle       (phy_seq_idle),
    .phy_ce_n           (phy_ce_n),
    .phy_cle            (phy_cle),
    .phy_ale            (phy_ale),
    .phy_we_n           (phy_we_n),
    .phy_re_n           (phy_re_n),
    .phy_wp_n           (phy_wp_n),
    .phy_dq_oe          (phy_dq_oe),
    .phy_dq_out         (phy_dq_out),
    .phy_dq_out_valid   (phy_dq_out_valid),
    .phy_dq_in          (phy_dq_in),
    .phy_dq_in_valid    (phy_dq_in_valid),
    .phy_rb_n           (phy_rb_n),
    .phy_epoch          (phy_epoch),
    .phy_cyc_type       (phy_cyc_type),
    .phy_phase          (phy_phase),
    .phy_phase_start    (phy_phase_start)
  );

  pnf_pbuf u_pbuf (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_pbuf_valid    (seq_pbuf_valid),
    .pbuf_seq_ready    (pbuf_seq_ready),
    .seq_pbuf_req      (seq_pbuf_req),
    .pbuf_seq_rvalid   (pbuf_seq_rvalid),
    .pbuf_seq_rdata    (pbuf_seq_rdata),
    .dec_pbuf_valid    (dec_pbuf_valid),
    .pbuf_dec_ready    (pbuf_dec_ready),
    .dec_pbuf_req      (dec_pbuf_req),
    .pbuf_dec_rvalid   (pbuf_dec_rvalid),
    .pbuf_dec_rdata    (pbuf_dec_rdata),
    .enc_pbuf_valid    (enc_pbuf_valid),
    .pbuf_enc_ready    (pbuf_enc_ready),
    .enc_pbuf_req      (enc_pbuf_req),
    .pbuf_enc_rvalid   (pbuf_enc_rvalid),
    .pbuf_enc_rdata    (pbuf_enc_rdata),
    .dmover_pbuf_valid (dmover_pbuf_valid),
    .pbuf_dmover_ready (pbuf_dmover_ready),
    .dmover_pbuf_req   (dmover_pbuf_req),
    .pbuf_dmover_rvalid(pbuf_dmover_rvalid),
    .pbuf_dmover_rdata (pbuf_dmover_rdata)
  );

endmodule
