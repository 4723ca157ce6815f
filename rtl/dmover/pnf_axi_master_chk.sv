module pnf_axi_master_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CLIENTS = 2,
  localparam int unsigned CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1
) (
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic            [NUM_CLIENTS-1:0] client_hmem_ar_valid,
  input logic            [NUM_CLIENTS-1:0] hmem_client_ar_ready,
  input pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_ar,
  input logic            [NUM_CLIENTS-1:0] hmem_client_r_valid,
  input logic            [NUM_CLIENTS-1:0] client_hmem_r_ready,
  input pnf_hmem_rdata_t [NUM_CLIENTS-1:0] hmem_client_r,
  input logic            [NUM_CLIENTS-1:0] client_hmem_aw_valid,
  input logic            [NUM_CLIENTS-1:0] hmem_client_aw_ready,
  input pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_aw,
  input logic            [NUM_CLIENTS-1:0] client_hmem_w_valid,
  input logic            [NUM_CLIENTS-1:0] hmem_client_w_ready,
  input pnf_hmem_wdata_t [NUM_CLIENTS-1:0] client_hmem_w,
  input logic            [NUM_CLIENTS-1:0] hmem_client_b_valid,
  input logic            [NUM_CLIENTS-1:0] client_hmem_b_ready,
  input pnf_hmem_wresp_t [NUM_CLIENTS-1:0] hmem_client_b,

  input logic                  m_axi_awvalid,
  input logic                  m_axi_awready,
  input logic [AXI_ID_W-1:0]   m_axi_awid,
  input logic [HADDR_W-1:0]    m_axi_awaddr,
  input logic [AXI_LEN_W-1:0]  m_axi_awlen,
  input logic                  m_axi_wvalid,
  input logic                  m_axi_wready,
  input logic [WORD_BITS-1:0]  m_axi_wdata,
  input logic                  m_axi_wlast,
  input logic                  m_axi_arvalid,
  input logic                  m_axi_arready,
  input logic [AXI_ID_W-1:0]   m_axi_arid,
  input logic [HADDR_W-1:0]    m_axi_araddr,
  input logic [AXI_LEN_W-1:0]  m_axi_arlen,

  input logic                  m_axi_rvalid,
  input logic                  m_axi_rready,
  input logic                  m_axi_bvalid,
  input logic                  m_axi_bready,

  input logic [$clog2(HMEM_MAX_OUTSTANDING + 1)+1:0] slots_total,

  input logic [CLIENT_W-1:0]    r_client,
  input logic [CLIENT_W-1:0]    b_client,
  input logic [NUM_CLIENTS-1:0] rbuf_push_valid,
  input logic [NUM_CLIENTS-1:0] rbuf_push_ready,
  input logic [NUM_CLIENTS-1:0] bbuf_push_ready,
  input logic                   r_direct,
  input logic                   spill_valid_q,
  input logic [CLIENT_W-1:0]    spill_client_q,
  input pnf_hmem_rdata_t        spill_beat_q,
  input logic                   spill_drain
);

  localparam int unsigned BEATS_PER_4K = 4096 / WORD_BYTES;

  function automatic logic crosses_4k(input logic [6:0] first_beat,
                                      input logic [AXI_LEN_W-1:0] len);
    return (32'(first_beat) + 32'(len) + 1) > BEATS_PER_4K;
  endfunction

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    // client requests
    a_ar_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_hmem_ar_valid[c] |-> (client_hmem_ar[c].addr[4:0] == '0));
    a_aw_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_hmem_aw_valid[c] |-> (client_hmem_aw[c].addr[4:0] == '0));
    a_ar_4k :
    assert property (@(posedge clk) disable iff (!rst_n) client_hmem_ar_valid[c] |-> !crosses_4k(
      client_hmem_ar[c].addr[11:5], client_hmem_ar[c].len
    ));
    a_aw_4k :
    assert property (@(posedge clk) disable iff (!rst_n) client_hmem_aw_valid[c] |-> !crosses_4k(
      client_hmem_aw[c].addr[11:5], client_hmem_aw[c].len
    ));
    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_hmem_ar_valid[c] && !hmem_client_ar_ready[c]
      |=> client_hmem_ar_valid[c] && $stable(
      client_hmem_ar[c]
    ));
    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_hmem_aw_valid[c] && !hmem_client_aw_ready[c]
      |=> client_hmem_aw_valid[c] && $stable(
      client_hmem_aw[c]
    ));
    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_hmem_w_valid[c] && !hmem_client_w_ready[c]
      |=> client_hmem_w_valid[c] && $stable(
      client_hmem_w[c]
    ));

    // responses to clients
    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      hmem_client_r_valid[c] && !client_hmem_r_ready[c]
      |=> hmem_client_r_valid[c] && $stable(
      hmem_client_r[c]
    ));
    a_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      hmem_client_b_valid[c] && !client_hmem_b_ready[c]
      |=> hmem_client_b_valid[c] && $stable(
      hmem_client_b[c]
    ));
  end

  // axi side
  a_axi_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready
    |=> m_axi_arvalid && $stable(
    {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_axi_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready
    |=> m_axi_awvalid && $stable(
    {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_axi_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready
    |=> m_axi_wvalid && $stable(
    {m_axi_wdata, m_axi_wlast}
  ));

  // responses into the client buffers
  a_r_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready |-> !spill_valid_q || spill_drain);
  a_rbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rbuf_push_valid & ~rbuf_push_ready) == '0);
  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    spill_valid_q && r_direct |-> r_client != spill_client_q);
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && m_axi_bready |-> bbuf_push_ready[b_client]);
  a_spill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    spill_valid_q && !spill_drain
    |=> spill_valid_q && $stable(
    {spill_client_q, spill_beat_q}
  ));
  a_spill_stops_r :
  assert property (@(posedge clk) disable iff (!rst_n)
    spill_valid_q && !spill_drain |-> !m_axi_rready);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slots_total) <= HMEM_MAX_OUTSTANDING);

endmodule

bind pnf_axi_master pnf_axi_master_chk #(.NUM_CLIENTS(NUM_CLIENTS)) u_pnf_axi_master_chk (.*);
