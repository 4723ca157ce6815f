module pnf_core
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_CE = RING_NUM_CE,
  parameter int unsigned NUM_DEC = RING_NUM_DEC,
  parameter bit HOST_STREAM = 1'b0,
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

  // host adapter
  output logic          cfg_init_done,
  output pnf_ring_cfg_t cfg_ring,
  output logic          cfg_sq_doorbell_valid,
  output logic [15:0]   cfg_sq_doorbell_tail,
  output logic          cfg_cq_doorbell_valid,
  output logic [15:0]   cfg_cq_doorbell_head,
  input  logic [15:0]   ring_cfg_sq_head,
  input  logic [15:0]   ring_cfg_cq_tail,
  input  logic          host_fe_desc_valid,
  output logic          fe_host_desc_ready,
  input  pnf_desc_t     host_fe_desc,
  output logic          fe_host_cqe_valid,
  input  logic          host_fe_cqe_ready,
  output pnf_cqe_t      fe_host_cqe,
  input  logic          host_fe_free_valid,
  input  logic [TAG_W-1:0] host_fe_free_tag,

  // host memory, data mover client
  output logic            dmover_hmem_ar_valid,
  input  logic            hmem_dmover_ar_ready,
  output pnf_hmem_req_t   dmover_hmem_ar,
  input  logic            hmem_dmover_r_valid,
  output logic            dmover_hmem_r_ready,
  input  pnf_hmem_rdata_t hmem_dmover_r,
  output logic            dmover_hmem_aw_valid,
  input  logic            hmem_dmover_aw_ready,
  output pnf_hmem_req_t   dmover_hmem_aw,
  output logic            dmover_hmem_w_valid,
  input  logic            hmem_dmover_w_ready,
  output pnf_hmem_wdata_t dmover_hmem_w,
  input  logic            hmem_dmover_b_valid,
  output logic            dmover_hmem_b_ready,
  input  pnf_hmem_wresp_t hmem_dmover_b,

  output logic irq,

  // phy, one group per channel
  output logic          [NUM_CH-1:0][NUM_CE-1:0]  phy_ce_n,
  output logic          [NUM_CH-1:0]              phy_cle,
  output logic          [NUM_CH-1:0]              phy_ale,
  output logic          [NUM_CH-1:0]              phy_we_n,
  output logic          [NUM_CH-1:0]              phy_re_n,
  output logic          [NUM_CH-1:0]              phy_wp_n,
  output logic          [NUM_CH-1:0]              phy_dq_oe,
  output logic          [NUM_CH-1:0][DQ_W-1:0]    phy_dq_out,
  output logic          [NUM_CH-1:0]              phy_dq_out_valid,
  input  logic          [NUM_CH-1:0][DQ_W-1:0]    phy_dq_in,
  input  logic          [NUM_CH-1:0]              phy_dq_in_valid,
  input  logic          [NUM_CH-1:0][NUM_CE-1:0]  phy_rb_n,
  output logic          [NUM_CH-1:0][EPOCH_W-1:0] phy_epoch,
  output pnf_cyc_type_e [NUM_CH-1:0]              phy_cyc_type,
  output logic          [NUM_CH-1:0][1:0]         phy_phase,
  output logic          [NUM_CH-1:0]              phy_phase_start
);

  // configuration fan-out
  pnf_irq_cfg_t                                  cfg_irq;
  logic                                          cfg_irq_clear;
  logic                                          fe_cfg_irq_status;
  logic             [8:0]                        fe_cfg_tags_free;
  logic             [NUM_CH-1:0]                 cfg_ch_offline;
  logic             [NUM_CH-1:0]                 cfg_ch_abort;
  logic             [NUM_CH-1:0][NUM_CE-1:0]     cfg_ch_ce_enable;
  logic             [NUM_CH-1:0]                 cfg_ch_wp;
  logic             [NUM_CH-1:0][EPOCH_W-1:0]    cfg_ch_epoch;
  pnf_profile_t     [NUM_CH-1:0][1:0]            cfg_ch_profile;
  pnf_entry_table_t [NUM_CH-1:0][1:0]            cfg_ch_entries;
  logic [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0]      cfg_ch_retry_len;
  pnf_ldpc_cfg_t    [NUM_CH-1:0][1:0]            cfg_ch_ldpc;
  logic             [NUM_CH-1:0]                 seq_init_done;
  logic             [NUM_CH-1:0]                 seq_cfg_mi_req;
  logic             [NUM_CH-1:0]                 seq_cfg_mi_bank;
  logic             [NUM_CH-1:0][SEQ_PC_W-1:0]   seq_cfg_mi_pc;
  logic             [NUM_CH-1:0][31:0]           cfg_seq_mi_data;
  logic             [NUM_CH-1:0]                 seq_cfg_retry_req;
  logic             [NUM_CH-1:0]                 seq_cfg_retry_soft;
  logic             [NUM_CH-1:0]                 seq_cfg_retry_bank;
  logic             [NUM_CH-1:0][CLUN_W-1:0]     seq_cfg_retry_lun;
  logic             [NUM_CH-1:0][RETRY_STEP_W-1:0] seq_cfg_retry_step;
  logic             [NUM_CH-1:0][31:0]           cfg_seq_retry_data;
  logic             [NUM_CH-1:0][1:0]            sched_cfg_bank_busy;
  logic             [NUM_CH-1:0]                 sched_cfg_sweep_busy;
  pnf_lun_limits_t  [NUM_LUNS-1:0]               cfg_lun_limits;
  logic             [NUM_LUNS-1:0]               cfg_lun_clear_failed;
  logic             [NUM_LUNS-1:0]               sched_cfg_lun_failed;
  logic             [NUM_LUNS-1:0][15:0]         cmpl_cfg_err_count;
  logic             [NUM_LUNS-1:0][15:0]         cmpl_cfg_soft_count;

  // front end
  logic             fe_sched_valid;
  logic             sched_fe_ready;
  pnf_sched_entry_t fe_sched_entry;
  logic             fe_cmpl_valid;
  logic             cmpl_fe_ready;
  pnf_done_t        fe_cmpl_done;
  logic             cmpl_fe_rec_valid;
  logic             fe_cmpl_rec_ready;
  pnf_cmpl_rec_t    cmpl_fe_rec;
  logic             dmover_fe_desc_valid;
  logic             fe_dmover_desc_ready;
  logic [TAG_W-1:0] dmover_fe_desc_tag;
  logic             fe_dmover_desc_rvalid;
  pnf_desc_t        fe_dmover_desc;

  // scheduler and channels
  logic         [NUM_CH-1:0] sched_seq_valid;
  logic         [NUM_CH-1:0] seq_sched_ready;
  pnf_seq_op_t  [NUM_CH-1:0] sched_seq_op;
  logic         [NUM_CH-1:0] seq_evt_valid;
  logic         [NUM_CH-1:0] seq_evt_ready;
  pnf_seq_evt_t [NUM_CH-1:0] seq_evt;
  logic         [NUM_CH-1:0] seq_sched_evt_valid;
  logic         [NUM_CH-1:0] sched_seq_evt_ready;
  logic         [NUM_CH-1:0] seq_cmpl_evt_valid;
  logic         [NUM_CH-1:0] cmpl_seq_evt_ready;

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
  logic            sched_cmpl_valid;
  logic            cmpl_sched_ready;
  pnf_done_t       sched_cmpl_done;

  logic            [NUM_CH-1:0] seq_dmover_evt_valid;
  logic            [NUM_CH-1:0] dmover_seq_evt_ready;
  pnf_seq_dm_evt_t [NUM_CH-1:0] seq_dmover_evt;

  // ecc and recovery
  logic             dmover_enc_job_valid;
  logic             enc_dmover_job_ready;
  pnf_ecc_job_t     dmover_enc_job;
  logic             enc_dmover_done_valid;
  logic             dmover_enc_done_ready;
  pnf_ecc_job_t     enc_dmover_done;
  logic             dmover_dec_job_valid;
  logic             dec_dmover_job_ready;
  pnf_ecc_job_t     dmover_dec_job;
  logic             dec_dmover_result_valid;
  logic             dmover_dec_result_ready;
  pnf_dec_result_t  dec_dmover_result;
  logic             dmover_ldpc_job_valid;
  logic             ldpc_dmover_job_ready;
  pnf_ldpc_job_t    dmover_ldpc_job;
  logic             ldpc_dmover_result_valid;
  logic             dmover_ldpc_result_ready;
  pnf_ldpc_result_t ldpc_dmover_result;
  logic             dmover_rrm_page_valid;
  logic             rrm_dmover_page_ready;
  pnf_page_result_t dmover_rrm_page;
  logic             rrm_dmover_final_valid;
  logic             dmover_rrm_final_ready;
  pnf_read_final_t  rrm_dmover_final;
  logic             dmover_cmpl_valid;
  logic             cmpl_dmover_ready;
  pnf_done_t        dmover_cmpl_done;

  // soft store
  logic              [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req;
  logic              [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant;
  logic                                            ldpc_soft_comb_valid;
  logic                                            soft_ldpc_comb_ready;
  pnf_ldpc_job_t                                   ldpc_soft_comb;
  logic                                            soft_ldpc_comb_done_valid;
  logic                                            ldpc_soft_comb_done_ready;
  pnf_ldpc_result_t                                soft_ldpc_comb_done;
  logic                                            soft_ldpc_pbuf_valid;
  logic                                            ldpc_soft_pbuf_ready;
  logic              [CH_W-1:0]                    soft_ldpc_pbuf_ch;
  pnf_pbuf_req_t                                   soft_ldpc_pbuf_req;
  logic                                            ldpc_soft_pbuf_rvalid;
  logic              [WORD_BITS-1:0]               ldpc_soft_pbuf_rdata;
  logic                                            rrm_soft_dec_valid;
  logic                                            soft_rrm_dec_ready;
  pnf_soft_dec_cmd_t                               rrm_soft_dec;
  logic                                            soft_ldpc_job_valid;
  logic                                            ldpc_soft_job_ready;
  pnf_ldpc_job_t                                   soft_ldpc_job;
  logic              [NUM_DEC-1:0]                 ldpc_soft_load_valid;
  logic              [NUM_DEC-1:0]                 soft_ldpc_load_ready;
  logic              [NUM_DEC-1:0][SLOT_W-1:0]     ldpc_soft_load_slot;
  logic              [NUM_DEC-1:0]                 soft_ldpc_word_valid;
  logic              [WORD_BITS-1:0]               soft_ldpc_word;

  // page buffer ports, the decoder port shared by both pools
  logic          [NUM_CH-1:0]                bch_arb_valid;
  logic          [NUM_CH-1:0]                arb_bch_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                bch_arb_req;
  logic          [NUM_CH-1:0]                arb_bch_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] arb_bch_rdata;
  logic          [NUM_CH-1:0]                ldpc_arb_valid;
  logic          [NUM_CH-1:0]                arb_ldpc_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                ldpc_arb_req;
  logic          [NUM_CH-1:0]                arb_ldpc_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] arb_ldpc_rdata;
  logic          [NUM_CH-1:0]                dec_pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_dec_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                dec_pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_dec_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dec_rdata;
  logic          [NUM_CH-1:0]                enc_pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_enc_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                enc_pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_enc_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_enc_rdata;
  logic          [NUM_CH-1:0]                dmover_pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_dmover_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                dmover_pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_dmover_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dmover_rdata;

  pnf_cfg #(
    .NUM_CH(NUM_CH),
    .NUM_CE(NUM_CE)
  ) u_cfg (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awprot        (s_axil_awprot),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arprot        (s_axil_arprot),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .cfg_init_done        (cfg_init_done),
    .cfg_ring             (cfg_ring),
    .cfg_sq_doorbell_valid(cfg_sq_doorbell_valid),
    .cfg_sq_doorbell_tail (cfg_sq_doorbell_tail),
    .cfg_cq_doorbell_valid(cfg_cq_doorbell_valid),
    .cfg_cq_doorbell_head (cfg_cq_doorbell_head),
    .ring_cfg_sq_head     (ring_cfg_sq_head),
    .ring_cfg_cq_tail     (ring_cfg_cq_tail),
    .cfg_irq              (cfg_irq),
    .cfg_irq_clear        (cfg_irq_clear),
    .fe_cfg_irq_status    (fe_cfg_irq_status),
    .fe_cfg_tags_free     (fe_cfg_tags_free),
    .cfg_ch_offline       (cfg_ch_offline),
    .cfg_ch_abort         (cfg_ch_abort),
    .cfg_ch_ce_enable     (cfg_ch_ce_enable),
    .cfg_ch_wp            (cfg_ch_wp),
    .cfg_ch_epoch         (cfg_ch_epoch),
    .cfg_ch_profile       (cfg_ch_profile),
    .cfg_ch_entries       (cfg_ch_entries),
    .cfg_ch_retry_len     (cfg_ch_retry_len),
    .cfg_ch_ldpc          (cfg_ch_ldpc),
    .seq_cfg_init_done    (seq_init_done),
    .seq_cfg_mi_req       (seq_cfg_mi_req),
    .seq_cfg_mi_bank      (seq_cfg_mi_bank),
    .seq_cfg_mi_pc        (seq_cfg_mi_pc),
    .cfg_seq_mi_data      (cfg_seq_mi_data),
    .seq_cfg_retry_req    (seq_cfg_retry_req),
    .seq_cfg_retry_soft   (seq_cfg_retry_soft),
    .seq_cfg_retry_bank   (seq_cfg_retry_bank),
    .seq_cfg_retry_lun    (seq_cfg_retry_lun),
    .seq_cfg_retry_step   (seq_cfg_retry_step),
    .cfg_seq_retry_data   (cfg_seq_retry_data),
    .sched_cfg_bank_busy  (sched_cfg_bank_busy),
    .sched_cfg_sweep_busy (sched_cfg_sweep_busy),
    .cfg_lun_limits       (cfg_lun_limits),
    .cfg_lun_clear_failed (cfg_lun_clear_failed),
    .sched_cfg_lun_failed (sched_cfg_lun_failed),
    .cmpl_cfg_err_count   (cmpl_cfg_err_count),
    .cmpl_cfg_soft_count  (cmpl_cfg_soft_count)
  );

  pnf_fe #(
    .NUM_CH(NUM_CH),
    .NUM_CE(NUM_CE)
  ) u_fe (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_fe_desc_valid   (host_fe_desc_valid),
    .fe_host_desc_ready   (fe_host_desc_ready),
    .host_fe_desc         (host_fe_desc),
    .fe_host_cqe_valid    (fe_host_cqe_valid),
    .host_fe_cqe_ready    (host_fe_cqe_ready),
    .fe_host_cqe          (fe_host_cqe),
    .host_fe_free_valid   (host_fe_free_valid),
    .host_fe_free_tag     (host_fe_free_tag),
    .fe_sched_valid       (fe_sched_valid),
    .sched_fe_ready       (sched_fe_ready),
    .fe_sched_entry       (fe_sched_entry),
    .fe_cmpl_valid        (fe_cmpl_valid),
    .cmpl_fe_ready        (cmpl_fe_ready),
    .fe_cmpl_done         (fe_cmpl_done),
    .cmpl_fe_rec_valid    (cmpl_fe_rec_valid),
    .fe_cmpl_rec_ready    (fe_cmpl_rec_ready),
    .cmpl_fe_rec          (cmpl_fe_rec),
    .dmover_fe_desc_valid (dmover_fe_desc_valid),
    .fe_dmover_desc_ready (fe_dmover_desc_ready),
    .dmover_fe_desc_tag   (dmover_fe_desc_tag),
    .fe_dmover_desc_rvalid(fe_dmover_desc_rvalid),
    .fe_dmover_desc       (fe_dmover_desc),
    .cfg_init_done        (cfg_init_done),
    .cfg_ch_offline       (cfg_ch_offline),
    .cfg_ch_ce_enable     (cfg_ch_ce_enable),
    .cfg_irq              (cfg_irq),
    .cfg_irq_clear        (cfg_irq_clear),
    .fe_cfg_irq_status    (fe_cfg_irq_status),
    .fe_cfg_tags_free     (fe_cfg_tags_free),
    .host_fe_error        (ring_cfg_sq_head[15] | ring_cfg_cq_tail[15]),
    .irq                  (irq)
  );

  pnf_sched #(
    .NUM_CH(NUM_CH),
    .NUM_CE(NUM_CE)
  ) u_sched (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .fe_sched_valid            (fe_sched_valid),
    .sched_fe_ready            (sched_fe_ready),
    .fe_sched_entry            (fe_sched_entry),
    .sched_seq_valid           (sched_seq_valid),
    .seq_sched_ready           (seq_sched_ready),
    .sched_seq_op              (sched_seq_op),
    .seq_sched_init_done       (seq_init_done),
    .seq_sched_evt_valid       (seq_sched_evt_valid),
    .sched_seq_evt_ready       (sched_seq_evt_ready),
    .seq_sched_evt             (seq_evt),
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
    .sched_cfg_sweep_busy      (sched_cfg_sweep_busy),
    .sched_soft_req            (sched_soft_req),
    .soft_sched_grant          (soft_sched_grant)
  );

  // sequencer events go to the scheduler and the completion unit together
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_evt_fork
    assign seq_sched_evt_valid[ch] = seq_evt_valid[ch] & cmpl_seq_evt_ready[ch];
    assign seq_cmpl_evt_valid[ch] = seq_evt_valid[ch] & sched_seq_evt_ready[ch];
    assign seq_evt_ready[ch] = sched_seq_evt_ready[ch] & cmpl_seq_evt_ready[ch];
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    pnf_chan #(
      .NUM_CE(NUM_CE)
    ) u_chan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_init_done       (cfg_init_done),
      .cfg_profile         (cfg_ch_profile[ch]),
      .cfg_entries         (cfg_ch_entries[ch]),
      .cfg_ce_enable       (cfg_ch_ce_enable[ch]),
      .cfg_wp              (cfg_ch_wp[ch]),
      .seq_cfg_mi_req      (seq_cfg_mi_req[ch]),
      .seq_cfg_mi_bank     (seq_cfg_mi_bank[ch]),
      .seq_cfg_mi_pc       (seq_cfg_mi_pc[ch]),
      .cfg_seq_mi_data     (cfg_seq_mi_data[ch]),
      .seq_cfg_retry_req   (seq_cfg_retry_req[ch]),
      .seq_cfg_retry_soft  (seq_cfg_retry_soft[ch]),
      .seq_cfg_retry_bank  (seq_cfg_retry_bank[ch]),
      .seq_cfg_retry_lun   (seq_cfg_retry_lun[ch]),
      .seq_cfg_retry_step  (seq_cfg_retry_step[ch]),
      .cfg_seq_retry_data  (cfg_seq_retry_data[ch]),
      .seq_init_done       (seq_init_done[ch]),
      .sched_seq_valid     (sched_seq_valid[ch]),
      .seq_sched_ready     (seq_sched_ready[ch]),
      .sched_seq_op        (sched_seq_op[ch]),
      .seq_sched_evt_valid (seq_evt_valid[ch]),
      .sched_seq_evt_ready (seq_evt_ready[ch]),
      .seq_sched_evt       (seq_evt[ch]),
      .seq_dmover_evt_valid(seq_dmover_evt_valid[ch]),
      .dmover_seq_evt_ready(dmover_seq_evt_ready[ch]),
      .seq_dmover_evt      (seq_dmover_evt[ch]),
      .dec_pbuf_valid      (dec_pbuf_valid[ch]),
      .pbuf_dec_ready      (pbuf_dec_ready[ch]),
      .dec_pbuf_req        (dec_pbuf_req[ch]),
      .pbuf_dec_rvalid     (pbuf_dec_rvalid[ch]),
      .pbuf_dec_rdata      (pbuf_dec_rdata[ch]),
      .enc_pbuf_valid      (enc_pbuf_valid[ch]),
      .pbuf_enc_ready      (pbuf_enc_ready[ch]),
      .enc_pbuf_req        (enc_pbuf_req[ch]),
      .pbuf_enc_rvalid     (pbuf_enc_rvalid[ch]),
      .pbuf_enc_rdata      (pbuf_enc_rdata[ch]),
      .dmover_pbuf_valid   (dmover_pbuf_valid[ch]),
      .pbuf_dmover_ready   (pbuf_dmover_ready[ch]),
      .dmover_pbuf_req     (dmover_pbuf_req[ch]),
      .pbuf_dmover_rvalid  (pbuf_dmover_rvalid[ch]),
      .pbuf_dmover_rdata   (pbuf_dmover_rdata[ch]),
      .phy_ce_n            (phy_ce_n[ch]),
      .phy_cle             (phy_cle[ch]),
      .phy_ale             (phy_ale[ch]),
      .phy_we_n            (phy_we_n[ch]),
      .phy_re_n            (phy_re_n[ch]),
      .phy_wp_n            (phy_wp_n[ch]),
      .phy_dq_oe           (phy_dq_oe[ch]),
      .phy_dq_out          (phy_dq_out[ch]),
      .phy_dq_out_valid    (phy_dq_out_valid[ch]),
      .phy_dq_in           (phy_dq_in[ch]),
      .phy_dq_in_valid     (phy_dq_in_valid[ch]),
      .phy_rb_n            (phy_rb_n[ch]),
      .phy_epoch           (phy_epoch[ch]),
      .phy_cyc_type        (phy_cyc_type[ch]),
      .phy_phase           (phy_phase[ch]),
      .phy_phase_start     (phy_phase_start[ch])
    );
  end

  pnf_dmover #(
    .NUM_CH     (NUM_CH),
    .HOST_STREAM(HOST_STREAM)
  ) u_dmover (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sched_dmover_assign_valid (sched_dmover_assign_valid),
    .dmover_sched_assign_ready (dmover_sched_assign_ready),
    .sched_dmover_assign       (sched_dmover_assign),
    .dmover_sched_staged_valid (dmover_sched_staged_valid),
    .sched_dmover_staged_ready (sched_dmover_staged_ready),
    .dmover_sched_staged       (dmover_sched_staged),
    .dmover_sched_release_valid(dmover_sched_release_valid),
    .sched_dmover_release_ready(sched_dmover_release_ready),
    .dmover_sched_release      (dmover_sched_release),
    .seq_dmover_evt_valid      (seq_dmover_evt_valid),
    .dmover_seq_evt_ready      (dmover_seq_evt_ready),
    .seq_dmover_evt            (seq_dmover_evt),
    .dmover_fe_desc_valid      (dmover_fe_desc_valid),
    .fe_dmover_desc_ready      (fe_dmover_desc_ready),
    .dmover_fe_desc_tag        (dmover_fe_desc_tag),
    .fe_dmover_desc_rvalid     (fe_dmover_desc_rvalid),
    .fe_dmover_desc            (fe_dmover_desc),
    .dmover_enc_job_valid      (dmover_enc_job_valid),
    .enc_dmover_job_ready      (enc_dmover_job_ready),
    .dmover_enc_job            (dmover_enc_job),
    .enc_dmover_done_valid     (enc_dmover_done_valid),
    .dmover_enc_done_ready     (dmover_enc_done_ready),
    .enc_dmover_done           (enc_dmover_done),
    .dmover_dec_job_valid      (dmover_dec_job_valid),
    .dec_dmover_job_ready      (dec_dmover_job_ready),
    .dmover_dec_job            (dmover_dec_job),
    .dec_dmover_result_valid   (dec_dmover_result_valid),
    .dmover_dec_result_ready   (dmover_dec_result_ready),
    .dec_dmover_result         (dec_dmover_result),
    .dmover_ldpc_job_valid     (dmover_ldpc_job_valid),
    .ldpc_dmover_job_ready     (ldpc_dmover_job_ready),
    .dmover_ldpc_job           (dmover_ldpc_job),
    .ldpc_dmover_result_valid  (ldpc_dmover_result_valid),
    .dmover_ldpc_result_ready  (dmover_ldpc_result_ready),
    .ldpc_dmover_result        (ldpc_dmover_result),
    .cfg_ch_ldpc               (cfg_ch_ldpc),
    .dmover_rrm_page_valid     (dmover_rrm_page_valid),
    .rrm_dmover_page_ready     (rrm_dmover_page_ready),
    .dmover_rrm_page           (dmover_rrm_page),
    .rrm_dmover_final_valid    (rrm_dmover_final_valid),
    .dmover_rrm_final_ready    (dmover_rrm_final_ready),
    .rrm_dmover_final          (rrm_dmover_final),
    .dmover_cmpl_valid         (dmover_cmpl_valid),
    .cmpl_dmover_ready         (cmpl_dmover_ready),
    .dmover_cmpl_done          (dmover_cmpl_done),
    .dmover_pbuf_valid         (dmover_pbuf_valid),
    .pbuf_dmover_ready         (pbuf_dmover_ready),
    .dmover_pbuf_req           (dmover_pbuf_req),
    .pbuf_dmover_rvalid        (pbuf_dmover_rvalid),
    .pbuf_dmover_rdata         (pbuf_dmover_rdata),
    .dmover_hmem_ar_valid      (dmover_hmem_ar_valid),
    .hmem_dmover_ar_ready      (hmem_dmover_ar_ready),
    .dmover_hmem_ar            (dmover_hmem_ar),
    .hmem_dmover_r_valid       (hmem_dmover_r_valid),
    .dmover_hmem_r_ready       (dmover_hmem_r_ready),
    .hmem_dmover_r             (hmem_dmover_r),
    .dmover_hmem_aw_valid      (dmover_hmem_aw_valid),
    .hmem_dmover_aw_ready      (hmem_dmover_aw_ready),
    .dmover_hmem_aw            (dmover_hmem_aw),
    .dmover_hmem_w_valid       (dmover_hmem_w_valid),
    .hmem_dmover_w_ready       (hmem_dmover_w_ready),
    .dmover_hmem_w             (dmover_hmem_w),
    .hmem_dmover_b_valid       (hmem_dmover_b_valid),
    .dmover_hmem_b_ready       (dmover_hmem_b_ready),
    .hmem_dmover_b             (hmem_dmover_b)
  );

  pnf_bch_enc_pool #(
    .NUM_CH(NUM_CH),
    .NUM_ENCODERS(NUM_ENC)
  ) u_enc_pool (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dmover_enc_job_valid (dmover_enc_job_valid),
    .enc_dmover_job_ready (enc_dmover_job_ready),
    .dmover_enc_job       (dmover_enc_job),
    .enc_dmover_done_valid(enc_dmover_done_valid),
    .dmover_enc_done_ready(dmover_enc_done_ready),
    .enc_dmover_done      (enc_dmover_done),
    .enc_pbuf_valid       (enc_pbuf_valid),
    .pbuf_enc_ready       (pbuf_enc_ready),
    .enc_pbuf_req         (enc_pbuf_req),
    .pbuf_enc_rvalid      (pbuf_enc_rvalid),
    .pbuf_enc_rdata       (pbuf_enc_rdata)
  );

  pnf_bch_dec_pool #(
    .NUM_CH(NUM_CH),
    .NUM_DECODERS(NUM_DEC)
  ) u_dec_pool (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dmover_dec_job_valid   (dmover_dec_job_valid),
    .dec_dmover_job_ready   (dec_dmover_job_ready),
    .dmover_dec_job         (dmover_dec_job),
    .dec_dmover_result_valid(dec_dmover_result_valid),
    .dmover_dec_result_ready(dmover_dec_result_ready),
    .dec_dmover_result      (dec_dmover_result),
    .dec_pbuf_valid         (bch_arb_valid),
    .pbuf_dec_ready         (arb_bch_ready),
    .dec_pbuf_req           (bch_arb_req),
    .pbuf_dec_rvalid        (arb_bch_rvalid),
    .pbuf_dec_rdata         (arb_bch_rdata)
  );

  pnf_ldpc_dec_pool #(
    .NUM_CH      (NUM_CH),
    .NUM_DECODERS(NUM_DEC)
  ) u_ldpc_pool (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dmover_ldpc_job_valid   (dmover_ldpc_job_valid),
    .ldpc_dmover_job_ready   (ldpc_dmover_job_ready),
    .dmover_ldpc_job         (dmover_ldpc_job),
    .ldpc_dmover_result_valid(ldpc_dmover_result_valid),
    .dmover_ldpc_result_ready(dmover_ldpc_result_ready),
    .ldpc_dmover_result      (ldpc_dmover_result),
    .ldpc_pbuf_valid         (ldpc_arb_valid),
    .pbuf_ldpc_ready         (arb_ldpc_ready),
    .ldpc_pbuf_req           (ldpc_arb_req),
    .pbuf_ldpc_rvalid        (arb_ldpc_rvalid),
    .pbuf_ldpc_rdata         (arb_ldpc_rdata),
    .ldpc_soft_comb_valid     (ldpc_soft_comb_valid),
    .soft_ldpc_comb_ready     (soft_ldpc_comb_ready),
    .ldpc_soft_comb           (ldpc_soft_comb),
    .soft_ldpc_comb_done_valid(soft_ldpc_comb_done_valid),
    .ldpc_soft_comb_done_ready(ldpc_soft_comb_done_ready),
    .soft_ldpc_comb_done      (soft_ldpc_comb_done),
    .soft_ldpc_pbuf_valid     (soft_ldpc_pbuf_valid),
    .ldpc_soft_pbuf_ready     (ldpc_soft_pbuf_ready),
    .soft_ldpc_pbuf_ch        (soft_ldpc_pbuf_ch),
    .soft_ldpc_pbuf_req       (soft_ldpc_pbuf_req),
    .ldpc_soft_pbuf_rvalid    (ldpc_soft_pbuf_rvalid),
    .ldpc_soft_pbuf_rdata     (ldpc_soft_pbuf_rdata),
    .soft_ldpc_job_valid      (soft_ldpc_job_valid),
    .ldpc_soft_job_ready      (ldpc_soft_job_ready),
    .soft_ldpc_job            (soft_ldpc_job),
    .ldpc_soft_load_valid     (ldpc_soft_load_valid),
    .soft_ldpc_load_ready     (soft_ldpc_load_ready),
    .ldpc_soft_load_slot      (ldpc_soft_load_slot),
    .soft_ldpc_word_valid     (soft_ldpc_word_valid),
    .soft_ldpc_word           (soft_ldpc_word)
  );

  pnf_ldpc_soft #(
    .NUM_CH      (NUM_CH),
    .NUM_DECODERS(NUM_DEC)
  ) u_ldpc_soft (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .sched_soft_req           (sched_soft_req),
    .soft_sched_grant         (soft_sched_grant),
    .rrm_final_fire           (rrm_dmover_final_valid && dmover_rrm_final_ready),
    .rrm_final                (rrm_dmover_final),
    .dmover_release_fire      (dmover_sched_release_valid && sched_dmover_release_ready),
    .dmover_release           (dmover_sched_release),
    .ldpc_soft_comb_valid     (ldpc_soft_comb_valid),
    .soft_ldpc_comb_ready     (soft_ldpc_comb_ready),
    .ldpc_soft_comb           (ldpc_soft_comb),
    .soft_ldpc_comb_done_valid(soft_ldpc_comb_done_valid),
    .ldpc_soft_comb_done_ready(ldpc_soft_comb_done_ready),
    .soft_ldpc_comb_done      (soft_ldpc_comb_done),
    .soft_ldpc_pbuf_valid     (soft_ldpc_pbuf_valid),
    .ldpc_soft_pbuf_ready     (ldpc_soft_pbuf_ready),
    .soft_ldpc_pbuf_ch        (soft_ldpc_pbuf_ch),
    .soft_ldpc_pbuf_req       (soft_ldpc_pbuf_req),
    .ldpc_soft_pbuf_rvalid    (ldpc_soft_pbuf_rvalid),
    .ldpc_soft_pbuf_rdata     (ldpc_soft_pbuf_rdata),
    .rrm_soft_dec_valid       (rrm_soft_dec_valid),
    .soft_rrm_dec_ready       (soft_rrm_dec_ready),
    .rrm_soft_dec             (rrm_soft_dec),
    .soft_ldpc_job_valid      (soft_ldpc_job_valid),
    .ldpc_soft_job_ready      (ldpc_soft_job_ready),
    .soft_ldpc_job            (soft_ldpc_job),
    .ldpc_soft_load_valid     (ldpc_soft_load_valid),
    .soft_ldpc_load_ready     (soft_ldpc_load_ready),
    .ldpc_soft_load_slot      (ldpc_soft_load_slot),
    .soft_ldpc_word_valid     (soft_ldpc_word_valid),
    .soft_ldpc_word           (soft_ldpc_word)
  );

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_dec_arb
    pnf_dec_port_arb u_dec_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .bch_arb_valid  (bch_arb_valid[ch]),
      .arb_bch_ready  (arb_bch_ready[ch]),
      .bch_arb_req    (bch_arb_req[ch]),
      .arb_bch_rvalid (arb_bch_rvalid[ch]),
      .arb_bch_rdata  (arb_bch_rdata[ch]),
      .ldpc_arb_valid (ldpc_arb_valid[ch]),
      .arb_ldpc_ready (arb_ldpc_ready[ch]),
      .ldpc_arb_req   (ldpc_arb_req[ch]),
      .arb_ldpc_rvalid(arb_ldpc_rvalid[ch]),
      .arb_ldpc_rdata (arb_ldpc_rdata[ch]),
      .arb_pbuf_valid (dec_pbuf_valid[ch]),
      .pbuf_arb_ready (pbuf_dec_ready[ch]),
      .arb_pbuf_req   (dec_pbuf_req[ch]),
      .pbuf_arb_rvalid(pbuf_dec_rvalid[ch]),
      .pbuf_arb_rdata (pbuf_dec_rdata[ch])
    );
  end

  pnf_rrm #(
    .NUM_CH(NUM_CH)
  ) u_rrm (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dmover_rrm_page_valid (dmover_rrm_page_valid),
    .rrm_dmover_page_ready (rrm_dmover_page_ready),
    .dmover_rrm_page       (dmover_rrm_page),
    .rrm_dmover_final_valid(rrm_dmover_final_valid),
    .dmover_rrm_final_ready(dmover_rrm_final_ready),
    .rrm_dmover_final      (rrm_dmover_final),
    .rrm_sched_retry_valid (rrm_sched_retry_valid),
    .sched_rrm_retry_ready (sched_rrm_retry_ready),
    .rrm_sched_retry       (rrm_sched_retry),
    .rrm_sched_final_valid (rrm_sched_final_valid),
    .sched_rrm_final_ready (sched_rrm_final_ready),
    .rrm_sched_final       (rrm_sched_final),
    .rrm_soft_dec_valid    (rrm_soft_dec_valid),
    .soft_rrm_dec_ready    (soft_rrm_dec_ready),
    .rrm_soft_dec          (rrm_soft_dec),
    .cfg_ch_retry_len      (cfg_ch_retry_len),
    .cfg_ch_ldpc           (cfg_ch_ldpc)
  );

  pnf_cmpl #(
    .NUM_CH(NUM_CH)
  ) u_cmpl (
    .clk               (clk),
    .rst_n             (rst_n),
    .fe_cmpl_valid     (fe_cmpl_valid),
    .cmpl_fe_ready     (cmpl_fe_ready),
    .fe_cmpl_done      (fe_cmpl_done),
    .sched_cmpl_valid  (sched_cmpl_valid),
    .cmpl_sched_ready  (cmpl_sched_ready),
    .sched_cmpl_done   (sched_cmpl_done),
    .seq_cmpl_evt_valid(seq_cmpl_evt_valid),
    .cmpl_seq_evt_ready(cmpl_seq_evt_ready),
    .seq_cmpl_evt      (seq_evt),
    .dmover_cmpl_valid (dmover_cmpl_valid),
    .cmpl_dmover_ready (cmpl_dmover_ready),
    .dmover_cmpl_done  (dmover_cmpl_done),
    .cmpl_fe_rec_valid (cmpl_fe_rec_valid),
    .fe_cmpl_rec_ready (fe_cmpl_rec_ready),
    .cmpl_fe_rec       (cmpl_fe_rec),
    .cmpl_cfg_err_count(cmpl_cfg_err_count),
    .cmpl_cfg_soft_count(cmpl_cfg_soft_count)
  );

endmodule
