module pnf_dec_port_arb_chk
  import pnf_pkg::*;
(
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic          bch_arb_valid,
  input logic          arb_bch_ready,
  input pnf_pbuf_req_t bch_arb_req,
  input logic          arb_bch_rvalid,
  input logic          ldpc_arb_valid,
  input logic          arb_ldpc_ready,
  input pnf_pbuf_req_t ldpc_arb_req,
  input logic          arb_ldpc_rvalid,
  input logic          arb_pbuf_valid,
  input logic          pbuf_arb_ready,
  input pnf_pbuf_req_t arb_pbuf_req,
  input logic          pbuf_arb_rvalid,

  input logic [PBUF_RD_LATENCY-1:0] track_valid_q
);

  // one pool at a time
  a_one_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(bch_arb_valid && arb_bch_ready && ldpc_arb_valid && arb_ldpc_ready));
  a_ready_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bch_arb_valid && arb_bch_ready) || (ldpc_arb_valid && arb_ldpc_ready)
    |-> arb_pbuf_valid && pbuf_arb_ready);
  a_one_return :
  assert property (@(posedge clk) disable iff (!rst_n) !(arb_bch_rvalid && arb_ldpc_rvalid));

  // requests hold until taken
  a_bch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bch_arb_valid && !arb_bch_ready |=> bch_arb_valid && $stable(
    bch_arb_req
  ));
  a_ldpc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_arb_valid && !arb_ldpc_ready |=> ldpc_arb_valid && $stable(
    ldpc_arb_req
  ));
  a_port_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_pbuf_valid && !pbuf_arb_ready |=> arb_pbuf_valid && $stable(
    arb_pbuf_req
  ));

  // every read returns to the pool that asked, nothing else
  a_port_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    pbuf_arb_rvalid == track_valid_q[PBUF_RD_LATENCY-1]);
  a_return_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    pbuf_arb_rvalid |-> arb_bch_rvalid || arb_ldpc_rvalid);

  // the pools take turns while both wait
  a_turn_bch :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_arb_valid && bch_arb_valid && arb_bch_ready
    |=> !(bch_arb_valid && arb_bch_ready) || !ldpc_arb_valid);
  a_turn_ldpc :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_arb_valid && bch_arb_valid && arb_ldpc_ready
    |=> !(ldpc_arb_valid && arb_ldpc_ready) || !bch_arb_valid);

endmodule

bind pnf_dec_port_arb pnf_dec_port_arb_chk u_dec_port_arb_chk (.*);
