module pnf_fe_chk
  import pnf_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic             cfg_init_done,
  input logic             fe_host_desc_ready,
  input logic             desc_accept,
  input logic [TAG_W-1:0] alloc_tag,
  input logic             tag_release,
  input logic [TAG_W-1:0] host_fe_free_tag,
  input logic [8:0]       fe_cfg_tags_free,

  input logic             fe_sched_valid,
  input logic             sched_fe_ready,
  input pnf_sched_entry_t fe_sched_entry,
  input logic             fe_cmpl_valid,
  input logic             cmpl_fe_ready,
  input pnf_done_t        fe_cmpl_done,
  input logic             fe_host_cqe_valid,
  input logic             host_fe_cqe_ready,
  input pnf_cqe_t         fe_host_cqe,

  input logic             desc_rd_accept,
  input logic             fe_dmover_desc_rvalid
);

  logic [NUM_TAGS-1:0] tag_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (desc_accept) begin
        tag_busy_q[alloc_tag] <= 1'b1;
      end
      if (tag_release) begin
        tag_busy_q[host_fe_free_tag] <= 1'b0;
      end
    end
  end

  // tags
  a_alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) desc_accept |-> !tag_busy_q[alloc_tag]);
  a_release_busy_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_release |-> tag_busy_q[host_fe_free_tag]);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(fe_cfg_tags_free) == NUM_TAGS - $countones(
    tag_busy_q
  ));
  a_no_intake_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_init_done |-> !fe_host_desc_ready);

  // outputs held until accepted
  a_sched_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_sched_valid && !sched_fe_ready |=> fe_sched_valid && $stable(
    fe_sched_entry
  ));
  a_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_cmpl_valid && !cmpl_fe_ready |=> fe_cmpl_valid && $stable(
    fe_cmpl_done
  ));
  a_cqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_host_cqe_valid && !host_fe_cqe_ready |=> fe_host_cqe_valid && $stable(
    fe_host_cqe
  ));
  a_one_route :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_sched_valid && fe_cmpl_valid));

  // descriptor reads return after exactly two clocks
  a_desc_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_rd_accept |-> ##2 fe_dmover_desc_rvalid);
  a_desc_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) fe_dmover_desc_rvalid |-> $past(
    desc_rd_accept, 2
  ));

endmodule

bind pnf_fe pnf_fe_chk u_fe_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg_init_done        (cfg_init_done),
  .fe_host_desc_ready   (fe_host_desc_ready),
  .desc_accept          (desc_accept),
  .alloc_tag            (alloc_tag),
  .tag_release          (tag_release),
  .host_fe_free_tag     (host_fe_free_tag),
  .fe_cfg_tags_free     (fe_cfg_tags_free),
  .fe_sched_valid       (fe_sched_valid),
  .sched_fe_ready       (sched_fe_ready),
  .fe_sched_entry       (fe_sched_entry),
  .fe_cmpl_valid        (fe_cmpl_valid),
  .cmpl_fe_ready        (cmpl_fe_ready),
  .fe_cmpl_done         (fe_cmpl_done),
  .fe_host_cqe_valid    (fe_host_cqe_valid),
  .host_fe_cqe_ready    (host_fe_cqe_ready),
  .fe_host_cqe          (fe_host_cqe),
  .desc_rd_accept       (desc_rd_accept),
  .fe_dmover_desc_rvalid(fe_dmover_desc_rvalid)
);
