module pnf_dec_port_arb
  import pnf_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // bch decoder pool
  input  logic                 bch_arb_valid,
  output logic                 arb_bch_ready,
  input  pnf_pbuf_req_t        bch_arb_req,
  output logic                 arb_bch_rvalid,
  output logic [WORD_BITS-1:0] arb_bch_rdata,

  // ldpc decoder pool
  input  logic                 ldpc_arb_valid,
  output logic                 arb_ldpc_ready,
  input  pnf_pbuf_req_t        ldpc_arb_req,
  output logic                 arb_ldpc_rvalid,
  output logic [WORD_BITS-1:0] arb_ldpc_rdata,

  // page-buffer decoder port
  output logic                 arb_pbuf_valid,
  input  logic                 pbuf_arb_ready,
  output pnf_pbuf_req_t        arb_pbuf_req,
  input  logic                 pbuf_arb_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_arb_rdata
);

  logic select_ldpc;
  logic bch_turn;
  logic ldpc_turn;
  logic lock_q;
  logic lock_ldpc_q;
  logic prefer_ldpc_q;
  logic port_fire;

  // read returns, PBUF_RD_LATENCY clocks behind the request
  logic [PBUF_RD_LATENCY-1:0] track_valid_q;
  logic [PBUF_RD_LATENCY-1:0] track_ldpc_q;

  // A request offered and not taken keeps the port, so its payload holds until the page buffer
  // accepts it. Otherwise the pools take turns. Each pool's ready looks at the other pool's valid
  // only, but the page buffer's ready follows the buffer of the selected request, which is the
  // other pool's when this pool offers nothing.
  always_comb begin
    if (lock_q) begin
      select_ldpc = lock_ldpc_q;
      bch_turn = !lock_ldpc_q;
      ldpc_turn = lock_ldpc_q;
    end else begin
      select_ldpc = ldpc_arb_valid && (prefer_ldpc_q || !bch_arb_valid);
      bch_turn = !(ldpc_arb_valid && prefer_ldpc_q);
      ldpc_turn = !(bch_arb_valid && !prefer_ldpc_q);
    end
  end

  assign arb_pbuf_valid = select_ldpc ? ldpc_arb_valid : bch_arb_valid;
  assign arb_pbuf_req = select_ldpc ? ldpc_arb_req : bch_arb_req;
  assign arb_bch_ready = bch_turn && pbuf_arb_ready;
  assign arb_ldpc_ready = ldpc_turn && pbuf_arb_ready;
  assign port_fire = arb_pbuf_valid && pbuf_arb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_ldpc_q <= 1'b0;
      prefer_ldpc_q <= 1'b0;
    end else begin
      lock_q <= arb_pbuf_valid && !pbuf_arb_ready;
      lock_ldpc_q <= select_ldpc;
      if (port_fire) begin
        prefer_ldpc_q <= !select_ldpc;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
      track_ldpc_q <= '0;
    end else begin
      track_valid_q[0] <= port_fire && !arb_pbuf_req.we;
      track_ldpc_q[0] <= select_ldpc;
      for (int s = 1; s < PBUF_RD_LATENCY; s++) begin
        track_valid_q[s] <= track_valid_q[s-1];
        track_ldpc_q[s] <= track_ldpc_q[s-1];
      end
    end
  end

  assign arb_bch_rvalid = pbuf_arb_rvalid && track_valid_q[PBUF_RD_LATENCY-1]
                          && !track_ldpc_q[PBUF_RD_LATENCY-1];
  assign arb_ldpc_rvalid = pbuf_arb_rvalid && track_valid_q[PBUF_RD_LATENCY-1]
                           && track_ldpc_q[PBUF_RD_LATENCY-1];
  assign arb_bch_rdata = pbuf_arb_rdata;
  assign arb_ldpc_rdata = pbuf_arb_rdata;

endmodule
