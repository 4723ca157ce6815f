module pnf_soft_cover
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  localparam int unsigned NUM_CTX = NUM_CH * BUFS_PER_CH
) (
  input logic clk,
  input logic rst_n,

  input logic          [NUM_CH-1:0][EPOCH_W-1:0] cfg_ch_epoch,
  input pnf_ldpc_cfg_t [NUM_CH-1:0][1:0]         cfg_ch_ldpc,

  input logic         [NUM_CH-1:0] sched_seq_valid,
  input logic         [NUM_CH-1:0] seq_sched_ready,
  input pnf_seq_op_t  [NUM_CH-1:0] sched_seq_op,
  input logic         [NUM_CH-1:0] seq_evt_valid,
  input logic         [NUM_CH-1:0] seq_evt_ready,
  input pnf_seq_evt_t [NUM_CH-1:0] seq_evt,

  input logic [NUM_CTX-1:0] sched_soft_req,
  input logic [NUM_CTX-1:0] soft_sched_grant,
  input logic               dmover_sched_release_valid,
  input logic               sched_dmover_release_ready,
  input pnf_buf_event_t     dmover_sched_release,

  input logic             dmover_ldpc_job_valid,
  input logic             ldpc_dmover_job_ready,
  input pnf_ldpc_job_t    dmover_ldpc_job,
  input logic             soft_ldpc_job_valid,
  input logic             ldpc_soft_job_ready,
  input pnf_ldpc_job_t    soft_ldpc_job,
  input logic             ldpc_soft_comb_valid,
  input logic             soft_ldpc_comb_ready,
  input pnf_ldpc_job_t    ldpc_soft_comb,
  input logic             ldpc_dmover_result_valid,
  input logic             dmover_ldpc_result_ready,
  input pnf_ldpc_result_t ldpc_dmover_result,

  input logic          cmpl_fe_rec_valid,
  input logic          fe_cmpl_rec_ready,
  input pnf_cmpl_rec_t cmpl_fe_rec
);

  localparam int unsigned NUM_STEPS = 7;

  logic completion;
  logic combine;
  logic soft_result;
  logic release_fire;

  assign completion = cmpl_fe_rec_valid && fe_cmpl_rec_ready;
  assign combine = ldpc_soft_comb_valid && soft_ldpc_comb_ready;
  assign soft_result = ldpc_dmover_result_valid && dmover_ldpc_result_ready
                       && (ldpc_dmover_result.kind == LDPC_SOFT);
  assign release_fire = dmover_sched_release_valid && sched_dmover_release_ready;

  // per tag, from the ops sent to the sequencers
  logic [NUM_TAGS-1:0]            soft_op_q;
  logic [NUM_TAGS-1:0]            withdrawn_q;
  logic [NUM_TAGS-1:0]            went_soft_q;
  logic [NUM_TAGS-1:0]            paired_q;
  logic [NUM_TAGS-1:0][TAG_W-1:0] partner_q;
  logic [NUM_TAGS-1:0]            len_zero_q;
  logic [NUM_TAGS-1:0]            read_q;
  logic                           read_done;

  // The info of a READ_ID completion holds ID bytes, so only the completions of tags last sent
  // as reads are taken. The restore, suspend and reset ops of a read keep its mark.
  assign read_done = completion && read_q[cmpl_fe_rec.tag];

  // dispatches and events of every channel
  logic [NUM_STEPS-1:0] step_sent;
  logic                 pair_both_soft;
  logic                 reset_in_loop;
  logic                 timeout_in_loop;
  logic                 reset_waiting;
  logic                 timeout_waiting;

  always_comb begin
    step_sent = '0;
    pair_both_soft = 1'b0;
    reset_in_loop = 1'b0;
    timeout_in_loop = 1'b0;
    reset_waiting = 1'b0;
    timeout_waiting = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (sched_seq_valid[c] && seq_sched_ready[c] && (sched_seq_op[c].entry == EP_RETRY_READ)
          && sched_seq_op[c].soft_step && !sched_seq_op[c].withdraw) begin
        for (int k = 0; k < NUM_STEPS; k++) begin
          step_sent[k] |= 32'(sched_seq_op[c].retry_step) == k;
        end
        if ((sched_seq_op[c].retry_step == '0) && paired_q[sched_seq_op[c].tag]
            && went_soft_q[partner_q[sched_seq_op[c].tag]]) begin
          pair_both_soft = 1'b1;
        end
      end
      if (seq_evt_valid[c] && seq_evt_ready[c] && soft_op_q[seq_evt[c].tag]) begin
        if (withdrawn_q[seq_evt[c].tag]) begin
          if (seq_evt[c].kind == EVT_RESET_ABORT) begin
            reset_waiting |= seq_evt[c].status == ST_ABORTED_BY_RESET;
            timeout_waiting |= seq_evt[c].status == ST_TIMEOUT;
          end
        end else begin
          reset_in_loop |= seq_evt[c].kind == EVT_RESET_ABORT;
          timeout_in_loop |= seq_evt[c].kind == EVT_TIMEOUT;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_op_q <= '0;
      withdrawn_q <= '0;
      went_soft_q <= '0;
      paired_q <= '0;
      partner_q <= '0;
      len_zero_q <= '0;
      read_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (sched_seq_valid[c] && seq_sched_ready[c]) begin
          soft_op_q[sched_seq_op[c].tag] <= (sched_seq_op[c].entry == EP_RETRY_READ) && sched_seq_op[c].soft_step;
          withdrawn_q[sched_seq_op[c].tag] <= sched_seq_op[c].withdraw;
          if (sched_seq_op[c].entry == EP_READ) begin
            read_q[sched_seq_op[c].tag] <= 1'b1;
            went_soft_q[sched_seq_op[c].tag] <= 1'b0;
            paired_q[sched_seq_op[c].tag] <= sched_seq_op[c].pair_valid;
            partner_q[sched_seq_op[c].tag] <= sched_seq_op[c].pair_tag;
            len_zero_q[sched_seq_op[c].tag] <= cfg_ch_ldpc[c][sched_seq_op[c].epoch[0]].soft_len == '0;
            if (sched_seq_op[c].pair_valid) begin
              read_q[sched_seq_op[c].pair_tag] <= 1'b1;
              went_soft_q[sched_seq_op[c].pair_tag] <= 1'b0;
              paired_q[sched_seq_op[c].pair_tag] <= 1'b1;
              partner_q[sched_seq_op[c].pair_tag] <= sched_seq_op[c].tag;
              len_zero_q[sched_seq_op[c].pair_tag] <= cfg_ch_ldpc[c][sched_seq_op[c].epoch[0]].soft_len == '0;
            end
          end else if ((sched_seq_op[c].entry == EP_RETRY_READ) && sched_seq_op[c].soft_step
                       && !sched_seq_op[c].withdraw) begin
            went_soft_q[sched_seq_op[c].tag] <= 1'b1;
          end else if (sched_seq_op[c].entry
                       inside {EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS, EP_FEATURE}) begin
            read_q[sched_seq_op[c].tag] <= 1'b0;
          end
        end
      end
    end
  end

  // store requests and grants per recovery context
  logic [NUM_CTX-1:0]      request_q;
  logic [NUM_CTX-1:0]      grant_q;
  logic [NUM_CTX-1:0]      pending_q;
  logic [NUM_CTX-1:0]      waited_q;
  logic [NUM_CTX-1:0][5:0] jobs_q;
  logic [NUM_CTX-1:0]      owner_jobs_q;
  logic [NUM_CTX-1:0]      grant_rise;
  logic [NUM_CTX-1:0]      job_in;
  logic [NUM_CTX-1:0]      soft_job_in;
  logic [NUM_CTX-1:0]      result_out;
  logic [NUM_CTX-1:0]      released;

  assign grant_rise = soft_sched_grant & ~grant_q;

  always_comb begin
    job_in = '0;
    soft_job_in = '0;
    result_out = '0;
    released = '0;
    if (dmover_ldpc_job_valid && ldpc_dmover_job_ready) begin
      job_in[32'(dmover_ldpc_job.ch) * BUFS_PER_CH + 32'(dmover_ldpc_job.buf_id)] = 1'b1;
    end
    if (soft_ldpc_job_valid && ldpc_soft_job_ready) begin
      soft_job_in[32'(soft_ldpc_job.ch) * BUFS_PER_CH + 32'(soft_ldpc_job.buf_id)] = 1'b1;
    end
    if (ldpc_dmover_result_valid && dmover_ldpc_result_ready) begin
      result_out[32'(ldpc_dmover_result.ch) * BUFS_PER_CH + 32'(ldpc_dmover_result.buf_id)] = 1'b1;
    end
    if (release_fire) begin
      released[32'(dmover_sched_release.ch) * BUFS_PER_CH + 32'(dmover_sched_release.buf_id)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      grant_q <= '0;
      pending_q <= '0;
      waited_q <= '0;
      jobs_q <= '0;
      owner_jobs_q <= '0;
    end else begin
      request_q <= sched_soft_req;
      grant_q <= soft_sched_grant;
      for (int i = 0; i < NUM_CTX; i++) begin
        if (sched_soft_req[i] && !request_q[i]) begin
          pending_q[i] <= 1'b1;
          waited_q[i] <= 1'b0;
        end else if (grant_rise[i] || !sched_soft_req[i]) begin
          pending_q[i] <= 1'b0;
        end else if (pending_q[i] && ((soft_sched_grant & ~(NUM_CTX'(1) << i)) != '0)) begin
          waited_q[i] <= 1'b1;
        end

        jobs_q[i] <= jobs_q[i] + 6'(job_in[i]) + 6'(soft_job_in[i]) - 6'(result_out[i]);
        if (!soft_sched_grant[i]) begin
          owner_jobs_q[i] <= 1'b0;
        end else if (job_in[i] || soft_job_in[i]) begin
          owner_jobs_q[i] <= 1'b1;
        end
      end
    end
  end

  // store grant
  cover_soft_grant_at_once: cover property (@(posedge clk) |(grant_rise & pending_q & ~waited_q));
  cover_soft_grant_after_wait: cover property (@(posedge clk) |(grant_rise & pending_q & waited_q));
  cover_soft_two_requests: cover property (@(posedge clk) $countones(sched_soft_req) == 2);
  cover_soft_three_requests: cover property (@(posedge clk) $countones(sched_soft_req) == 3);

  // soft steps
  cover_soft_step_0: cover property (@(posedge clk) step_sent[0]);
  cover_soft_step_1: cover property (@(posedge clk) step_sent[1]);
  cover_soft_step_2: cover property (@(posedge clk) step_sent[2]);
  cover_soft_step_3: cover property (@(posedge clk) step_sent[3]);
  cover_soft_step_4: cover property (@(posedge clk) step_sent[4]);
  cover_soft_step_5: cover property (@(posedge clk) step_sent[5]);
  cover_soft_step_6: cover property (@(posedge clk) step_sent[6]);
  cover_soft_pair_both_halves: cover property (@(posedge clk) pair_both_soft);

  // combine and soft decode jobs
  cover_soft_combine_strobe0: cover property (@(posedge clk) combine && ldpc_soft_comb.strobe0);
  cover_soft_combine_later: cover property (@(posedge clk) combine && !ldpc_soft_comb.strobe0);
  cover_soft_decode_success: cover property (@(posedge clk) soft_result && !ldpc_dmover_result.fail);
  cover_soft_decode_fail: cover property (@(posedge clk) soft_result && ldpc_dmover_result.fail);

  // read completions
  cover_soft_read_success: cover property (@(posedge clk)
    read_done && (cmpl_fe_rec.status == 4'(ST_SUCCESS)) && cmpl_fe_rec.info[INFO_SOFT_BIT]);
  cover_soft_read_uncorrectable: cover property (@(posedge clk)
    read_done && (cmpl_fe_rec.status == 4'(ST_UNCORRECTABLE)) && cmpl_fe_rec.info[INFO_SOFT_BIT]);
  cover_soft_len0_uncorrectable: cover property (@(posedge clk)
    read_done && (cmpl_fe_rec.status == 4'(ST_UNCORRECTABLE)) && (cmpl_fe_rec.info[3:0] == ECC_LDPC)
    && !cmpl_fe_rec.info[INFO_SOFT_BIT] && len_zero_q[cmpl_fe_rec.tag]);

  // stops inside the loop and while waiting for the store
  cover_soft_reset_in_loop: cover property (@(posedge clk) reset_in_loop);
  cover_soft_timeout_in_loop: cover property (@(posedge clk) timeout_in_loop);
  cover_soft_reset_waiting: cover property (@(posedge clk) reset_waiting);
  cover_soft_timeout_waiting: cover property (@(posedge clk) timeout_waiting);

  // The owner's buffer release frees the store only when no final record came, so the release
  // must find every LDPC job of the buffer returned.
  cover_soft_release_after_drain: cover property (@(posedge clk)
    |(released & soft_sched_grant & owner_jobs_q) && (jobs_q[32'(dmover_sched_release.ch) * BUFS_PER_CH
                                                             + 32'(dmover_sched_release.buf_id)] == '0));

  // commit of a channel while its soft loop runs
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : gen_ch
    logic [EPOCH_W-1:0] epoch_q;
    logic               loop_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q <= '0;
        loop_q <= 1'b0;
      end else begin
        epoch_q <= cfg_ch_epoch[ch];
        if (sched_seq_valid[ch] && seq_sched_ready[ch] && (sched_seq_op[ch].entry == EP_RETRY_READ)
            && sched_seq_op[ch].soft_step && !sched_seq_op[ch].withdraw) begin
          loop_q <= 1'b1;
        end else if (soft_sched_grant[ch*BUFS_PER_CH+:BUFS_PER_CH] == '0) begin
          loop_q <= 1'b0;
        end
      end
    end

    cover_soft_commit_in_loop: cover property (@(posedge clk) loop_q && (cfg_ch_epoch[ch] != epoch_q));
  end

endmodule

bind pnf_core pnf_soft_cover #(
  .NUM_CH(NUM_CH)
) u_soft_cover (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .cfg_ch_epoch              (cfg_ch_epoch),
  .cfg_ch_ldpc               (cfg_ch_ldpc),
  .sched_seq_valid           (sched_seq_valid),
  .seq_sched_ready           (seq_sched_ready),
  .sched_seq_op              (sched_seq_op),
  .seq_evt_valid             (seq_evt_valid),
  .seq_evt_ready             (seq_evt_ready),
  .seq_evt                   (seq_evt),
  .sched_soft_req            (sched_soft_req),
  .soft_sched_grant          (soft_sched_grant),
  .dmover_sched_release_valid(dmover_sched_release_valid),
  .sched_dmover_release_ready(sched_dmover_release_ready),
  .dmover_sched_release      (dmover_sched_release),
  .dmover_ldpc_job_valid     (dmover_ldpc_job_valid),
  .ldpc_dmover_job_ready     (ldpc_dmover_job_ready),
  .dmover_ldpc_job           (dmover_ldpc_job),
  .soft_ldpc_job_valid       (soft_ldpc_job_valid),
  .ldpc_soft_job_ready       (ldpc_soft_job_ready),
  .soft_ldpc_job             (soft_ldpc_job),
  .ldpc_soft_comb_valid      (ldpc_soft_comb_valid),
  .soft_ldpc_comb_ready      (soft_ldpc_comb_ready),
  .ldpc_soft_comb            (ldpc_soft_comb),
  .ldpc_dmover_result_valid  (ldpc_dmover_result_valid),
  .dmover_ldpc_result_ready  (dmover_ldpc_result_ready),
  .ldpc_dmover_result        (ldpc_dmover_result),
  .cmpl_fe_rec_valid         (cmpl_fe_rec_valid),
  .fe_cmpl_rec_ready         (fe_cmpl_rec_ready),
  .cmpl_fe_rec               (cmpl_fe_rec)
);
