module pnf_bch_enc_core
  import pnf_pkg::*;
  import pnf_bch_enc_tables_pkg::*;
#(
  parameter int unsigned T_LIMIT = T_MAX
) (
  input  logic clk,
  input  logic rst_n,

  input  logic         pool_enc_job_start,
  input  pnf_ecc_job_t pool_enc_job,
  output logic         enc_pool_idle,
  output logic         enc_pool_done_valid,
  input  logic         pool_enc_done_ready,
  output pnf_ecc_job_t enc_pool_done,

  output logic                 enc_pool_req_valid,
  input  logic                 pool_enc_req_ready,
  output logic [CH_W-1:0]      enc_pool_req_ch,
  output pnf_pbuf_req_t        enc_pool_req,
  input  logic [WORD_BITS-1:0] pool_enc_rdata
);

  localparam int unsigned BEATS_PER_BUF_WORD = WORD_BITS / ENC_WORD_BITS;
  localparam int unsigned MSG_BEATS = (MSG_BITS + ENC_WORD_BITS - 1) / ENC_WORD_BITS;
  localparam int unsigned LAST_BEAT = MSG_BEATS - 1;
  localparam int unsigned READ_WORDS = DATA_WORDS_PER_SLOT + 1;
  localparam int unsigned TAIL_WORDS = WORDS_PER_SLOT - DATA_WORDS_PER_SLOT;
  localparam int unsigned TAIL_BITS = TAIL_WORDS * WORD_BITS;
  localparam int unsigned META_BITS = SLOT_META_BYTES * 8;
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned RD_WORD_W = 6;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned LEAD_W = 6;
  localparam int unsigned STAGES = T_LIMIT / T_STEP;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_STREAM,
    ENC_PARITY,
    ENC_WRITE,
    ENC_DONE
  } pnf_enc_state_e;

  pnf_enc_state_e state_q;
  pnf_ecc_job_t   job_q;
  logic [T_LEVEL_W-1:0] level;

  // per job constants
  logic [LEAD_W-1:0]     lead_q;
  logic [BEAT_W-1:0]     stream_words_q;
  logic [INDEX_W-1:0]    chunks_q;
  logic [LEAD_W-1:0]     align_q;
  logic [7:0]            tail_end_q;
  logic [STAGES-1:0]     stage_active_q;
  logic [BUF_ADDR_W-1:0] slot_base_q;

  // read issue and return
  logic [RD_WORD_W-1:0]       rd_word_q;
  logic [1:0]                 reserved_q;
  logic [PBUF_RD_LATENCY-1:0] rd_pipe_q;
  logic                       rd_request;
  logic                       rd_accept;
  logic                       rd_return;

  // word buffer
  logic [WORD_BITS-1:0] fifo_data_q [FIFO_DEPTH];
  logic                 fifo_wr_ptr_q;
  logic                 fifo_rd_ptr_q;
  logic [1:0]           fifo_count_q;
  logic                 fifo_pop;
  logic [WORD_BITS-1:0] head_word;

  // message stream
  logic [BEAT_W-1:0]          stream_word_q;
  logic [ENC_WORD_BITS-1:0]   prev_beat_q;
  logic [ENC_WORD_BITS-1:0]   beat_raw;
  logic [ENC_WORD_BITS-1:0]   beat_msb_first;
  logic [ENC_WORD_BITS-1:0]   beat;
  logic [ENC_WORD_BITS-1:0]   align_next;
  logic                       stream_step;
  logic                       stream_has_beat;
  logic                       align_valid_q;
  logic                       align_last_q;
  logic [ENC_WORD_BITS-1:0]   align_word_q;

  // division stages
  logic [STAGES:0]                          div_valid;
  logic [STAGES:0]                          div_last;
  // the quotient of the last stage is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0][ENC_WORD_BITS-1:0]       div_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES-1:0][ENC_STAGE_DEG_MAX-1:0] remainder;
  logic                                     job_clear;

  // product chain
  logic [INDEX_W-1:0]                 feed_index_q;
  logic                               feed_valid;
  logic [STAGES:0]                    mul_valid;
  logic [STAGES:0]                    mul_last;
  // the chunk index leaving the chain is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0][INDEX_W-1:0]       mul_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES:0][ENC_WORD_BITS-1:0] mul_chunk;

  // parity and write
  logic [META_BITS+TAIL_BITS-1:0] tail_q;
  logic [ENC_WORD_BITS-1:0]       prev_chunk_q;
  logic [ENC_WORD_BITS-1:0]       chunk_aligned;
  logic [1:0]                     wr_word_q;
  logic [WORD_BITS-1:0]           wr_data;
  logic                           wr_accept;
  logic                           done_accept;

  assign level = pool_enc_job.t_level;
  assign job_clear = pool_enc_job_start;

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENC_IDLE;
    end else begin
      unique case (state_q)
        ENC_IDLE: begin
          if (pool_enc_job_start) begin
            state_q <= ENC_STREAM;
          end
        end
        ENC_STREAM: begin
          if (div_valid[STAGES] && div_last[STAGES]) begin
            state_q <= ENC_PARITY;
          end
        end
        ENC_PARITY: begin
          if (mul_valid[0] && mul_last[0]) begin
            state_q <= ENC_WRITE;
          end
        end
        ENC_WRITE: begin
          if (wr_accept && wr_word_q == 2'(TAIL_WORDS - 1)) begin
            state_q <= ENC_DONE;
          end
        end
        ENC_DONE: begin
          if (done_accept) begin
            state_q <= ENC_IDLE;
          end
        end
        default: begin
          state_q <= ENC_IDLE;
        end
      endcase
    end
  end

  // job latch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
      lead_q <= '0;
      stream_words_q <= '0;
      chunks_q <= '0;
      align_q <= '0;
      tail_end_q <= '0;
      stage_active_q <= '0;
      slot_base_q <= '0;
    end else if (pool_enc_job_start) begin
      job_q <= pool_enc_job;
      lead_q <= ENC_LEVEL_LEAD[level];
      stream_words_q <= ENC_LEVEL_WORDS[level];
      chunks_q <= ENC_LEVEL_CHUNKS[level];
      align_q <= ENC_LEVEL_ALIGN[level];
      tail_end_q <= 8'(SLOT_META_BYTES) + ENC_LEVEL_PARITY_BYTES[level];
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_active_q[stage] <= ENC_LEVEL_PARITY_BITS[level] > 10'(stage * ENC_STAGE_DEG_MAX);
      end
      slot_base_q <= BUF_ADDR_W'({pool_enc_job.slot, 5'b0}) + BUF_ADDR_W'({pool_enc_job.slot, 2'b0});
    end
  end

  assign enc_pool_idle = state_q == ENC_IDLE;
  assign enc_pool_done_valid = state_q == ENC_DONE;
  assign enc_pool_done = job_q;
  assign done_accept = enc_pool_done_valid & pool_enc_done_ready;

  // read issue, at most two words reserved
  assign rd_request = state_q == ENC_STREAM && rd_word_q < RD_WORD_W'(READ_WORDS) && reserved_q < 2'(FIFO_DEPTH);
  assign rd_accept = rd_request & pool_enc_req_ready;
  assign rd_return = rd_pipe_q[PBUF_RD_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word_q <= '0;
      reserved_q <= '0;
      rd_pipe_q <= '0;
    end else begin
      if (pool_enc_job_start) begin
        rd_word_q <= '0;
      end else if (rd_accept) begin
        rd_word_q <= rd_word_q + RD_WORD_W'(1);
      end
      reserved_q <= reserved_q + 2'(rd_accept) - 2'(fifo_pop);
      rd_pipe_q <= {rd_pipe_q[PBUF_RD_LATENCY-2:0], rd_accept};
    end
  end

  // word buffer
  always_ff @(posedge clk) begin
    if (rd_return) begin
      fifo_data_q[fifo_wr_ptr_q] <= pool_enc_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= 1'b0;
      fifo_rd_ptr_q <= 1'b0;
      fifo_count_q <= '0;
    end else begin
      if (rd_return) begin
        fifo_wr_ptr_q <= ~fifo_wr_ptr_q;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= ~fifo_rd_ptr_q;
      end
      fifo_count_q <= fifo_count_q + 2'(rd_return) - 2'(fifo_pop);
    end
  end

  assign head_word = fifo_data_q[fifo_rd_ptr_q];

  // beat unpack, slot bytes go most significant bit first
  assign beat_raw = head_word[stream_word_q[1:0]*ENC_WORD_BITS+:ENC_WORD_BITS];

  always_comb begin
    for (int lane = 0; lane < ENC_WORD_BITS / 8; lane++) begin
      beat_msb_first[ENC_WORD_BITS-1-8*lane-:8] = beat_raw[8*lane+:8];
    end
  end

  // the last message beat holds only the two metadata bytes
  always_comb begin
    beat = '0;
    if (stream_word_q < BEAT_W'(LAST_BEAT)) begin
      beat = beat_msb_first;
    end else if (stream_word_q == BEAT_W'(LAST_BEAT)) begin
      beat[ENC_WORD_BITS-1-:META_BITS] = beat_msb_first[ENC_WORD_BITS-1-:META_BITS];
    end
  end

  assign stream_has_beat = stream_word_q <= BEAT_W'(LAST_BEAT);
  assign stream_step = state_q == ENC_STREAM && stream_word_q < stream_words_q
                       && (!stream_has_beat || fifo_count_q != 2'd0);
  assign fifo_pop = stream_step && stream_has_beat
                    && (stream_word_q[1:0] == 2'(BEATS_PER_BUF_WORD - 1) || stream_word_q == BEAT_W'(LAST_BEAT));

  // leading zeros make the stream a whole number of words
  assign align_next = ENC_WORD_BITS'({prev_beat_q, beat} >> lead_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_word_q <= '0;
      align_valid_q <= 1'b0;
      align_last_q <= 1'b0;
    end else begin
      if (pool_enc_job_start) begin
        stream_word_q <= '0;
      end else if (stream_step) begin
        stream_word_q <= stream_word_q + BEAT_W'(1);
      end
      align_valid_q <= stream_step;
      align_last_q <= stream_step && stream_word_q == stream_words_q - BEAT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (pool_enc_job_start) begin
      prev_beat_q <= '0;
    end else if (stream_step) begin
      prev_beat_q <= beat;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_step) begin
      align_word_q <= align_next;
    end
  end

  // division stages
  assign div_valid[0] = align_valid_q;
  assign div_last[0] = align_last_q;
  assign div_word[0] = align_word_q;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned DEG = ENC_STAGE_DEG[stage];
    logic [DEG-1:0]           stage_remainder;
    logic [ENC_WORD_BITS-1:0] stage_input;

    assign stage_input = div_word[stage] & {ENC_WORD_BITS{stage_active_q[stage]}};

    pnf_bch_enc_stage #(
      .STAGE(stage)
    ) u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .stage_clear     (job_clear),
      .prev_stage_valid(div_valid[stage]),
      .prev_stage_last (div_last[stage]),
      .prev_stage_word (stage_input),
      .stage_next_valid(div_valid[stage+1]),
      .stage_next_last (div_last[stage+1]),
      .stage_next_word (div_word[stage+1]),
      .stage_remainder (stage_remainder)
    );

    assign remainder[stage] = ENC_STAGE_DEG_MAX'(stage_remainder);
  end

  // product chain feed
  assign feed_valid = state_q == ENC_PARITY && feed_index_q < chunks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_index_q <= '0;
    end else if (pool_enc_job_start) begin
      feed_index_q <= '0;
    end else if (feed_valid) begin
      feed_index_q <= feed_index_q + INDEX_W'(1);
    end
  end

  assign mul_valid[STAGES] = feed_valid;
  assign mul_last[STAGES] = feed_index_q == chunks_q - INDEX_W'(1);
  assign mul_index[STAGES] = feed_index_q;
  assign mul_chunk[STAGES] = '0;

  // horner chain, r1 + q1 (r2 + q2 (r3 + ...)), least significant chunk first
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_mul
    localparam int unsigned DEG = ENC_STAGE_DEG[stage];

    pnf_bch_enc_mul #(
      .STAGE  (stage),
      .INDEX_W(INDEX_W)
    ) u_mul (
      .clk                (clk),
      .rst_n              (rst_n),
      .mul_clear          (job_clear),
      .prev_mul_valid     (mul_valid[stage+1]),
      .prev_mul_last      (mul_last[stage+1]),
      .prev_mul_index     (mul_index[stage+1]),
      .prev_mul_chunk     (mul_chunk[stage+1]),
      .stage_mul_remainder(remainder[stage][DEG-1:0]),
      .mul_next_valid     (mul_valid[stage]),
      .mul_next_last      (mul_last[stage]),
      .mul_next_index     (mul_index[stage]),
      .mul_next_chunk     (mul_chunk[stage])
    );
  end

  // parity collect, aligned to the top of the parity field
  assign chunk_aligned = ENC_WORD_BITS'(({mul_chunk[0], prev_chunk_q} << align_q) >> ENC_WORD_BITS);
  assign wr_accept = state_q == ENC_WRITE && pool_enc_req_ready;

  // ones shifted in below the parity become the padding bits of the last parity byte at t = 72
  always_ff @(posedge clk) begin
    if (pool_enc_job_start) begin
      prev_chunk_q <= '1;
    end else if (mul_valid[0]) begin
      prev_chunk_q <= mul_chunk[0];
    end
  end

  always_ff @(posedge clk) begin
    if (stream_step && stream_word_q == BEAT_W'(LAST_BEAT)) begin
      tail_q[TAIL_BITS+:META_BITS] <= beat_msb_first[ENC_WORD_BITS-1-:META_BITS];
    end else if (mul_valid[0]) begin
      tail_q[TAIL_BITS-1:0] <= {chunk_aligned, tail_q[TAIL_BITS-1:ENC_WORD_BITS]};
    end else if (wr_accept) begin
      tail_q <= tail_q << WORD_BITS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_word_q <= '0;
    end else if (pool_enc_job_start) begin
      wr_word_q <= '0;
    end else if (wr_accept) begin
      wr_word_q <= wr_word_q + 2'd1;
    end
  end

  // write word, pad bytes after the parity are ffh
  always_comb begin
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if ({1'b0, wr_word_q, 5'(lane)} >= tail_end_q) begin
        wr_data[8*lane+:8] = 8'hff;
      end else begin
        wr_data[8*lane+:8] = tail_q[META_BITS+TAIL_BITS-1-8*lane-:8];
      end
    end
  end

  // page buffer request
  assign enc_pool_req_valid = rd_request || state_q == ENC_WRITE;
  assign enc_pool_req_ch = job_q.ch;
  assign enc_pool_req.we = state_q == ENC_WRITE;
  assign enc_pool_req.buf_id = job_q.buf_id;
  assign enc_pool_req.addr = state_q == ENC_WRITE
                             ? slot_base_q + BUF_ADDR_W'(DATA_WORDS_PER_SLOT) + BUF_ADDR_W'(wr_word_q)
                             : slot_base_q + BUF_ADDR_W'(rd_word_q);
  assign enc_pool_req.wdata = state_q == ENC_WRITE ? wr_data : '0;

endmodule
