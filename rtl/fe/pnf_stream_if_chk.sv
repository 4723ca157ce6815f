module pnf_stream_if_chk
  import pnf_pkg::*;
#(
  localparam int unsigned DESC_BITS = $bits(pnf_desc_t),
  localparam int unsigned CQE_BITS = $bits(pnf_cqe_t),
  localparam int unsigned TUSER_W = TAG_W + 1 + SLOT_W,
  localparam int unsigned NUM_IDS = 1 << HMEM_ID_W,
  localparam int unsigned OWED_WAIT_MAX = 4096
) (
  input logic clk,
  input logic rst_n,

  input logic                 s_cmd_tvalid,
  input logic                 s_cmd_tready,
  input logic [DESC_BITS-1:0] s_cmd_tdata,
  input logic                 s_wdata_tvalid,
  input logic                 s_wdata_tready,
  input logic                 s_wdata_tlast,
  input logic                 m_rdata_tvalid,
  input logic                 m_rdata_tready,
  input logic [WORD_BITS-1:0] m_rdata_tdata,
  input logic [TUSER_W-1:0]   m_rdata_tuser,
  input logic                 m_rdata_tlast,
  input logic                 m_cmpl_tvalid,
  input logic                 m_cmpl_tready,
  input logic [CQE_BITS-1:0]  m_cmpl_tdata,
  input logic                 host_fe_desc_valid,
  input logic                 fe_host_desc_ready,
  input pnf_desc_t            host_fe_desc,
  input logic                 dmover_hmem_ar_valid,
  input logic                 hmem_dmover_ar_ready,
  input pnf_hmem_req_t        dmover_hmem_ar,
  input logic                 hmem_dmover_r_valid,
  input logic                 dmover_hmem_r_ready,
  input pnf_hmem_rdata_t      hmem_dmover_r,
  input logic                 hmem_dmover_b_valid,
  input logic                 dmover_hmem_b_ready,
  input pnf_hmem_wresp_t      hmem_dmover_b,

  // internal state
  input logic               cmd_valid,
  input logic               skid_valid,
  input logic               request_push,
  input logic               request_push_ready,
  input logic               page_push,
  input logic               page_push_ready,
  input logic [NUM_IDS-1:0] burst_open,
  input logic [NUM_IDS-1:0] burst_match,
  input logic               b_push,
  input logic               b_push_ready,
  input logic               data_owed
);

  logic [9:0]  host_beat_q;
  logic [12:0] owed_wait_q;

  // ports closed in reset
  a_reset_closed:
  assert property (@(posedge clk)
    !rst_n |-> !s_cmd_tready && !s_wdata_tready && !m_rdata_tvalid && !m_cmpl_tvalid);

  // outputs held until taken
  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rdata_tvalid && !m_rdata_tready |=> m_rdata_tvalid
    && $stable(
    m_rdata_tdata
  ) && $stable(
    m_rdata_tuser
  ) && $stable(
    m_rdata_tlast
  ));
  a_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cmpl_tvalid && !m_cmpl_tready |=> m_cmpl_tvalid && $stable(
    m_cmpl_tdata
  ));
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_fe_desc_valid && !fe_host_desc_ready |=> host_fe_desc_valid && $stable(
    host_fe_desc
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hmem_dmover_r_valid && !dmover_hmem_r_ready |=> hmem_dmover_r_valid && $stable(
    hmem_dmover_r
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hmem_dmover_b_valid && !dmover_hmem_b_ready |=> hmem_dmover_b_valid && $stable(
    hmem_dmover_b
  ));

  // the skid register fills only behind a waiting head
  a_cmd_skid :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> cmd_valid);

  // the host keeps its own offers
  a_host_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_cmd_tvalid && !s_cmd_tready |=> s_cmd_tvalid && $stable(
    s_cmd_tdata
  ));

  // host puts tlast on the metadata beat only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_beat_q <= '0;
    end else if (s_wdata_tvalid && s_wdata_tready) begin
      host_beat_q <= (host_beat_q == 10'd512) ? '0 : host_beat_q + 10'd1;
    end
  end

  a_host_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_wdata_tvalid && s_wdata_tready |-> s_wdata_tlast == (host_beat_q == 10'd512));

  // owed data keeps moving
  // A beat that was asked for is taken within OWED_WAIT_MAX clocks, whatever
  // became of its program. Clocks in which the host holds back m_rdata are not
  // counted, because the data mover may then wait for its own writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_wait_q <= '0;
    end else if (!data_owed || !s_wdata_tvalid || s_wdata_tready) begin
      owed_wait_q <= '0;
    end else if (!(m_rdata_tvalid && !m_rdata_tready)) begin
      owed_wait_q <= owed_wait_q + 13'd1;
    end
  end

  a_owed_taken :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(owed_wait_q) < OWED_WAIT_MAX);

  // queues never overrun
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) request_push |-> request_push_ready);
  a_meta_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_hmem_ar_valid && dmover_hmem_ar.addr[pnf_dmover_pkg::STREAM_META_BIT] |-> hmem_dmover_ar_ready);
  a_page_room :
  assert property (@(posedge clk) disable iff (!rst_n) page_push |-> page_push_ready);
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_push |-> b_push_ready);

  // one burst per id and exactly one candidate for a position
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_hmem_ar_valid && hmem_dmover_ar_ready && !dmover_hmem_ar.addr[pnf_dmover_pkg::STREAM_META_BIT]
    |-> !burst_open[dmover_hmem_ar.id]);
  a_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(burst_match));

endmodule

bind pnf_stream_if pnf_stream_if_chk u_stream_if_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .s_cmd_tvalid        (s_cmd_tvalid),
  .s_cmd_tready        (s_cmd_tready),
  .s_cmd_tdata         (s_cmd_tdata),
  .s_wdata_tvalid      (s_wdata_tvalid),
  .s_wdata_tready      (s_wdata_tready),
  .s_wdata_tlast       (s_wdata_tlast),
  .m_rdata_tvalid      (m_rdata_tvalid),
  .m_rdata_tready      (m_rdata_tready),
  .m_rdata_tdata       (m_rdata_tdata),
  .m_rdata_tuser       (m_rdata_tuser),
  .m_rdata_tlast       (m_rdata_tlast),
  .m_cmpl_tvalid       (m_cmpl_tvalid),
  .m_cmpl_tready       (m_cmpl_tready),
  .m_cmpl_tdata        (m_cmpl_tdata),
  .host_fe_desc_valid  (host_fe_desc_valid),
  .fe_host_desc_ready  (fe_host_desc_ready),
  .host_fe_desc        (host_fe_desc),
  .dmover_hmem_ar_valid(dmover_hmem_ar_valid),
  .hmem_dmover_ar_ready(hmem_dmover_ar_ready),
  .dmover_hmem_ar      (dmover_hmem_ar),
  .hmem_dmover_r_valid (hmem_dmover_r_valid),
  .dmover_hmem_r_ready (dmover_hmem_r_ready),
  .hmem_dmover_r       (hmem_dmover_r),
  .hmem_dmover_b_valid (hmem_dmover_b_valid),
  .dmover_hmem_b_ready (dmover_hmem_b_ready),
  .hmem_dmover_b       (hmem_dmover_b),
  .cmd_valid           (cmd_valid_q),
  .skid_valid          (skid_valid_q),
  .request_push        (u_wdata.ar_fire && u_wdata.ar_meta),
  .request_push_ready  (u_wdata.request_push_ready),
  .page_push           (u_wdata.request_taken),
  .page_push_ready     (u_wdata.page_push_ready),
  .burst_open          (u_wdata.burst_open_q),
  .burst_match         (u_wdata.match),
  .b_push              (u_rdata.out_fire && u_rdata.out_head.last),
  .b_push_ready        (u_rdata.b_push_ready),
  .data_owed           (u_wdata.credit_q != '0)
);
