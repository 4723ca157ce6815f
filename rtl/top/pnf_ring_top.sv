module pnf_ring_top
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_CE = RING_NUM_CE,
  parameter int unsigned NUM_DEC = RING_NUM_DEC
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

  // host memory master
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [AXI_ID_W-1:0]   m_axi_awid,
  output logic [HADDR_W-1:0]    m_axi_awaddr,
  output logic [AXI_LEN_W-1:0]  m_axi_awlen,
  output logic [2:0]            m_axi_awsize,
  output logic [1:0]            m_axi_awburst,
  output logic [3:0]            m_axi_awcache,
  output logic [2:0]            m_axi_awprot,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  output logic [WORD_BITS-1:0]  m_axi_wdata,
  output logic [WORD_BYTES-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  input  logic [AXI_ID_W-1:0]   m_axi_bid,
  input  logic [1:0]            m_axi_bresp,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  output logic [AXI_ID_W-1:0]   m_axi_arid,
  output logic [HADDR_W-1:0]    m_axi_araddr,
  output logic [AXI_LEN_W-1:0]  m_axi_arlen,
  output logic [2:0]            m_axi_arsize,
  output logic [1:0]            m_axi_arburst,
  output logic [3:0]            m_axi_arcache,
  output logic [2:0]            m_axi_arprot,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,
  input  logic [AXI_ID_W-1:0]   m_axi_rid,
  input  logic [WORD_BITS-1:0]  m_axi_rdata,
  input  logic [1:0]            m_axi_rresp,
  input  logic                  m_axi_rlast,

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

  localparam int unsigned CLIENT_RING = 0;
  localparam int unsigned CLIENT_DMOVER = 1;
  localparam int unsigned NUM_CLIENTS = 2;

  logic          cfg_init_done;
  pnf_ring_cfg_t cfg_ring;
  logic          cfg_sq_doorbell_valid;
  logic [15:0]   cfg_sq_doorbell_tail;
  logic          cfg_cq_doorbell_valid;
  logic [15:0]   cfg_cq_doorbell_head;
  logic [15:0]   ring_cfg_sq_head;
  logic [15:0]   ring_cfg_cq_tail;
  logic          ring_fe_desc_valid;
  logic          fe_ring_desc_ready;
  pnf_desc_t     ring_fe_desc;
  logic          fe_ring_cqe_valid;
  logic          ring_fe_cqe_ready;
  pnf_cqe_t      fe_ring_cqe;
  logic          ring_fe_free_valid;
  logic [TAG_W-1:0] ring_fe_free_tag;

  logic            [NUM_CLIENTS-1:0] client_hmem_ar_valid;
  logic            [NUM_CLIENTS-1:0] hmem_client_ar_ready;
  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_ar;
  logic            [NUM_CLIENTS-1:0] hmem_client_r_valid;
  logic            [NUM_CLIENTS-1:0] client_hmem_r_ready;
  pnf_hmem_rdata_t [NUM_CLIENTS-1:0] hmem_client_r;
  logic            [NUM_CLIENTS-1:0] client_hmem_aw_valid;
  logic            [NUM_CLIENTS-1:0] hmem_client_aw_ready;
  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_aw;
  logic            [NUM_CLIENTS-1:0] client_hmem_w_valid;
  logic            [NUM_CLIENTS-1:0] hmem_client_w_ready;
  pnf_hmem_wdata_t [NUM_CLIENTS-1:0] client_hmem_w;
  logic            [NUM_CLIENTS-1:0] hmem_client_b_valid;
  logic            [NUM_CLIENTS-1:0] client_hmem_b_ready;
  pnf_hmem_wresp_t [NUM_CLIENTS-1:0] hmem_client_b;

  pnf_core #(
    .NUM_CH (NUM_CH),
    .NUM_CE (NUM_CE),
    .NUM_DEC(NUM_DEC)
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
    .ring_cfg_sq_head     (ring_cfg_sq_head),
    .ring_cfg_cq_tail     (ring_cfg_cq_tail),
    .host_fe_desc_valid   (ring_fe_desc_valid),
    .fe_host_desc_ready   (fe_ring_desc_ready),
    .host_fe_desc         (ring_fe_desc),
    .fe_host_cqe_valid    (fe_ring_cqe_valid),
    .host_fe_cqe_ready    (ring_fe_cqe_ready),
    .fe_host_cqe          (fe_ring_cqe),
    .host_fe_free_valid   (ring_fe_free_valid),
    .host_fe_free_tag     (ring_fe_free_tag),
    .dmover_hmem_ar_valid (client_hmem_ar_valid[CLIENT_DMOVER]),
    .hmem_dmover_ar_ready (hmem_client_ar_ready[CLIENT_DMOVER]),
    .dmover_hmem_ar       (client_hmem_ar[CLIENT_DMOVER]),
    .hmem_dmover_r_valid  (hmem_client_r_valid[CLIENT_DMOVER]),
    .dmover_hmem_r_ready  (client_hmem_r_ready[CLIENT_DMOVER]),
    .hmem_dmover_r        (hmem_client_r[CLIENT_DMOVER]),
    .dmover_hmem_aw_valid (client_hmem_aw_valid[CLIENT_DMOVER]),
    .hmem_dmover_aw_ready (hmem_client_aw_ready[CLIENT_DMOVER]),
    .dmover_hmem_aw       (client_hmem_aw[CLIENT_DMOVER]),
    .dmover_hmem_w_valid  (client_hmem_w_valid[CLIENT_DMOVER]),
    .hmem_dmover_w_ready  (hmem_client_w_ready[CLIENT_DMOVER]),
    .dmover_hmem_w        (client_hmem_w[CLIENT_DMOVER]),
    .hmem_dmover_b_valid  (hmem_client_b_valid[CLIENT_DMOVER]),
    .dmover_hmem_b_ready  (client_hmem_b_ready[CLIENT_DMOVER]),
    .hmem_dmover_b        (hmem_client_b[CLIENT_DMOVER]),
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

  pnf_ring_if u_ring_if (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_init_done        (cfg_init_done),
    .cfg_ring             (cfg_ring),
    .cfg_sq_doorbell_valid(cfg_sq_doorbell_valid),
    .cfg_sq_doorbell_tail (cfg_sq_doorbell_tail),
    .cfg_cq_doorbell_valid(cfg_cq_doorbell_valid),
    .cfg_cq_doorbell_head (cfg_cq_doorbell_head),
    .ring_cfg_sq_head     (ring_cfg_sq_head),
    .ring_cfg_cq_tail     (ring_cfg_cq_tail),
    .ring_fe_desc_valid   (ring_fe_desc_valid),
    .fe_ring_desc_ready   (fe_ring_desc_ready),
    .ring_fe_desc         (ring_fe_desc),
    .fe_ring_cqe_valid    (fe_ring_cqe_valid),
    .ring_fe_cqe_ready    (ring_fe_cqe_ready),
    .fe_ring_cqe          (fe_ring_cqe),
    .ring_fe_free_valid   (ring_fe_free_valid),
    .ring_fe_free_tag     (ring_fe_free_tag),
    .ring_hmem_ar_valid   (client_hmem_ar_valid[CLIENT_RING]),
    .hmem_ring_ar_ready   (hmem_client_ar_ready[CLIENT_RING]),
    .ring_hmem_ar         (client_hmem_ar[CLIENT_RING]),
    .hmem_ring_r_valid    (hmem_client_r_valid[CLIENT_RING]),
    .ring_hmem_r_ready    (client_hmem_r_ready[CLIENT_RING]),
    .hmem_ring_r          (hmem_client_r[CLIENT_RING]),
    .ring_hmem_aw_valid   (client_hmem_aw_valid[CLIENT_RING]),
    .hmem_ring_aw_ready   (hmem_client_aw_ready[CLIENT_RING]),
    .ring_hmem_aw         (client_hmem_aw[CLIENT_RING]),
    .ring_hmem_w_valid    (client_hmem_w_valid[CLIENT_RING]),
    .hmem_ring_w_ready    (hmem_client_w_ready[CLIENT_RING]),
    .ring_hmem_w          (client_hmem_w[CLIENT_RING]),
    .hmem_ring_b_valid    (hmem_client_b_valid[CLIENT_RING]),
    .ring_hmem_b_ready    (client_hmem_b_ready[CLIENT_RING]),
    .hmem_ring_b          (hmem_client_b[CLIENT_RING])
  );

  pnf_axi_master #(
    .NUM_CLIENTS(NUM_CLIENTS)
  ) u_axi_master (
    .clk                 (clk),
    .rst_n               (rst_n),
    .client_hmem_ar_valid(client_hmem_ar_valid),
    .hmem_client_ar_ready(hmem_client_ar_ready),
    .client_hmem_ar      (client_hmem_ar),
    .hmem_client_r_valid (hmem_client_r_valid),
    .client_hmem_r_ready (client_hmem_r_ready),
    .hmem_client_r       (hmem_client_r),
    .client_hmem_aw_valid(client_hmem_aw_valid),
    .hmem_client_aw_ready(hmem_client_aw_ready),
    .client_hmem_aw      (client_hmem_aw),
    .client_hmem_w_valid (client_hmem_w_valid),
    .hmem_client_w_ready (hmem_client_w_ready),
    .client_hmem_w       (client_hmem_w),
    .hmem_client_b_valid (hmem_client_b_valid),
    .client_hmem_b_ready (client_hmem_b_ready),
    .hmem_client_b       (hmem_client_b),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awcache       (m_axi_awcache),
    .m_axi_awprot        (m_axi_awprot),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_bresp         (m_axi_bresp),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_arcache       (m_axi_arcache),
    .m_axi_arprot        (m_axi_arprot),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rdata         (m_axi_rdata),
    .m_axi_rresp         (m_axi_rresp),
    .m_axi_rlast         (m_axi_rlast)
  );

endmodule
