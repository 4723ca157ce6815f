module pnf_stream_cover
  import pnf_pkg::*;
#(
  parameter int unsigned TUSER_W = TAG_W + 1 + SLOT_W
) (
  input logic clk,
  input logic rst_n,

  input logic s_cmd_tvalid,
  input logic s_cmd_tready,

  input logic s_wdata_tvalid,
  input logic s_wdata_tready,
  input logic s_wdata_tlast,

  input logic               m_rdata_tvalid,
  input logic               m_rdata_tready,
  input logic [TUSER_W-1:0] m_rdata_tuser,
  input logic               m_rdata_tlast,

  input logic     m_cmpl_tvalid,
  input logic     m_cmpl_tready,
  input pnf_cqe_t m_cmpl_entry
);

  logic        command;
  logic        page_beat;
  logic        read_beat;
  logic        entry;
  logic        data_request;
  logic        completion;
  int unsigned outstanding_q;
  logic [NUM_TAGS-1:0] requested_q;

  assign command = s_cmd_tvalid && s_cmd_tready;
  assign page_beat = s_wdata_tvalid && s_wdata_tready;
  assign read_beat = m_rdata_tvalid && m_rdata_tready;
  assign entry = m_cmpl_tvalid && m_cmpl_tready;
  assign data_request = entry && (m_cmpl_entry.status == ST_DATA_REQUEST);
  assign completion = entry && (m_cmpl_entry.status != ST_DATA_REQUEST);

  // commands accepted and not yet completed, and programs asked for their data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 0;
      requested_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (command ? 1 : 0) - (completion ? 1 : 0);
      if (data_request) begin
        requested_q[m_cmpl_entry.tag] <= 1'b1;
      end
      if (completion) begin
        requested_q[m_cmpl_entry.tag] <= 1'b0;
      end
    end
  end

  // transfers on every port
  cover_cmd_transfer: cover property (@(posedge clk) command);
  cover_wdata_transfer: cover property (@(posedge clk) page_beat);
  cover_wdata_page_end: cover property (@(posedge clk) page_beat && s_wdata_tlast);
  cover_rdata_transfer: cover property (@(posedge clk) read_beat);
  cover_cmpl_transfer: cover property (@(posedge clk) completion);

  // back-pressure on every port
  cover_cmd_backpressure: cover property (@(posedge clk) s_cmd_tvalid && !s_cmd_tready);
  cover_wdata_backpressure: cover property (@(posedge clk) s_wdata_tvalid && !s_wdata_tready);
  cover_rdata_backpressure: cover property (@(posedge clk) m_rdata_tvalid && !m_rdata_tready);
  cover_cmpl_backpressure: cover property (@(posedge clk) m_cmpl_tvalid && !m_cmpl_tready);

  // packets and data requests
  cover_data_request: cover property (@(posedge clk) data_request);
  cover_slot_packet: cover property (@(posedge clk) read_beat && m_rdata_tlast && !m_rdata_tuser[TAG_W]);
  cover_metadata_packet: cover property (@(posedge clk) read_beat && m_rdata_tlast && m_rdata_tuser[TAG_W]);
  cover_abort_with_data_owed: cover property (@(posedge clk)
    completion && m_cmpl_entry.status == ST_ABORTED && requested_q[m_cmpl_entry.tag]);

  // reset in mid-traffic and an offer in the first clock after it
  // A stream master may raise tvalid only from the first edge with reset high, so the earliest
  // offer is seen at the edge after that one.
  cover_stream_reset_in_traffic: cover property (@(posedge clk) rst_n && outstanding_q != 0 ##1 !rst_n);
  cover_stream_first_clock_offer: cover property (@(posedge clk)
    !rst_n ##1 rst_n ##1 rst_n && s_cmd_tvalid && s_wdata_tvalid);

endmodule

bind pnf_stream_top pnf_stream_cover #(
  .TUSER_W(TUSER_W)
) u_cover (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_cmd_tvalid  (s_cmd_tvalid),
  .s_cmd_tready  (s_cmd_tready),
  .s_wdata_tvalid(s_wdata_tvalid),
  .s_wdata_tready(s_wdata_tready),
  .s_wdata_tlast (s_wdata_tlast),
  .m_rdata_tvalid(m_rdata_tvalid),
  .m_rdata_tready(m_rdata_tready),
  .m_rdata_tuser (m_rdata_tuser),
  .m_rdata_tlast (m_rdata_tlast),
  .m_cmpl_tvalid (m_cmpl_tvalid),
  .m_cmpl_tready (m_cmpl_tready),
  .m_cmpl_entry  (m_cmpl_tdata)
);
