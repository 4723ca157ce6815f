module pnf_cmpl_chk
  import pnf_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic          grant_any,
  input logic [TAG_W-1:0] granted_tag,
  input logic          cmpl_fe_rec_valid,
  input logic          fe_cmpl_rec_ready,
  input pnf_cmpl_rec_t cmpl_fe_rec,
  input logic [8:0]    order_count_q,
  input logic [1:0]    out_count_q
);

  logic [NUM_TAGS-1:0] tag_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pending_q <= '0;
    end else begin
      if (grant_any) begin
        tag_pending_q[granted_tag] <= 1'b1;
      end
      if (cmpl_fe_rec_valid && fe_cmpl_rec_ready) begin
        tag_pending_q[cmpl_fe_rec.tag] <= 1'b0;
      end
    end
  end

  // one done record per tag
  a_one_record_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> !tag_pending_q[granted_tag]);
  a_send_pending_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmpl_fe_rec_valid && fe_cmpl_rec_ready |-> tag_pending_q[cmpl_fe_rec.tag]);

  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count_q) <= NUM_TAGS);
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q <= 2'd2);

  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmpl_fe_rec_valid && !fe_cmpl_rec_ready |=> cmpl_fe_rec_valid && $stable(
    cmpl_fe_rec
  ));

endmodule

bind pnf_cmpl pnf_cmpl_chk u_cmpl_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .grant_any        (grant_any),
  .granted_tag      (granted.tag),
  .cmpl_fe_rec_valid(cmpl_fe_rec_valid),
  .fe_cmpl_rec_ready(fe_cmpl_rec_ready),
  .cmpl_fe_rec      (cmpl_fe_rec),
  .order_count_q    (order_count_q),
  .out_count_q      (out_count_q)
);
