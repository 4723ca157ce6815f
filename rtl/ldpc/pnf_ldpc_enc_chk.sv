module pnf_ldpc_enc_chk
  import pnf_pkg::*;
(
  input logic clk,
  // reset gates the assertions and is checked on the clock, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic         pool_enc_job_start,
  input pnf_ecc_job_t pool_enc_job,
  input logic         enc_pool_idle,
  input logic         enc_pool_done_valid,
  input logic         pool_enc_done_ready,
  input pnf_ecc_job_t enc_pool_done,

  input logic               enc_pool_req_valid,
  input logic               pool_enc_req_ready,
  input logic [CH_W-1:0]    enc_pool_req_ch,
  input pnf_pbuf_req_t      enc_pool_req
);

  localparam int unsigned READ_WORDS = DATA_WORDS_PER_SLOT + 1;
  localparam int unsigned TAIL_WORDS = WORDS_PER_SLOT - DATA_WORDS_PER_SLOT;
  localparam int unsigned COUNT_W = 6;

  pnf_ecc_job_t          job_q;
  logic                  busy_q;
  logic [COUNT_W-1:0]    reads_q;
  logic [COUNT_W-1:0]    writes_q;
  logic                  req_accept;
  logic [BUF_ADDR_W-1:0] slot_base;
  logic [BUF_ADDR_W-1:0] expect_addr;

  assign req_accept = enc_pool_req_valid && pool_enc_req_ready;
  assign slot_base = BUF_ADDR_W'(job_q.slot) * BUF_ADDR_W'(WORDS_PER_SLOT);
  assign expect_addr = enc_pool_req.we ? slot_base + BUF_ADDR_W'(DATA_WORDS_PER_SLOT) + BUF_ADDR_W'(writes_q)
                                       : slot_base + BUF_ADDR_W'(reads_q);

  // job and accepted words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
      busy_q <= 1'b0;
      reads_q <= '0;
      writes_q <= '0;
    end else begin
      if (pool_enc_job_start) begin
        job_q <= pool_enc_job;
        busy_q <= 1'b1;
        reads_q <= '0;
        writes_q <= '0;
      end else begin
        if (enc_pool_done_valid && pool_enc_done_ready) begin
          busy_q <= 1'b0;
        end
        if (req_accept && !enc_pool_req.we) begin
          reads_q <= reads_q + COUNT_W'(1);
        end
        if (req_accept && enc_pool_req.we) begin
          writes_q <= writes_q + COUNT_W'(1);
        end
      end
    end
  end

  // quiet in reset and while idle
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> enc_pool_idle && !enc_pool_done_valid && !enc_pool_req_valid);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pool_idle |-> !busy_q && !enc_pool_done_valid && !enc_pool_req_valid);

  // job start and done
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pool_enc_job_start |-> enc_pool_idle);
  a_start_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_enc_job_start |-> pool_enc_job.t_level == ECC_LDPC);
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pool_done_valid && !pool_enc_done_ready |=> enc_pool_done_valid && $stable(
    enc_pool_done
  ));
  a_done_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pool_done_valid |-> busy_q && enc_pool_done == job_q && writes_q == COUNT_W'(TAIL_WORDS));

  // page buffer requests, held until accepted
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pool_req_valid && !pool_enc_req_ready |=> enc_pool_req_valid && $stable(
    enc_pool_req
  ) && $stable(
    enc_pool_req_ch
  ));
  a_req_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pool_req_valid |-> busy_q && enc_pool_req_ch == job_q.ch
    && enc_pool_req.buf_id == job_q.buf_id && enc_pool_req.addr == expect_addr);

  // words 0 to 32 are read, then words 32 to 35 written
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pool_req_valid && !enc_pool_req.we |-> reads_q < COUNT_W'(READ_WORDS) && writes_q == '0);
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pool_req_valid && enc_pool_req.we |->
    reads_q == COUNT_W'(READ_WORDS) && writes_q < COUNT_W'(TAIL_WORDS));

endmodule

bind pnf_ldpc_enc pnf_ldpc_enc_chk u_pnf_ldpc_enc_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .pool_enc_job_start (pool_enc_job_start),
  .pool_enc_job       (pool_enc_job),
  .enc_pool_idle      (enc_pool_idle),
  .enc_pool_done_valid(enc_pool_done_valid),
  .pool_enc_done_ready(pool_enc_done_ready),
  .enc_pool_done      (enc_pool_done),
  .enc_pool_req_valid (enc_pool_req_valid),
  .pool_enc_req_ready (pool_enc_req_ready),
  .enc_pool_req_ch    (enc_pool_req_ch),
  .enc_pool_req       (enc_pool_req)
);
