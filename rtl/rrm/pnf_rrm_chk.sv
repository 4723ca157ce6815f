module pnf_rrm_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  localparam int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH
) (
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic             dmover_rrm_page_valid,
  input logic             rrm_dmover_page_ready,
  input pnf_page_result_t dmover_rrm_page,
  input logic             rrm_dmover_final_valid,
  input logic             dmover_rrm_final_ready,
  input pnf_read_final_t  rrm_dmover_final,
  input logic             rrm_sched_retry_valid,
  input logic             sched_rrm_retry_ready,
  input pnf_retry_req_t   rrm_sched_retry,
  input logic             rrm_sched_final_valid,
  input logic             sched_rrm_final_ready,
  input pnf_read_final_t  rrm_sched_final,
  input logic              rrm_soft_dec_valid,
  input logic              soft_rrm_dec_ready,
  input pnf_soft_dec_cmd_t rrm_soft_dec,
  input logic [NUM_BUFS-1:0] ctx_soft_q,
  input logic [NUM_BUFS-1:0] ctx_decode_q
);

  // outputs hold until taken
  a_retry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_sched_retry_valid && !sched_rrm_retry_ready
    |=> rrm_sched_retry_valid && $stable(
    rrm_sched_retry
  ));
  a_sched_final_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_sched_final_valid && !sched_rrm_final_ready
    |=> rrm_sched_final_valid && $stable(
    rrm_sched_final
  ));
  a_dmover_final_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_dmover_final_valid && !dmover_rrm_final_ready
    |=> rrm_dmover_final_valid && $stable(
    rrm_dmover_final
  ));

  // both finals carry the same record
  a_final_same :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_sched_final_valid && rrm_dmover_final_valid |-> (rrm_sched_final == rrm_dmover_final));

  a_decode_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_soft_dec_valid && !soft_rrm_dec_ready
    |=> rrm_soft_dec_valid && $stable(
    rrm_soft_dec
  ));

  // a restore names no step and no slot, a retry or soft step names at least one slot
  a_restore_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_sched_retry_valid && rrm_sched_retry.restore
    |-> (rrm_sched_retry.retry_step == '0) && (rrm_sched_retry.slot_mask == '0)
        && !rrm_sched_retry.soft_step);
  a_retry_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_sched_retry_valid && !rrm_sched_retry.restore && !rrm_sched_retry.soft_step
    |-> (rrm_sched_retry.retry_step != '0) && (rrm_sched_retry.slot_mask != '0));
  a_soft_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_sched_retry_valid && rrm_sched_retry.soft_step
    |-> (rrm_sched_retry.retry_step <= RETRY_STEP_W'(SOFT_LEN_MAX))
        && (rrm_sched_retry.slot_mask != '0));

  // a decode command comes from a context at the end of its soft loop
  a_decode_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_soft_dec_valid
    |-> ctx_decode_q[{rrm_soft_dec.ch, rrm_soft_dec.buf_id}] && (rrm_soft_dec.slot_mask != '0));
  a_decode_in_loop :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_decode_q & ~ctx_soft_q) == '0);

  // the data mover keeps a page result until it is taken
  a_page_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_rrm_page_valid && !rrm_dmover_page_ready
    |=> dmover_rrm_page_valid && $stable(
    dmover_rrm_page
  ));

endmodule

bind pnf_rrm pnf_rrm_chk #(.NUM_CH(NUM_CH)) u_pnf_rrm_chk (.*);
