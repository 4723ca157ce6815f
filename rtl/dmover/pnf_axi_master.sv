module pnf_axi_master
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CLIENTS = 2
) (
  input  logic clk,
  input  logic rst_n,

  // client ports, client 0 has the reserved slots of the ring interface
  input  logic            [NUM_CLIENTS-1:0] client_hmem_ar_valid,
  output logic            [NUM_CLIENTS-1:0] hmem_client_ar_ready,
  input  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_ar,
  output logic            [NUM_CLIENTS-1:0] hmem_client_r_valid,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_r_ready,
  output pnf_hmem_rdata_t [NUM_CLIENTS-1:0] hmem_client_r,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_aw_valid,
  output logic            [NUM_CLIENTS-1:0] hmem_client_aw_ready,
  input  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_aw,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_w_valid,
  output logic            [NUM_CLIENTS-1:0] hmem_client_w_ready,
  input  pnf_hmem_wdata_t [NUM_CLIENTS-1:0] client_hmem_w,
  output logic            [NUM_CLIENTS-1:0] hmem_client_b_valid,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_b_ready,
  output pnf_hmem_wresp_t [NUM_CLIENTS-1:0] hmem_client_b,

  // axi4 master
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
  input  logic                  m_axi_rlast
);
endmodule
