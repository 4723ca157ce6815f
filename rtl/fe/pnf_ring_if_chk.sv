module pnf_ring_if_chk
  import pnf_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic            ring_fe_desc_valid,
  input logic            fe_ring_desc_ready,
  input pnf_desc_t       ring_fe_desc,
  input logic            ring_hmem_ar_valid,
  input logic            hmem_ring_ar_ready,
  input pnf_hmem_req_t   ring_hmem_ar,
  input logic            ring_hmem_aw_valid,
  input logic            hmem_ring_aw_ready,
  input pnf_hmem_req_t   ring_hmem_aw,
  input logic            ring_hmem_w_valid,
  input logic            hmem_ring_w_ready,
  input pnf_hmem_wdata_t ring_hmem_w,
  input logic            fetch_busy_q,
  input logic [2:0]      buf_count_q,
  input logic            cqe_take,
  input logic            ring_fe_free_valid,
  input logic [4:0]      entry_count_q,
  input logic [2:0]      burst_used_q,
  input logic [3:0]      burst_done_q,
  input logic            b_accept,
  input logic [1:0]      b_burst
);

  // entries taken from the front end whose tags are not yet returned
  logic [7:0] tags_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_held_q <= '0;
    end else begin
      tags_held_q <= tags_held_q + 8'(cqe_take) - 8'(ring_fe_free_valid);
    end
  end

  // payloads held until accepted
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_fe_desc_valid && !fe_ring_desc_ready |=> ring_fe_desc_valid && $stable(
    ring_fe_desc
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_hmem_ar_valid && !hmem_ring_ar_ready |=> ring_hmem_ar_valid && $stable(
    ring_hmem_ar
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_hmem_aw_valid && !hmem_ring_aw_ready |=> ring_hmem_aw_valid && $stable(
    ring_hmem_aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_hmem_w_valid && !hmem_ring_w_ready |=> ring_hmem_w_valid && $stable(
    ring_hmem_w
  ));

  // bursts aligned, whole descriptors, inside one 4 KiB page
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_hmem_ar_valid |-> ring_hmem_ar.addr[5:0] == '0 && ring_hmem_ar.len[0]);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_hmem_ar_valid |-> 32'(ring_hmem_ar.addr[11:0]) + 32 * (32'(ring_hmem_ar.len) + 1) <= 4096);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_hmem_aw_valid |-> ring_hmem_aw.addr[4:0] == '0 && ring_hmem_aw.len <= 8'd4);
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_hmem_w_valid |-> ring_hmem_w.strb == 32'h0000_FFFF || ring_hmem_w.strb == 32'hFFFF_0000 ||
    ring_hmem_w.strb == 32'hFFFF_FFFF);

  // completion bursts, entries and tags within their bounds
  a_burst_bound :
  assert property (@(posedge clk) disable iff (!rst_n) burst_used_q <= 3'd4);
  a_entry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) entry_count_q <= 5'd16);
  a_tag_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tags_held_q <= 8'd48);
  a_b_open_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_accept |-> burst_used_q != '0 && !burst_done_q[b_burst]);

  // buffer never overfilled
  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buf_count_q <= 3'd4);
  a_ar_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ring_hmem_ar_valid |-> fetch_busy_q);

endmodule

bind pnf_ring_if pnf_ring_if_chk u_ring_if_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .ring_fe_desc_valid(ring_fe_desc_valid),
  .fe_ring_desc_ready(fe_ring_desc_ready),
  .ring_fe_desc      (ring_fe_desc),
  .ring_hmem_ar_valid(ring_hmem_ar_valid),
  .hmem_ring_ar_ready(hmem_ring_ar_ready),
  .ring_hmem_ar      (ring_hmem_ar),
  .ring_hmem_aw_valid(ring_hmem_aw_valid),
  .hmem_ring_aw_ready(hmem_ring_aw_ready),
  .ring_hmem_aw      (ring_hmem_aw),
  .ring_hmem_w_valid (ring_hmem_w_valid),
  .hmem_ring_w_ready (hmem_ring_w_ready),
  .ring_hmem_w       (ring_hmem_w),
  .fetch_busy_q      (fetch_busy_q),
  .buf_count_q       (buf_count_q),
  .cqe_take          (cqe_take),
  .ring_fe_free_valid(ring_fe_free_valid),
  .entry_count_q     (entry_count_q),
  .burst_used_q      (burst_used_q),
  .burst_done_q      (burst_done_q),
  .b_accept          (b_accept),
  .b_burst           (b_burst)
);
