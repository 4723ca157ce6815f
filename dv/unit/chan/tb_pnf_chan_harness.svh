  logic clk;
  logic rst_n;

  logic                    cfg_init_done;
  pnf_profile_t     [1:0]  cfg_profile;
  pnf_entry_table_t [1:0]  cfg_entries;
  logic [NUM_CE-1:0]       cfg_ce_enable;
  logic                    cfg_wp;
  logic                    seq_cfg_mi_req;
  logic                    seq_cfg_mi_bank;
  logic [SEQ_PC_W-1:0]     seq_cfg_mi_pc;
  logic [31:0]             cfg_seq_mi_data;
  logic                    seq_cfg_retry_req;
  logic                    seq_cfg_retry_soft;
  logic                    seq_cfg_retry_bank;
  logic [CLUN_W-1:0]       seq_cfg_retry_lun;
  logic [RETRY_STEP_W-1:0] seq_cfg_retry_step;
  logic [31:0]             cfg_seq_retry_data;

  logic            seq_init_done;
  logic            sched_seq_valid;
  logic            seq_sched_ready;
  pnf_seq_op_t     sched_seq_op;
  logic            seq_sched_evt_valid;
  logic            sched_seq_evt_ready;
  pnf_seq_evt_t    seq_sched_evt;
  logic            seq_dmover_evt_valid;
  logic            dmover_seq_evt_ready;
  pnf_seq_dm_evt_t seq_dmover_evt;

  logic                 dmover_pbuf_valid;
  logic                 pbuf_dmover_ready;
  pnf_pbuf_req_t        dmover_pbuf_req;
  logic                 pbuf_dmover_rvalid;
  logic [WORD_BITS-1:0] pbuf_dmover_rdata;
  logic                 pbuf_dec_ready;
  logic                 pbuf_dec_rvalid;
  logic [WORD_BITS-1:0] pbuf_dec_rdata;
  logic                 pbuf_enc_ready;
  logic                 pbuf_enc_rvalid;
  logic [WORD_BITS-1:0] pbuf_enc_rdata;

  logic [NUM_CE-1:0]  phy_ce_n;
  logic               phy_cle;
  logic               phy_ale;
  logic               phy_we_n;
  logic               phy_re_n;
  logic               phy_wp_n;
  logic               phy_dq_oe;
  logic [DQ_W-1:0]    phy_dq_out;
  logic               phy_dq_out_valid;
  logic [DQ_W-1:0]    phy_dq_in;
  logic               phy_dq_in_valid;
  logic [NUM_CE-1:0]  phy_rb_n;
  logic [EPOCH_W-1:0] phy_epoch;
  pnf_cyc_type_e      phy_cyc_type;
  logic [1:0]         phy_phase;
  logic               phy_phase_start;

  pnf_chan #(
    .NUM_CE(NUM_CE)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_init_done       (cfg_init_done),
    .cfg_profile         (cfg_profile),
    .cfg_entries         (cfg_entries),
    .cfg_ce_enable       (cfg_ce_enable),
    .cfg_wp              (cfg_wp),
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
    .dec_pbuf_valid      (1'b0),
    .pbuf_dec_ready      (pbuf_dec_ready),
    .dec_pbuf_req        ('0),
    .pbuf_dec_rvalid     (pbuf_dec_rvalid),
    .pbuf_dec_rdata      (pbuf_dec_rdata),
    .enc_pbuf_valid      (1'b0),
    .pbuf_enc_ready      (pbuf_enc_ready),
    .enc_pbuf_req        ('0),
    .pbuf_enc_rvalid     (pbuf_enc_rvalid),
    .pbuf_enc_rdata      (pbuf_enc_rdata),
    .dmover_pbuf_valid   (dmover_pbuf_valid),
    .pbuf_dmover_ready   (pbuf_dmover_ready),
    .dmover_pbuf_req     (dmover_pbuf_req),
    .pbuf_dmover_rvalid  (pbuf_dmover_rvalid),
    .pbuf_dmover_rdata   (pbuf_dmover_rdata),
    .phy_ce_n            (phy_ce_n),
    .phy_cle             (phy_cle),
    .phy_ale             (phy_ale),
    .phy_we_n            (phy_we_n),
    .phy_re_n            (phy_re_n),
    .phy_wp_n            (phy_wp_n),
    .phy_dq_oe           (phy_dq_oe),
    .phy_dq_out          (phy_dq_out),
    .phy_dq_out_valid    (phy_dq_out_valid),
    .phy_dq_in           (phy_dq_in),
    .phy_dq_in_valid     (phy_dq_in_valid),
    .phy_rb_n            (phy_rb_n),
    .phy_epoch           (phy_epoch),
    .phy_cyc_type        (phy_cyc_type),
    .phy_phase           (phy_phase),
    .phy_phase_start     (phy_phase_start)
  );

  pnf_phy_model #(
    .NUM_CE (NUM_CE),
    .LATENCY(4),
    .CHANNEL(0)
  ) u_phy (
    .clk             (clk),
    .rst_n           (rst_n),
    .phy_ce_n        (phy_ce_n),
    .phy_cle         (phy_cle),
    .phy_ale         (phy_ale),
    .phy_we_n        (phy_we_n),
    .phy_re_n        (phy_re_n),
    .phy_wp_n        (phy_wp_n),
    .phy_dq_oe       (phy_dq_oe),
    .phy_dq_out      (phy_dq_out),
    .phy_dq_out_valid(phy_dq_out_valid),
    .phy_dq_in       (phy_dq_in),
    .phy_dq_in_valid (phy_dq_in_valid),
    .phy_rb_n        (phy_rb_n),
    .phy_epoch       (phy_epoch),
    .phy_cyc_type    (phy_cyc_type),
    .phy_phase       (phy_phase),
    .phy_phase_start (phy_phase_start)
  );
