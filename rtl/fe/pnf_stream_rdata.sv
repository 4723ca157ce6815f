module pnf_stream_rdata
  import pnf_pkg::*;
  import pnf_dmover_pkg::*;
#(
  localparam int unsigned TUSER_W = TAG_W + 1 + SLOT_W
) (
  input logic clk,
  input logic rst_n,

  // host writes of the data mover
  input  logic            dmover_hmem_aw_valid,
  output logic            hmem_dmover_aw_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // the address names the packet, the burst length and strobes follow from it
  input  pnf_hmem_req_t   dmover_hmem_aw,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic            dmover_hmem_w_valid,
  output logic            hmem_dmover_w_ready,
  // the strobes follow from the packet address as well
  /* verilator lint_off UNUSEDSIGNAL */
  input  pnf_hmem_wdata_t dmover_hmem_w,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic            hmem_dmover_b_valid,
  input  logic            dmover_hmem_b_ready,
  output pnf_hmem_wresp_t hmem_dmover_b,

  // read-data stream
  output logic                 m_rdata_tvalid,
  input  logic                 m_rdata_tready,
  output logic [WORD_BITS-1:0] m_rdata_tdata,
  output logic [TUSER_W-1:0]   m_rdata_tuser,
  output logic                 m_rdata_tlast
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned B_DEPTH = 2;
  localparam int unsigned PEND_W = $clog2(B_DEPTH + 1);

  typedef struct packed {
    logic [HMEM_ID_W-1:0] id;
    logic [TUSER_W-1:0]   user;
  } packet_t;

  typedef struct packed {
    logic [WORD_BITS-1:0] data;
    logic [TUSER_W-1:0]   user;
    logic                 last;
    logic [HMEM_ID_W-1:0] id;
  } beat_t;

  logic [SLOT_W-1:0]    aw_slot;
  logic                 packet_valid;
  packet_t              packet_head;
  logic                 w_fire;
  logic                 out_push_ready;
  logic                 out_valid;
  beat_t                out_head;
  logic                 out_fire;
  logic [PEND_W-1:0]    pend_q;
  logic                 pend_room;
  /* verilator lint_off UNUSEDSIGNAL */
  // a pending count keeps the response fifo from filling, the checker asserts it
  logic                 b_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 b_fire;
  logic [HMEM_ID_W-1:0] b_id;

  // write addresses
  assign aw_slot = dmover_hmem_aw.addr[STREAM_WORD_LSB+5+:SLOT_W];

  pnf_dmover_fifo #(
    .WIDTH($bits(packet_t)),
    .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(dmover_hmem_aw_valid),
    .push_ready(hmem_dmover_aw_ready),
    .push_data (packet_t'{
      id: dmover_hmem_aw.id,
      user: {
        dmover_hmem_aw.addr[STREAM_META_BIT] ? SLOT_W'(0) : aw_slot,
        dmover_hmem_aw.addr[STREAM_META_BIT],
        dmover_hmem_aw.addr[STREAM_TAG_LSB+:TAG_W]
      }
    }),
    .pop_valid (packet_valid),
    .pop_ready (w_fire && dmover_hmem_w.last),
    .pop_data  (packet_head)
  );

  // write data
  // A last beat enters the output only when its write response has a place
  // waiting, so a response never backs up into the read-data stream.
  assign pend_room = (pend_q != PEND_W'(B_DEPTH));
  assign hmem_dmover_w_ready = packet_valid && out_push_ready && (!dmover_hmem_w.last || pend_room);
  assign w_fire = dmover_hmem_w_valid && hmem_dmover_w_ready;

  pnf_dmover_fifo #(
    .WIDTH($bits(beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(dmover_hmem_w_valid && packet_valid && (!dmover_hmem_w.last || pend_room)),
    .push_ready(out_push_ready),
    .push_data (beat_t'{
      data: dmover_hmem_w.data,
      user: packet_head.user,
      last: dmover_hmem_w.last,
      id: packet_head.id
    }),
    .pop_valid (out_valid),
    .pop_ready (m_rdata_tready),
    .pop_data  (out_head)
  );

  assign m_rdata_tvalid = out_valid;
  assign m_rdata_tdata = out_head.data;
  assign m_rdata_tuser = out_head.user;
  assign m_rdata_tlast = out_head.last;
  assign out_fire = out_valid && m_rdata_tready;

  // write responses after the host has the last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_q + PEND_W'(w_fire && dmover_hmem_w.last) - PEND_W'(b_fire);
    end
  end

  pnf_dmover_fifo #(
    .WIDTH(HMEM_ID_W),
    .DEPTH(B_DEPTH)
  ) u_b_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(out_fire && out_head.last),
    .push_ready(b_push_ready),
    .push_data (out_head.id),
    .pop_valid (hmem_dmover_b_valid),
    .pop_ready (dmover_hmem_b_ready),
    .pop_data  (b_id)
  );

  assign hmem_dmover_b = '{resp: 2'b00, id: b_id};
  assign b_fire = hmem_dmover_b_valid && dmover_hmem_b_ready;

endmodule
