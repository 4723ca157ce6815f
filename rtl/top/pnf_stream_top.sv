module pnf_stream_top
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = STREAM_NUM_CH,
  parameter int unsigned NUM_CE = STREAM_NUM_CE,
  parameter int unsigned NUM_DEC = STREAM_NUM_DEC,
  localparam int unsigned DESC_BITS = $bits(pnf_desc_t),
  localparam int unsigned CQE_BITS = $bits(pnf_cqe_t),
  localparam int unsigned TUSER_W = TAG_W + 1 + SLOT_W
) (
  input  logic clk,
  input  logic rst_n,

  // configuration slave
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

  // command stream
  input  logic                 s_cmd_tvalid,
  output logic                 s_cmd_tready,
  input  logic [DESC_BITS-1:0] s_cmd_tdata,

  // write-data stream
  input  logic                 s_wdata_tvalid,
  output logic                 s_wdata_tready,
  input  logic [WORD_BITS-1:0] s_wdata_tdata,
  input  logic                 s_wdata_tlast,

  // read-data stream
  output logic                 m_rdata_tvalid,
  input  logic                 m_rdata_tready,
  output logic [WORD_BITS-1:0] m_rdata_tdata,
  output logic [TUSER_W-1:0]   m_rdata_tuser,
  output logic                 m_rdata_tlast,

  // completion stream
  output logic                m_cmpl_tvalid,
  input  logic                m_cmpl_tready,
  output logic [CQE_BITS-1:0] m_cmpl_tdata,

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

  logic            cfg_init_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // the ring registers have no user in this build
  pnf_ring_cfg_t   cfg_ring;
  logic            cfg_sq_doorbell_valid;
  logic [15:0]     cfg_sq_doorbell_tail;
  logic            cfg_cq_doorbell_valid;
  logic [15:0]     cfg_cq_doorbell_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            stream_fe_desc_valid;
  logic            fe_stream_desc_ready;
  pnf_desc_t       stream_fe_desc;
  logic            fe_stream_cqe_valid;
  logic            stream_fe_cqe_ready;
  pnf_cqe_t        fe_stream_cqe;
  logic            stream_fe_free_valid;
  logic [TAG_W-1:0] stream_fe_free_tag;
  logic            dmover_hmem_ar_valid;
  logic            hmem_dmover_ar_ready;
  pnf_hmem_req_t   dmover_hmem_ar;
  logic            hmem_dmover_r_valid;
  logic            dmover_hmem_r_ready;
  pnf_hmem_rdata_t hmem_dmover_r;
  logic            dmover_hmem_aw_valid;
  logic            hmem_dmover_aw_ready;
  pnf_hmem_req_t   dmover_hmem_aw;
  logic            dmover_hmem_w_valid;
  logic            hmem_dmover_w_ready;
  pnf_hmem_wdata_t dmover_hmem_w;
  logic            hmem_dmover_b_valid;
  logic            dmover_hmem_b_ready;
  pnf_hmem_wresp_t hmem_dmover_b;

  pnf_core #(
    .NUM_CH     (NUM_CH),
    .NUM_CE     (NUM_CE),
    .NUM_DEC    (NUM_DEC),
    .HOST_STREAM(1'b1)
  ) u_core (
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
    .ring_cfg_sq_head     (16'd0),
    .ring_cfg_cq_tail     (16'd0),
    .host_fe_desc_valid   (stream_fe_desc_valid),
    .fe_host_desc_ready   (fe_stream_desc_ready),
    .host_fe_desc         (stream_fe_desc),
    .fe_host_cqe_valid    (fe_stream_cqe_valid),
    .host_fe_cqe_ready    (stream_fe_cqe_ready),
    .fe_host_cqe          (fe_stream_cqe),
    .host_fe_free_valid   (stream_fe_free_valid),
    .host_fe_free_tag     (stream_fe_free_tag),
    .dmover_hmem_ar_valid (dmover_hmem_ar_valid),
    .hmem_dmover_ar_ready (hmem_dmover_ar_ready),
    .dmover_hmem_ar       (dmover_hmem_ar),
    .hmem_dmover_r_valid  (hmem_dmover_r_valid),
    .dmover_hmem_r_ready  (dmover_hmem_r_ready),
    .hmem_dmover_r        (hmem_dmover_r),
    .dmover_hmem_aw_valid (dmover_hmem_aw_valid),
    .hmem_dmover_aw_ready (hmem_dmover_aw_ready),
    .dmover_hmem_aw       (dmover_hmem_aw),
    .dmover_hmem_w_valid  (dmover_hmem_w_valid),
    .hmem_dmover_w_ready  (hmem_dmover_w_ready),
    .dmover_hmem_w        (dmover_hmem_w),
    .hmem_dmover_b_valid  (hmem_dmover_b_valid),
    .dmover_hmem_b_ready  (dmover_hmem_b_ready),
    .hmem_dmover_b        (hmem_dmover_b),
    .irq                  (irq),
    .phy_ce_n             (phy_ce_n),
    .phy_cle              (phy_cle),
    .phy_ale              (phy_ale),
    .phy_we_n             (phy_we_n),
    .phy_re_n             (phy_re_n),
    .phy_wp_n             (phy_wp_n),
    .phy_dq_oe            (phy_dq_oe),
    .phy_dq_out           (phy_dq_out),
    .phy_dq_out_valid     (phy_dq_out_valid),
    .phy_dq_in            (phy_dq_in),
    .phy_dq_in_valid      (phy_dq_in_valid),
    .phy_rb_n             (phy_rb_n),
    .phy_epoch            (phy_epoch),
    .phy_cyc_type         (phy_cyc_type),
    .phy_phase            (phy_phase),
    .phy_phase_start      (phy_phase_start)
  );

  pnf_stream_if #(
    .MAX_PAGES(NUM_CH * BUFS_PER_CH)
  ) u_stream_if (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_init_done       (cfg_init_done),
    .s_cmd_tvalid        (s_cmd_tvalid),
    .s_cmd_tready        (s_cmd_tready),
    .s_cmd_tdata         (s_cmd_tdata),
    .s_wdata_tvalid      (s_wdata_tvalid),
    .s_wdata_tready      (s_wdata_tready),
    .s_wdata_tdata       (s_wdata_tdata),
    .s_wdata_tlast       (s_wdata_tlast),
    .m_rdata_tvalid      (m_rdata_tvalid),
    .m_rdata_tready      (m_rdata_tready),
    .m_rdata_tdata       (m_rdata_tdata),
    .m_rdata_tuser       (m_rdata_tuser),
    .m_rdata_tlast       (m_rdata_tlast),
    .m_cmpl_tvalid       (m_cmpl_tvalid),
    .m_cmpl_tready       (m_cmpl_tready),
    .m_cmpl_tdata        (m_cmpl_tdata),
    .host_fe_desc_valid  (stream_fe_desc_valid),
    .fe_host_desc_ready  (fe_stream_desc_ready),
    .host_fe_desc        (stream_fe_desc),
    .fe_host_cqe_valid   (fe_stream_cqe_valid),
    .host_fe_cqe_ready   (stream_fe_cqe_ready),
    .fe_host_cqe         (fe_stream_cqe),
    .host_fe_free_valid  (stream_fe_free_valid),
    .host_fe_free_tag    (stream_fe_free_tag),
    .dmover_hmem_ar_valid(dmover_hmem_ar_valid),
    .hmem_dmover_ar_ready(hmem_dmover_ar_ready),
    .dmover_hmem_ar      (dmover_hmem_ar),
    .hmem_dmover_r_valid (hmem_dmover_r_valid),
    .dmover_hmem_r_ready (dmover_hmem_r_ready),
    .hmem_dmover_r       (hmem_dmover_r),
    .dmover_hmem_aw_valid(dmover_hmem_aw_valid),
    .hmem_dmover_aw_ready(hmem_dmover_aw_ready),
    .dmover_hmem_aw      (dmover_hmem_aw),
    .dmover_hmem_w_valid (dmover_hmem_w_valid),
    .hmem_dmover_w_ready (hmem_dmover_w_ready),
    .dmover_hmem_w       (dmover_hmem_w),
    .hmem_dmover_b_valid (hmem_dmover_b_valid),
    .dmover_hmem_b_ready (dmover_hmem_b_ready),
    .hmem_dmover_b       (hmem_dmover_b)
  );

endmodule
