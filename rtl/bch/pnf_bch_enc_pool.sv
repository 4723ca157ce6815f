module pnf_bch_enc_pool
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_ENCODERS = NUM_ENC,
  parameter int unsigned T_LIMIT = T_MAX
) (
  input  logic clk,
  input  logic rst_n,

  input  logic         dmover_enc_job_valid,
  output logic         enc_dmover_job_ready,
  input  pnf_ecc_job_t dmover_enc_job,
  output logic         enc_dmover_done_valid,
  input  logic         dmover_enc_done_ready,
  output pnf_ecc_job_t enc_dmover_done,

  output logic          [NUM_CH-1:0]                enc_pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_enc_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                enc_pbuf_req,
  // read returns are timed by each encoder from its own accepted reads
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic          [NUM_CH-1:0]                pbuf_enc_rvalid,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_enc_rdata
);

  localparam int unsigned ENC_W = NUM_ENCODERS > 1 ? $clog2(NUM_ENCODERS) : 1;

  logic                                     running_q;
  logic [NUM_ENCODERS-1:0]                  enc_idle;
  logic [NUM_ENCODERS-1:0]                  enc_start;
  logic                                     job_is_ldpc;
  logic [NUM_ENCODERS-1:0]                  bch_start;
  logic [NUM_ENCODERS-1:0]                  ldpc_start;
  logic [NUM_ENCODERS-1:0]                  bch_idle;
  logic [NUM_ENCODERS-1:0]                  bch_done_valid;
  pnf_ecc_job_t [NUM_ENCODERS-1:0]          bch_done;
  logic [NUM_ENCODERS-1:0]                  bch_req_valid;
  logic [NUM_ENCODERS-1:0][CH_W-1:0]        bch_req_ch;
  pnf_pbuf_req_t [NUM_ENCODERS-1:0]         bch_req;
  logic [NUM_ENCODERS-1:0]                  ldpc_idle;
  logic [NUM_ENCODERS-1:0]                  ldpc_done_valid;
  pnf_ecc_job_t [NUM_ENCODERS-1:0]          ldpc_done;
  logic [NUM_ENCODERS-1:0]                  ldpc_req_valid;
  logic [NUM_ENCODERS-1:0][CH_W-1:0]        ldpc_req_ch;
  pnf_pbuf_req_t [NUM_ENCODERS-1:0]         ldpc_req;
  logic [NUM_ENCODERS-1:0]                  enc_done_valid;
  logic [NUM_ENCODERS-1:0]                  enc_done_ready;
  pnf_ecc_job_t [NUM_ENCODERS-1:0]          enc_done;
  logic [NUM_ENCODERS-1:0]                  enc_req_valid;
  logic [NUM_ENCODERS-1:0]                  enc_req_ready;
  logic [NUM_ENCODERS-1:0][CH_W-1:0]        enc_req_ch;
  pnf_pbuf_req_t [NUM_ENCODERS-1:0]         enc_req;
  logic [NUM_ENCODERS-1:0][WORD_BITS-1:0]   enc_rdata;
  logic [NUM_CH-1:0][NUM_ENCODERS-1:0]      ch_want;
  logic [NUM_CH-1:0][NUM_ENCODERS-1:0]      ch_grant;
  logic [NUM_CH-1:0][NUM_ENCODERS-1:0]      ch_grant_q;
  logic [NUM_CH-1:0]                        ch_hold_q;
  logic [NUM_CH-1:0][ENC_W-1:0]             ch_next_q;
  logic [NUM_ENCODERS-1:0]                  done_grant;
  logic [NUM_ENCODERS-1:0]                  done_grant_q;
  logic                                     done_hold_q;
  logic [ENC_W-1:0]                         done_next_q;

  // round robin starting at first, one-hot result
  function automatic logic [NUM_ENCODERS-1:0] pick_round_robin(input logic [NUM_ENCODERS-1:0] want,
                                                               input logic [ENC_W-1:0] first);
    logic [NUM_ENCODERS-1:0] grant;
    logic                    found;
    int unsigned             candidate;
    grant = '0;
    found = 1'b0;
    for (int unsigned offset = 0; offset < NUM_ENCODERS; offset++) begin
      candidate = int'(first) + offset;
      if (candidate >= NUM_ENCODERS) begin
        candidate = candidate - NUM_ENCODERS;
      end
      if (!found && want[candidate]) begin
        grant[candidate] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [ENC_W-1:0] after_grant(input logic [NUM_ENCODERS-1:0] grant);
    logic [ENC_W-1:0] next;
    next = '0;
    for (int unsigned encoder = 0; encoder < NUM_ENCODERS; encoder++) begin
      if (grant[encoder]) begin
        next = encoder == NUM_ENCODERS - 1 ? '0 : ENC_W'(encoder + 1);
      end
    end
    return next;
  endfunction

  // no job is taken in the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // job dispatch, lowest idle encoder slot
  assign job_is_ldpc = dmover_enc_job.t_level == ECC_LDPC;
  assign enc_dmover_job_ready = running_q && |enc_idle;
  assign bch_start = enc_start & {NUM_ENCODERS{!job_is_ldpc}};
  assign ldpc_start = enc_start & {NUM_ENCODERS{job_is_ldpc}};

  always_comb begin
    logic taken;
    taken = 1'b0;
    enc_start = '0;
    for (int unsigned encoder = 0; encoder < NUM_ENCODERS; encoder++) begin
      if (!taken && enc_idle[encoder]) begin
        enc_start[encoder] = dmover_enc_job_valid && running_q;
        taken = 1'b1;
      end
    end
  end

  // a slot runs one job at a time on its bch or its ldpc encoder, which share its port
  for (genvar encoder = 0; encoder < NUM_ENCODERS; encoder++) begin : g_encoder
    pnf_bch_enc_core #(
      .T_LIMIT(T_LIMIT)
    ) u_core (
      .clk                (clk),
      .rst_n              (rst_n),
      .pool_enc_job_start (bch_start[encoder]),
      .pool_enc_job       (dmover_enc_job),
      .enc_pool_idle      (bch_idle[encoder]),
      .enc_pool_done_valid(bch_done_valid[encoder]),
      .pool_enc_done_ready(enc_done_ready[encoder]),
      .enc_pool_done      (bch_done[encoder]),
      .enc_pool_req_valid (bch_req_valid[encoder]),
      .pool_enc_req_ready (enc_req_ready[encoder]),
      .enc_pool_req_ch    (bch_req_ch[encoder]),
      .enc_pool_req       (bch_req[encoder]),
      .pool_enc_rdata     (enc_rdata[encoder])
    );

    pnf_ldpc_enc u_ldpc (
      .clk                (clk),
      .rst_n              (rst_n),
      .pool_enc_job_start (ldpc_start[encoder]),
      .pool_enc_job       (dmover_enc_job),
      .enc_pool_idle      (ldpc_idle[encoder]),
      .enc_pool_done_valid(ldpc_done_valid[encoder]),
      .pool_enc_done_ready(enc_done_ready[encoder]),
      .enc_pool_done      (ldpc_done[encoder]),
      .enc_pool_req_valid (ldpc_req_valid[encoder]),
      .pool_enc_req_ready (enc_req_ready[encoder]),
      .enc_pool_req_ch    (ldpc_req_ch[encoder]),
      .enc_pool_req       (ldpc_req[encoder]),
      .pool_enc_rdata     (enc_rdata[encoder])
    );

    // slot outputs follow its busy encoder
    assign enc_idle[encoder] = bch_idle[encoder] && ldpc_idle[encoder];
    assign enc_done_valid[encoder] = bch_done_valid[encoder] || ldpc_done_valid[encoder];
    assign enc_done[encoder] = ldpc_idle[encoder] ? bch_done[encoder] : ldpc_done[encoder];
    assign enc_req_valid[encoder] = bch_req_valid[encoder] || ldpc_req_valid[encoder];
    assign enc_req_ch[encoder] = ldpc_idle[encoder] ? bch_req_ch[encoder] : ldpc_req_ch[encoder];
    assign enc_req[encoder] = ldpc_idle[encoder] ? bch_req[encoder] : ldpc_req[encoder];

    assign enc_req_ready[encoder] = pbuf_enc_ready[enc_req_ch[encoder]] && ch_grant[enc_req_ch[encoder]][encoder];
    assign enc_rdata[encoder] = pbuf_enc_rdata[enc_req_ch[encoder]];
  end

  // page buffer port per channel, a request is held until accepted
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    always_comb begin
      for (int unsigned encoder = 0; encoder < NUM_ENCODERS; encoder++) begin
        ch_want[ch][encoder] = enc_req_valid[encoder] && enc_req_ch[encoder] == CH_W'(ch);
      end
    end

    assign ch_grant[ch] = ch_hold_q[ch] ? ch_grant_q[ch] : pick_round_robin(ch_want[ch], ch_next_q[ch]);
    assign enc_pbuf_valid[ch] = |ch_want[ch];

    always_comb begin
      enc_pbuf_req[ch] = '0;
      for (int unsigned encoder = 0; encoder < NUM_ENCODERS; encoder++) begin
        if (ch_grant[ch][encoder]) begin
          enc_pbuf_req[ch] = enc_req[encoder];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ch_hold_q[ch] <= 1'b0;
        ch_grant_q[ch] <= '0;
        ch_next_q[ch] <= '0;
      end else begin
        ch_hold_q[ch] <= enc_pbuf_valid[ch] && !pbuf_enc_ready[ch];
        ch_grant_q[ch] <= ch_grant[ch];
        if (enc_pbuf_valid[ch] && pbuf_enc_ready[ch]) begin
          ch_next_q[ch] <= after_grant(ch_grant[ch]);
        end
      end
    end
  end

  // done return, held until accepted
  assign done_grant = done_hold_q ? done_grant_q : pick_round_robin(enc_done_valid, done_next_q);
  assign enc_dmover_done_valid = |enc_done_valid;
  assign enc_done_ready = done_grant & {NUM_ENCODERS{dmover_enc_done_ready}};

  always_comb begin
    enc_dmover_done = '0;
    for (int unsigned encoder = 0; encoder < NUM_ENCODERS; encoder++) begin
      if (done_grant[encoder]) begin
        enc_dmover_done = enc_done[encoder];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_hold_q <= 1'b0;
      done_grant_q <= '0;
      done_next_q <= '0;
    end else begin
      done_hold_q <= enc_dmover_done_valid && !dmover_enc_done_ready;
      done_grant_q <= done_grant;
      if (enc_dmover_done_valid && dmover_enc_done_ready) begin
        done_next_q <= after_grant(done_grant);
      end
    end
  end

endmodule
