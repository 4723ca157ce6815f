module pnf_dmover_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic             sched_dmover_assign_valid,
  input logic             dmover_sched_assign_ready,
  input pnf_buf_assign_t  sched_dmover_assign,
  input logic             dmover_sched_staged_valid,
  input logic             sched_dmover_staged_ready,
  input pnf_buf_event_t   dmover_sched_staged,
  input logic             dmover_sched_release_valid,
  input logic             sched_dmover_release_ready,
  input pnf_buf_event_t   dmover_sched_release,
  input logic             [NUM_CH-1:0] dmover_seq_evt_ready,
  input logic             dmover_fe_desc_valid,
  input logic             fe_dmover_desc_ready,
  input logic [TAG_W-1:0] dmover_fe_desc_tag,
  input logic             dmover_enc_job_valid,
  input logic             enc_dmover_job_ready,
  input pnf_ecc_job_t     dmover_enc_job,
  input logic             dmover_dec_job_valid,
  input logic             dec_dmover_job_ready,
  input pnf_ecc_job_t     dmover_dec_job,
  input logic             dmover_ldpc_job_valid,
  input logic             ldpc_dmover_job_ready,
  input pnf_ldpc_job_t    dmover_ldpc_job,
  input logic             dec_dmover_result_valid,
  input logic             dmover_dec_result_ready,
  input logic             ldpc_dmover_result_valid,
  input logic             dmover_ldpc_result_ready,
  input logic             dmover_rrm_page_valid,
  input logic             rrm_dmover_page_ready,
  input pnf_page_result_t dmover_rrm_page,
  input logic             dmover_cmpl_valid,
  input logic             cmpl_dmover_ready,
  input pnf_done_t        dmover_cmpl_done,
  input logic             [NUM_CH-1:0] dmover_pbuf_valid,
  input logic             [NUM_CH-1:0] pbuf_dmover_ready,
  input pnf_pbuf_req_t    [NUM_CH-1:0] dmover_pbuf_req,
  input logic             [NUM_CH-1:0] pbuf_dmover_rvalid,
  input logic             dmover_hmem_ar_valid,
  input logic             hmem_dmover_ar_ready,
  input pnf_hmem_req_t    dmover_hmem_ar,
  input logic             dmover_hmem_aw_valid,
  input logic             hmem_dmover_aw_ready,
  input pnf_hmem_req_t    dmover_hmem_aw,
  input logic             dmover_hmem_w_valid,
  input logic             hmem_dmover_w_ready,
  input pnf_hmem_wdata_t  dmover_hmem_w,

  input logic            evt_stage_q,
  input pnf_seq_dm_evt_t evt_q,
  input logic            evt_match,

  input logic enc_push_valid,
  input logic enc_push_ready,
  input logic [NUM_CH-1:0] data_push,
  input logic [NUM_CH-1:0] data_room,
  input logic [NUM_CH-1:0] ret_valid
);

  function automatic logic crosses_4k(input logic [6:0] first_beat,
                                      input logic [AXI_LEN_W-1:0] len);
    return (32'(first_beat) + 32'(len)) >= 128;
  endfunction

  // outputs hold until taken
  a_staged_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_sched_staged_valid && !sched_dmover_staged_ready
    |=> dmover_sched_staged_valid && $stable(
    dmover_sched_staged
  ));
  a_release_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_sched_release_valid && !sched_dmover_release_ready
    |=> dmover_sched_release_valid && $stable(
    dmover_sched_release
  ));
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_fe_desc_valid && !fe_dmover_desc_ready
    |=> dmover_fe_desc_valid && $stable(
    dmover_fe_desc_tag
  ));
  a_enc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_enc_job_valid && !enc_dmover_job_ready
    |=> dmover_enc_job_valid && $stable(
    dmover_enc_job
  ));
  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_dec_job_valid && !dec_dmover_job_ready
    |=> dmover_dec_job_valid && $stable(
    dmover_dec_job
  ));
  a_ldpc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_ldpc_job_valid && !ldpc_dmover_job_ready
    |=> dmover_ldpc_job_valid && $stable(
    dmover_ldpc_job
  ));

  // each slot goes to the pool of its code
  a_bch_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_dec_job_valid |-> (dmover_dec_job.t_level != ECC_LDPC));
  // soft decode jobs start in the soft store, and only a combine job marks strobe 0
  a_ldpc_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_ldpc_job_valid |-> (dmover_ldpc_job.kind != LDPC_SOFT));
  a_ldpc_strobe0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_ldpc_job_valid && dmover_ldpc_job.strobe0 |-> (dmover_ldpc_job.kind == LDPC_COMBINE));
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dec_dmover_result_valid && dmover_dec_result_ready
      && ldpc_dmover_result_valid && dmover_ldpc_result_ready));

  a_page_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_rrm_page_valid && !rrm_dmover_page_ready
    |=> dmover_rrm_page_valid && $stable(
    dmover_rrm_page
  ));
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_cmpl_valid && !cmpl_dmover_ready
    |=> dmover_cmpl_valid && $stable(
    dmover_cmpl_done
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_hmem_ar_valid && !hmem_dmover_ar_ready
    |=> dmover_hmem_ar_valid && $stable(
    dmover_hmem_ar
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_hmem_aw_valid && !hmem_dmover_aw_ready
    |=> dmover_hmem_aw_valid && $stable(
    dmover_hmem_aw
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_hmem_w_valid && !hmem_dmover_w_ready
    |=> dmover_hmem_w_valid && $stable(
    dmover_hmem_w
  ));

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_pbuf_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      dmover_pbuf_valid[ch] && !pbuf_dmover_ready[ch]
      |=> dmover_pbuf_valid[ch] && $stable(
      dmover_pbuf_req[ch]
    ));
    a_pbuf_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      dmover_pbuf_valid[ch] |-> (32'(dmover_pbuf_req[ch].addr) < BUF_WORDS));
  end

  a_assign_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dmover_assign_valid && !dmover_sched_assign_ready
    |=> sched_dmover_assign_valid && $stable(
    sched_dmover_assign
  ));

  // The scheduler shows a read to the sequencer only after its assign has been taken here, so a landed
  // slot always finds its tag on the buffer and is never dropped.
  a_landed_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_stage_q && (evt_q.kind == DM_SLOT_LANDED) |-> evt_match)
  else $error("slot landed for tag %0d, which buffer %0d does not run", evt_q.tag, evt_q.buf_id);

  // one sequencer event per clock
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dmover_seq_evt_ready));

  // host bursts
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_hmem_ar_valid
    |-> (dmover_hmem_ar.addr[4:0] == '0) && !crosses_4k(
    dmover_hmem_ar.addr[11:5], dmover_hmem_ar.len
  ));
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_hmem_aw_valid
    |-> (dmover_hmem_aw.addr[4:0] == '0) && !crosses_4k(
    dmover_hmem_aw.addr[11:5], dmover_hmem_aw.len
  ) && (32'(dmover_hmem_aw.len) < DATA_WORDS_PER_SLOT));

  // internal queues never overflow
  a_enc_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) enc_push_valid |-> enc_push_ready);
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_stream
    a_data_room :
    assert property (@(posedge clk) disable iff (!rst_n) data_push[ch] |-> data_room[ch]);
    a_return_expected :
    assert property (@(posedge clk) disable iff (!rst_n) pbuf_dmover_rvalid[ch] |-> ret_valid[ch]);
  end

  // closed ports during reset and in the clock after it
  a_closed :
  assert property (@(posedge clk) $rose(
    rst_n
  ) |-> !dmover_sched_assign_ready && (dmover_seq_evt_ready == '0));

  // results carry their own context
  a_done_lun :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_cmpl_valid |-> dmover_cmpl_done.lun_valid);

endmodule

bind pnf_dmover pnf_dmover_chk #(
  .NUM_CH(NUM_CH)
) u_pnf_dmover_chk (
  .*,
  .data_push(u_wr.data_push),
  .data_room(u_wr.data_room),
  .ret_valid(u_wr.ret_valid)
);
