module pnf_ldpc_dec_pool_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC,
  parameter int unsigned PASS_LIMIT = 16
) (
  input logic clk,
  input logic rst_n,

  input logic             dmover_ldpc_job_valid,
  input logic             ldpc_dmover_job_ready,
  input pnf_ldpc_job_t    dmover_ldpc_job,
  input logic             ldpc_dmover_result_valid,
  input logic             dmover_ldpc_result_ready,
  input pnf_ldpc_result_t ldpc_dmover_result,

  input logic          [NUM_CH-1:0] ldpc_pbuf_valid,
  input logic          [NUM_CH-1:0] pbuf_ldpc_ready,
  input pnf_pbuf_req_t [NUM_CH-1:0] ldpc_pbuf_req,
  input logic          [NUM_CH-1:0] pbuf_ldpc_rvalid,

  input logic             ldpc_soft_comb_valid,
  input logic             soft_ldpc_comb_ready,
  input pnf_ldpc_job_t    ldpc_soft_comb,
  input logic             soft_ldpc_comb_done_valid,
  input logic             ldpc_soft_comb_done_ready,
  input pnf_ldpc_result_t soft_ldpc_comb_done,
  input logic             soft_ldpc_pbuf_valid,
  input logic             ldpc_soft_pbuf_ready,
  input pnf_pbuf_req_t    soft_ldpc_pbuf_req,
  input logic             soft_ldpc_job_valid,
  input logic             ldpc_soft_job_ready,
  input pnf_ldpc_job_t    soft_ldpc_job,

  input logic [NUM_CH-1:0][PBUF_RD_LATENCY-1:0] track_valid_q,
  input logic [NUM_DECODERS-1:0]                dec_job_valid,
  input logic [NUM_DECODERS-1:0]                dec_job_ready,
  input pnf_ldpc_job_t                          dispatch_job
);

  localparam int unsigned NUM_SLOTS = MAX_CH * BUFS_PER_CH * SLOTS_PER_PAGE;
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned NUM_SEQ = 1 << SEQ_W;

  typedef logic [$clog2(NUM_SLOTS)-1:0] slot_index_t;

  logic              job_fire;
  logic              job_recovery;
  logic              soft_job_fire;
  logic              recovery_fire;
  pnf_ldpc_job_t     recovery_job;
  logic              combine_in;
  logic              combine_out;
  logic [SEQ_W-1:0]  combine_in_q;
  logic [SEQ_W-1:0]  combine_out_q;
  pnf_ldpc_job_t     combine_jobs_q [NUM_SEQ];
  logic              dispatch_fire;
  logic              dispatch_first;
  logic [SEQ_W-1:0]  recovery_in_q;
  logic [SEQ_W-1:0]  recovery_out_q;
  logic [SEQ_W-1:0]  first_in_q;
  logic [SEQ_W-1:0]  first_out_q;
  logic [31:0]       passes_q [NUM_SEQ];
  logic [SEQ_W-1:0]  first_seen_q [NUM_SEQ];
  pnf_ldpc_job_t     first_jobs_q [NUM_SEQ];
  pnf_ldpc_job_t     recovery_jobs_q [NUM_SEQ];
  logic [31:0]       max_passes;
  logic [NUM_SEQ-1:0] passed;
  logic [NUM_SLOTS-1:0] slot_live_q;
  logic [NUM_SLOTS-1:0] slot_written_q;
  slot_index_t       result_slot;
  logic              result_fire;
  logic              result_hard_fail;

  function automatic slot_index_t slot_of(input logic [CH_W-1:0] ch, input logic buf_id,
                                          input logic [SLOT_W-1:0] slot);
    return slot_index_t'({ch, buf_id, slot});
  endfunction

  function automatic logic waiting(input logic [SEQ_W-1:0] index);
    return SEQ_W'(index - recovery_out_q) < SEQ_W'(recovery_in_q - recovery_out_q);
  endfunction

  assign job_fire = dmover_ldpc_job_valid && ldpc_dmover_job_ready;
  assign job_recovery = (dmover_ldpc_job.kind == LDPC_RETRY) || (dmover_ldpc_job.kind == LDPC_SOFT);
  assign soft_job_fire = soft_ldpc_job_valid && ldpc_soft_job_ready;
  assign recovery_fire = (job_fire && job_recovery) || soft_job_fire;
  assign recovery_job = soft_job_fire ? soft_ldpc_job : dmover_ldpc_job;
  assign combine_in = job_fire && (dmover_ldpc_job.kind == LDPC_COMBINE);
  assign combine_out = ldpc_soft_comb_valid && soft_ldpc_comb_ready;
  assign dispatch_fire = (dec_job_valid & dec_job_ready) != '0;
  assign dispatch_first = dispatch_fire && (dispatch_job.kind == LDPC_FIRST);
  assign result_fire = ldpc_dmover_result_valid && dmover_ldpc_result_ready;
  assign result_slot = slot_of(ldpc_dmover_result.ch, ldpc_dmover_result.buf_id,
                               ldpc_dmover_result.slot);
  assign result_hard_fail = result_fire && ldpc_dmover_result.fail
                            && ((ldpc_dmover_result.kind == LDPC_FIRST)
                                || (ldpc_dmover_result.kind == LDPC_RETRY));

  // ports stay shut in reset
  /* verilator lint_off SYNCASYNCNET */
  // this check samples the reset on the clock on purpose
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !ldpc_dmover_job_ready && !ldpc_dmover_result_valid);
  /* verilator lint_on SYNCASYNCNET */

  // job input
  a_job_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_ldpc_job_valid |-> (int'(dmover_ldpc_job.ch) < NUM_CH));
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_ldpc_job_valid && !ldpc_dmover_job_ready |=> dmover_ldpc_job_valid && $stable(
    dmover_ldpc_job
  ));
  a_job_one_decoder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dec_job_valid));
  a_job_no_combine :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_job_valid != '0) |-> (dispatch_job.kind != LDPC_COMBINE));

  // soft decode jobs share the recovery queue with the data mover's retry jobs
  a_soft_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_job_valid && !ldpc_soft_job_ready |=> soft_ldpc_job_valid && $stable(
    soft_ldpc_job
  ));
  a_soft_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_job_valid |-> (soft_ldpc_job.kind == LDPC_SOFT) && (int'(soft_ldpc_job.ch) < NUM_CH));
  a_recovery_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_fire && job_recovery && soft_job_fire));

  // combine jobs go to the soft store in arrival order, and their results come back
  a_combine_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_soft_comb_valid && !soft_ldpc_comb_ready |=> ldpc_soft_comb_valid && $stable(
    ldpc_soft_comb
  ));
  a_combine_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    combine_out |-> (combine_in_q != combine_out_q) && (ldpc_soft_comb == combine_jobs_q[combine_out_q]));
  a_combine_done_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_comb_done_valid |-> (soft_ldpc_comb_done.kind == LDPC_COMBINE));
  a_combine_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_comb_done_valid && !ldpc_soft_comb_done_ready |=> soft_ldpc_comb_done_valid && $stable(
    soft_ldpc_comb_done
  ));

  // the soft store's page-buffer client only reads
  a_soft_client_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_pbuf_valid |-> !soft_ldpc_pbuf_req.we);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      combine_in_q <= '0;
      combine_out_q <= '0;
    end else begin
      if (combine_in) begin
        combine_in_q <= combine_in_q + 1'b1;
      end
      if (combine_out) begin
        combine_out_q <= combine_out_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (combine_in) begin
      combine_jobs_q[combine_in_q] <= dmover_ldpc_job;
    end
  end

  // results
  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_dmover_result_valid && !dmover_ldpc_result_ready |=> ldpc_dmover_result_valid && $stable(
    ldpc_dmover_result
  ));
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_dmover_result_valid |-> slot_live_q[result_slot]);
  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_dmover_result_valid && ldpc_dmover_result.fail |-> (ldpc_dmover_result.corrected == '0));

  // a slot has one job at a time
  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !slot_live_q[slot_of(
    dmover_ldpc_job.ch, dmover_ldpc_job.buf_id, dmover_ldpc_job.slot
  )]);
  a_soft_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) soft_job_fire |-> !slot_live_q[slot_of(
    soft_ldpc_job.ch, soft_ldpc_job.buf_id, soft_ldpc_job.slot
  )]);

  // A first-pass job passes a recovery job when it was accepted after it and is dispatched while
  // the recovery job waits. Both classes leave in their own order, which a_class_order checks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_in_q <= '0;
      recovery_out_q <= '0;
      first_in_q <= '0;
      first_out_q <= '0;
      for (int i = 0; i < NUM_SEQ; i++) begin
        passes_q[i] <= '0;
        first_seen_q[i] <= '0;
      end
    end else begin
      if (recovery_fire) begin
        recovery_in_q <= recovery_in_q + 1'b1;
        passes_q[recovery_in_q] <= '0;
        first_seen_q[recovery_in_q] <= first_in_q;
      end
      if (job_fire && (dmover_ldpc_job.kind == LDPC_FIRST)) begin
        first_in_q <= first_in_q + 1'b1;
      end
      if (dispatch_fire && (dispatch_job.kind != LDPC_FIRST)) begin
        recovery_out_q <= recovery_out_q + 1'b1;
      end
      if (dispatch_first) begin
        first_out_q <= first_out_q + 1'b1;
        for (int i = 0; i < NUM_SEQ; i++) begin
          if (passed[i]) begin
            passes_q[i] <= passes_q[i] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (recovery_fire) begin
      recovery_jobs_q[recovery_in_q] <= recovery_job;
    end
    if (job_fire && (dmover_ldpc_job.kind == LDPC_FIRST)) begin
      first_jobs_q[first_in_q] <= dmover_ldpc_job;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SEQ; i++) begin
      passed[i] = waiting(SEQ_W'(i)) &&
        (SEQ_W'(first_out_q - first_seen_q[i]) < SEQ_W'(first_in_q - first_seen_q[i]));
    end
  end

  always_comb begin
    max_passes = '0;
    for (int i = 0; i < NUM_SEQ; i++) begin
      if (waiting(SEQ_W'(i)) && (passes_q[i] > max_passes)) begin
        max_passes = passes_q[i];
      end
    end
  end

  a_class_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_fire |-> (dispatch_job == ((dispatch_job.kind == LDPC_FIRST) ? first_jobs_q[first_out_q]
                                                                         : recovery_jobs_q[recovery_out_q])));

  a_recovery_passes :
  assert property (@(posedge clk) disable iff (!rst_n) max_passes <= PASS_LIMIT);

  // a failed hard job writes nothing into its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q <= '0;
      slot_written_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (ldpc_pbuf_valid[ch] && pbuf_ldpc_ready[ch] && ldpc_pbuf_req[ch].we) begin
          slot_written_q[slot_of(CH_W'(ch), ldpc_pbuf_req[ch].buf_id,
                                 SLOT_W'(ldpc_pbuf_req[ch].addr / WORDS_PER_SLOT))] <= 1'b1;
        end
      end
      if (result_fire) begin
        slot_live_q[result_slot] <= 1'b0;
      end
      if (job_fire) begin
        slot_live_q[slot_of(dmover_ldpc_job.ch, dmover_ldpc_job.buf_id, dmover_ldpc_job.slot)]
          <= 1'b1;
        slot_written_q[slot_of(dmover_ldpc_job.ch, dmover_ldpc_job.buf_id, dmover_ldpc_job.slot)]
          <= 1'b0;
      end
      if (soft_job_fire) begin
        slot_live_q[slot_of(soft_ldpc_job.ch, soft_ldpc_job.buf_id, soft_ldpc_job.slot)] <= 1'b1;
        slot_written_q[slot_of(soft_ldpc_job.ch, soft_ldpc_job.buf_id, soft_ldpc_job.slot)] <= 1'b0;
      end
    end
  end

  a_fail_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hard_fail |-> !slot_written_q[result_slot]);

  // writes only into a slot with a job
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_port
    a_port_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_pbuf_valid[ch] && !pbuf_ldpc_ready[ch] |=> ldpc_pbuf_valid[ch] && $stable(
      ldpc_pbuf_req[ch]
    ));
    a_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_pbuf_valid[ch] |-> (ldpc_pbuf_req[ch].addr < BUF_ADDR_W'(BUF_WORDS)));
    a_port_write_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_pbuf_valid[ch] && ldpc_pbuf_req[ch].we |-> slot_live_q[slot_of(
      CH_W'(ch), ldpc_pbuf_req[ch].buf_id, SLOT_W'(ldpc_pbuf_req[ch].addr / WORDS_PER_SLOT)
    )]);
    a_port_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_ldpc_rvalid[ch] == track_valid_q[ch][PBUF_RD_LATENCY-1]);
  end

endmodule

bind pnf_ldpc_dec_pool pnf_ldpc_dec_pool_chk #(
  .NUM_CH       (NUM_CH),
  .NUM_DECODERS (NUM_DECODERS),
  .PASS_LIMIT   (PASS_LIMIT)
) u_pnf_ldpc_dec_pool_chk (.*);
