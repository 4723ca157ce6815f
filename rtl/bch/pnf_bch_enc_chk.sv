module pnf_bch_enc_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_ENCODERS = NUM_ENC
) (
  input logic clk,
  // reset gates the assertions and is checked on the clock, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic         dmover_enc_job_valid,
  input logic         enc_dmover_job_ready,
  input pnf_ecc_job_t dmover_enc_job,
  input logic         enc_dmover_done_valid,
  input logic         dmover_enc_done_ready,
  input pnf_ecc_job_t enc_dmover_done,

  input logic          [NUM_CH-1:0] enc_pbuf_valid,
  input logic          [NUM_CH-1:0] pbuf_enc_ready,
  input pnf_pbuf_req_t [NUM_CH-1:0] enc_pbuf_req,
  input logic          [NUM_CH-1:0] pbuf_enc_rvalid
);

  localparam int unsigned JOB_KEYS = MAX_CH * BUFS_PER_CH * SLOTS_PER_PAGE;

  logic                                      job_accept;
  logic                                      done_accept;
  logic [JOB_KEYS-1:0]                       active_q;
  int unsigned                               in_flight_q;
  logic [NUM_CH-1:0][PBUF_RD_LATENCY-1:0]    rd_pipe_q;

  function automatic int unsigned job_key(input logic [CH_W-1:0] ch, input logic buf_id,
                                          input logic [SLOT_W-1:0] slot);
    return (int'(ch) * BUFS_PER_CH + int'(buf_id)) * SLOTS_PER_PAGE + int'(slot);
  endfunction

  // word of the slot that an active job on this buffer owns, or -1
  function automatic int slot_word(input int unsigned ch, input logic buf_id,
                                   input logic [BUF_ADDR_W-1:0] addr,
                                   input logic [JOB_KEYS-1:0] active);
    int word;
    word = -1;
    for (int unsigned slot = 0; slot < SLOTS_PER_PAGE; slot++) begin
      if (active[(ch * BUFS_PER_CH + int'(buf_id)) * SLOTS_PER_PAGE + slot]
          && int'(addr) >= int'(slot * WORDS_PER_SLOT)
          && int'(addr) < int'((slot + 1) * WORDS_PER_SLOT)) begin
        word = int'(addr) - int'(slot * WORDS_PER_SLOT);
      end
    end
    return word;
  endfunction

  assign job_accept = dmover_enc_job_valid && enc_dmover_job_ready;
  assign done_accept = enc_dmover_done_valid && dmover_enc_done_ready;

  // jobs in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      in_flight_q <= 0;
      rd_pipe_q <= '0;
    end else begin
      if (done_accept) begin
        active_q[job_key(enc_dmover_done.ch, enc_dmover_done.buf_id, enc_dmover_done.slot)] <= 1'b0;
      end
      if (job_accept) begin
        active_q[job_key(dmover_enc_job.ch, dmover_enc_job.buf_id, dmover_enc_job.slot)] <= 1'b1;
      end
      in_flight_q <= in_flight_q + (job_accept ? 1 : 0) - (done_accept ? 1 : 0);
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        rd_pipe_q[ch] <= {
          rd_pipe_q[ch][PBUF_RD_LATENCY-2:0],
          enc_pbuf_valid[ch] && pbuf_enc_ready[ch] && !enc_pbuf_req[ch].we
        };
      end
    end
  end

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !enc_dmover_job_ready && !enc_dmover_done_valid && enc_pbuf_valid == '0);

  // job and done handshakes
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_enc_job_valid && !enc_dmover_job_ready |=> dmover_enc_job_valid && $stable(
    dmover_enc_job
  ));
  a_job_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_accept |-> dmover_enc_job.t_level >= T_LEVEL_W'(1) && dmover_enc_job.t_level <= T_LEVEL_W'(T_LEVEL_MAX)
    || dmover_enc_job.t_level == ECC_LDPC);
  a_job_unique :
  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> !active_q[job_key(
    dmover_enc_job.ch, dmover_enc_job.buf_id, dmover_enc_job.slot
  )]);
  a_job_limit :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= NUM_ENCODERS);
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_dmover_done_valid && !dmover_enc_done_ready |=> enc_dmover_done_valid && $stable(
    enc_dmover_done
  ));
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) enc_dmover_done_valid |-> active_q[job_key(
    enc_dmover_done.ch, enc_dmover_done.buf_id, enc_dmover_done.slot
  )]);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    // page buffer request held until accepted
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      enc_pbuf_valid[ch] && !pbuf_enc_ready[ch] |=> enc_pbuf_valid[ch] && $stable(
      enc_pbuf_req[ch]
    ));

    // reads cover words 0 to 32 and writes words 32 to 35 of an active slot
    a_read_words :
    assert property (@(posedge clk) disable iff (!rst_n)
      enc_pbuf_valid[ch] && !enc_pbuf_req[ch].we |->
      slot_word(
      ch, enc_pbuf_req[ch].buf_id, enc_pbuf_req[ch].addr, active_q
    ) inside {[0 : DATA_WORDS_PER_SLOT]});
    a_write_words :
    assert property (@(posedge clk) disable iff (!rst_n)
      enc_pbuf_valid[ch] && enc_pbuf_req[ch].we |->
      slot_word(
      ch, enc_pbuf_req[ch].buf_id, enc_pbuf_req[ch].addr, active_q
    ) inside {[DATA_WORDS_PER_SLOT : WORDS_PER_SLOT - 1]});

    // read data returns a fixed latency after the accepted read
    a_read_return :
    assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_enc_rvalid[ch] == rd_pipe_q[ch][PBUF_RD_LATENCY-1]);
  end

endmodule

bind pnf_bch_enc_pool pnf_bch_enc_chk #(
  .NUM_CH      (NUM_CH),
  .NUM_ENCODERS(NUM_ENCODERS)
) u_pnf_bch_enc_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .dmover_enc_job_valid (dmover_enc_job_valid),
  .enc_dmover_job_ready (enc_dmover_job_ready),
  .dmover_enc_job       (dmover_enc_job),
  .enc_dmover_done_valid(enc_dmover_done_valid),
  .dmover_enc_done_ready(dmover_enc_done_ready),
  .enc_dmover_done      (enc_dmover_done),
  .enc_pbuf_valid       (enc_pbuf_valid),
  .pbuf_enc_ready       (pbuf_enc_ready),
  .enc_pbuf_req         (enc_pbuf_req),
  .pbuf_enc_rvalid      (pbuf_enc_rvalid)
);
