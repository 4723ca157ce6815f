module pnf_ldpc_dec_chk
  import pnf_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                 pool_dec_job_valid,
  input logic                 dec_pool_job_ready,
  input pnf_ldpc_job_t        pool_dec_job,
  input logic                 dec_pbuf_valid,
  input logic                 pbuf_dec_ready,
  input logic [CH_W-1:0]      dec_pbuf_ch,
  input pnf_pbuf_req_t        dec_pbuf_req,
  input logic                 pbuf_dec_rvalid,
  input logic                 dec_soft_load_valid,
  input logic                 soft_dec_load_ready,
  input logic [SLOT_W-1:0]    dec_soft_load_slot,
  input logic                 soft_dec_word_valid,
  input logic                 dec_pool_result_valid,
  input logic                 pool_dec_result_ready,
  input pnf_ldpc_result_t     dec_pool_result
);

  localparam int unsigned WRITE_W = 6;
  localparam int unsigned LAST_WRITTEN = 32;
  localparam int unsigned LOAD_W = 8;

  logic [PBUF_RD_LATENCY-1:0] track_q;
  logic                       write_take;
  logic [WRITE_W-1:0]         writes_q;
  logic                       load_take;
  logic [LOAD_W-1:0]          words_owed_q;
  logic                       result_hard;

  assign write_take = dec_pbuf_valid && pbuf_dec_ready && dec_pbuf_req.we;
  assign load_take = dec_soft_load_valid && soft_dec_load_ready;
  assign result_hard = (dec_pool_result.kind == LDPC_FIRST) || (dec_pool_result.kind == LDPC_RETRY);

  // reads in flight, and the writes since the last result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
      writes_q <= '0;
      words_owed_q <= '0;
    end else begin
      if (load_take) begin
        words_owed_q <= LOAD_W'(SOFT_WORDS_PER_SLOT) - LOAD_W'(soft_dec_word_valid);
      end else if (soft_dec_word_valid && (words_owed_q != '0)) begin
        words_owed_q <= words_owed_q - 1'b1;
      end
      track_q <= {
        track_q[PBUF_RD_LATENCY-2:0], dec_pbuf_valid && pbuf_dec_ready && !dec_pbuf_req.we
      };
      if (dec_pool_result_valid && pool_dec_result_ready) begin
        writes_q <= WRITE_W'(write_take);
      end else if (write_take) begin
        writes_q <= writes_q + 1'b1;
      end
    end
  end

  // ports stay shut in reset
  /* verilator lint_off SYNCASYNCNET */
  // this check samples the reset on the clock on purpose
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !dec_pool_job_ready && !dec_pool_result_valid && !dec_pbuf_valid
               && !dec_soft_load_valid);
  /* verilator lint_on SYNCASYNCNET */

  // jobs
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_dec_job_valid && !dec_pool_job_ready |=> pool_dec_job_valid && $stable(
    pool_dec_job
  ));
  a_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_dec_job_valid |-> (pool_dec_job.kind != LDPC_COMBINE));

  // results
  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pool_result_valid && !pool_dec_result_ready |=> dec_pool_result_valid && $stable(
    dec_pool_result
  ));
  a_result_iterations :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pool_result_valid |-> (dec_pool_result.iterations != '0));
  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pool_result_valid |-> (dec_pool_result.fail ? (dec_pool_result.corrected == '0)
                                                    : (dec_pool_result.corrected <= LDPC_CORR_W'(MSG_BITS))));
  a_fail_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pool_result_valid && result_hard && dec_pool_result.fail |-> (writes_q == '0) && !write_take);
  a_soft_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pool_result_valid && !result_hard |-> (writes_q == WRITE_W'(LAST_WRITTEN + 1)) && !write_take);
  a_writes_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pool_result_valid |-> (writes_q <= WRITE_W'(LAST_WRITTEN + 1)));

  // soft input
  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_soft_load_valid && !soft_dec_load_ready |=> dec_soft_load_valid && $stable(
    dec_soft_load_slot
  ));
  a_load_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_soft_load_valid |-> (words_owed_q == '0));
  a_word_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_dec_word_valid |-> (words_owed_q != '0) || load_take);

  // page-buffer port
  a_port_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pbuf_valid && !pbuf_dec_ready |=> dec_pbuf_valid && $stable(
    dec_pbuf_req
  ) && $stable(
    dec_pbuf_ch
  ));
  a_port_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pbuf_valid |-> (dec_pbuf_req.addr < BUF_ADDR_W'(BUF_WORDS)));
  a_port_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pbuf_valid && dec_pbuf_req.we |-> (dec_pbuf_req.addr % BUF_ADDR_W'(WORDS_PER_SLOT)) <= BUF_ADDR_W'(LAST_WRITTEN));
  a_port_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    pbuf_dec_rvalid == track_q[PBUF_RD_LATENCY-1]);

endmodule

bind pnf_ldpc_dec pnf_ldpc_dec_chk u_pnf_ldpc_dec_chk (.*);
