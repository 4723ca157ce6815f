module pnf_ldpc_soft_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC,
  // a soft loop of seven steps takes about 63,000 clocks, so this leaves room for long waits
  parameter int unsigned OWNER_BOUND = 4_000_000
) (
  input logic clk,
  input logic rst_n,

  input logic [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req,
  input logic [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant,

  input logic             ldpc_soft_comb_valid,
  input logic             soft_ldpc_comb_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // only the owner fields of the combine job and the command are checked
  input pnf_ldpc_job_t    ldpc_soft_comb,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic             soft_ldpc_comb_done_valid,
  input logic             ldpc_soft_comb_done_ready,
  input pnf_ldpc_result_t soft_ldpc_comb_done,

  input logic            soft_ldpc_pbuf_valid,
  input logic            ldpc_soft_pbuf_ready,
  input logic [CH_W-1:0] soft_ldpc_pbuf_ch,
  input pnf_pbuf_req_t   soft_ldpc_pbuf_req,

  input logic              rrm_soft_dec_valid,
  input logic              soft_rrm_dec_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_soft_dec_cmd_t rrm_soft_dec,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic              soft_ldpc_job_valid,
  input logic              ldpc_soft_job_ready,
  input pnf_ldpc_job_t     soft_ldpc_job,

  input logic [NUM_DECODERS-1:0] ldpc_soft_load_valid,
  input logic [NUM_DECODERS-1:0] soft_ldpc_load_ready,
  input logic [NUM_DECODERS-1:0] soft_ldpc_word_valid,

  input logic            owner_valid,
  input logic [CH_W-1:0] owner_ch,
  input logic            owner_buf,
  input logic            owner_release,
  input logic            comb_busy,
  input logic            comb_store_en,
  input logic            load_busy,
  input logic            load_store_en
);

  localparam int unsigned NUM_CTX = NUM_CH * BUFS_PER_CH;
  localparam int unsigned AGE_W = $clog2(OWNER_BOUND + 1);
  localparam int unsigned OWED_W = 9;

  logic [NUM_CTX-1:0] req;
  logic [NUM_CTX-1:0] grant;
  logic [NUM_CTX-1:0] req_q;
  logic [NUM_CTX-1:0] grant_q;
  logic [NUM_CTX-1:0] served_q;
  logic [AGE_W-1:0]   owner_age_q;
  logic               load_take;
  logic [OWED_W-1:0]  words_owed_q;

  assign req = sched_soft_req;
  assign grant = soft_sched_grant;
  assign load_take = |(ldpc_soft_load_valid & soft_ldpc_load_ready);

  // grants since each request rose, owner age and words owed to the decoders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      grant_q <= '0;
      served_q <= '0;
      owner_age_q <= '0;
      words_owed_q <= '0;
    end else begin
      req_q <= req;
      grant_q <= grant;
      served_q <= (served_q | (grant & ~grant_q)) & ~(req & ~req_q);
      if (!owner_valid || owner_release) begin
        owner_age_q <= '0;
      end else if (owner_age_q != '1) begin
        owner_age_q <= owner_age_q + 1'b1;
      end
      words_owed_q <= words_owed_q + (load_take ? OWED_W'(SOFT_WORDS_PER_SLOT) : '0) -
        OWED_W'(soft_ldpc_word_valid != '0);
    end
  end

  // ports stay shut in reset
  /* verilator lint_off SYNCASYNCNET */
  // this check samples the reset on the clock on purpose
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> (grant == '0) && !soft_ldpc_comb_ready && !soft_ldpc_comb_done_valid &&
    !soft_ldpc_pbuf_valid && !soft_rrm_dec_ready && !soft_ldpc_job_valid &&
    (soft_ldpc_load_ready == '0) && (soft_ldpc_word_valid == '0));
  /* verilator lint_on SYNCASYNCNET */

  // store grant
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_owner_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owner_age_q < AGE_W'(OWNER_BOUND));

  for (genvar i = 0; i < NUM_CTX; i++) begin : g_ctx
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] && !grant_q[i] |-> req_q[i]);
    a_grant_once :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] && !grant_q[i] |-> !served_q[i]);
    a_grant_held :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] && !owner_release |=> grant[i]);
  end

  // work only for the owner's buffer
  a_comb_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_soft_comb_valid |-> owner_valid && (ldpc_soft_comb.ch == owner_ch) &&
    (ldpc_soft_comb.buf_id == owner_buf) && (ldpc_soft_comb.kind == LDPC_COMBINE));
  a_command_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrm_soft_dec_valid |-> owner_valid && (rrm_soft_dec.ch == owner_ch) &&
    (rrm_soft_dec.buf_id == owner_buf));
  a_job_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_job_valid |-> owner_valid && (soft_ldpc_job.ch == owner_ch) &&
    (soft_ldpc_job.buf_id == owner_buf) && (soft_ldpc_job.kind == LDPC_SOFT));

  // combine and decoder loads never share the store
  a_store_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(comb_store_en && load_busy) && !(load_store_en && comb_busy));

  // handshakes
  a_comb_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_comb_done_valid && !ldpc_soft_comb_done_ready |=> soft_ldpc_comb_done_valid &&
    $stable(
    soft_ldpc_comb_done
  ));
  a_comb_done_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_comb_done_valid |-> (soft_ldpc_comb_done.kind == LDPC_COMBINE) &&
    soft_ldpc_comb_done.fail && (soft_ldpc_comb_done.iterations == '0) &&
    (soft_ldpc_comb_done.corrected == '0));
  a_pbuf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_pbuf_valid && !ldpc_soft_pbuf_ready |=> soft_ldpc_pbuf_valid && $stable(
    soft_ldpc_pbuf_req
  ) && $stable(
    soft_ldpc_pbuf_ch
  ));
  a_pbuf_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_pbuf_valid |-> !soft_ldpc_pbuf_req.we &&
    (soft_ldpc_pbuf_req.addr < BUF_ADDR_W'(BUF_WORDS)));
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_ldpc_job_valid && !ldpc_soft_job_ready |=> soft_ldpc_job_valid && $stable(
    soft_ldpc_job
  ));

  // loads, one at a time and 144 words each
  a_load_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    ldpc_soft_load_valid & soft_ldpc_load_ready
  ));
  a_load_after_words :
  assert property (@(posedge clk) disable iff (!rst_n) load_take |-> (words_owed_q <= OWED_W'(2)));
  a_word_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(soft_ldpc_word_valid));
  a_word_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (soft_ldpc_word_valid != '0) |-> (words_owed_q != '0));

endmodule

bind pnf_ldpc_soft pnf_ldpc_soft_chk #(
  .NUM_CH      (NUM_CH),
  .NUM_DECODERS(NUM_DECODERS)
) u_pnf_ldpc_soft_chk (.*);
