module pnf_ldpc_enc
  import pnf_pkg::*;
  import pnf_ldpc_code_pkg::*;
(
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

  localparam int unsigned BEAT_BITS = LDPC_LOAD_BITS;
  localparam int unsigned BEATS_PER_BUF_WORD = WORD_BITS / BEAT_BITS;
  localparam int unsigned MSG_BEATS = (MSG_BITS + BEAT_BITS - 1) / BEAT_BITS;
  localparam int unsigned LAST_BEAT = MSG_BEATS - 1;
  localparam int unsigned READ_WORDS = DATA_WORDS_PER_SLOT + 1;
  localparam int unsigned TAIL_WORDS = WORDS_PER_SLOT - DATA_WORDS_PER_SLOT;
  localparam int unsigned TAIL_BITS = TAIL_WORDS * WORD_BITS;
  localparam int unsigned META_BITS = SLOT_META_BYTES * 8;
  localparam int unsigned PARITY_COLS = LDPC_COLS - LDPC_MSG_COLS;
  localparam int unsigned GEAR_BITS = LDPC_Z + BEAT_BITS;
  localparam int unsigned GEAR_UNIT_BITS = 16;
  localparam int unsigned COL_UNITS = LDPC_Z / GEAR_UNIT_BITS;
  localparam int unsigned UNIT_SHIFT_W = $clog2(GEAR_UNIT_BITS);
  localparam int unsigned COL_DEG = 3;
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned RD_WORD_W = 6;
  localparam int unsigned FILL_W = 4;
  localparam int unsigned COL_INDEX_W = 6;
  localparam int unsigned FIFO_DEPTH = 2;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_STREAM,
    ENC_PARITY,
    ENC_WRITE,
    ENC_DONE
  } pnf_ldpc_enc_state_e;

  typedef struct packed {
    logic [LDPC_ROWS-1:0]    row;
    logic [LDPC_SHIFT_W-1:0] shift;
  } pnf_ldpc_lane_t;

  pnf_ldpc_enc_state_e state_q;
  pnf_ecc_job_t        job_q;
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
  logic [BEAT_W-1:0]    stream_word_q;
  logic [BEAT_BITS-1:0] beat_raw;
  logic [BEAT_BITS-1:0] beat_msb_first;
  logic [BEAT_BITS-1:0] beat;
  logic [FILL_W-1:0]    beat_units;
  logic                 stream_step;
  logic                 stream_last;

  // gearbox in 16-bit units, element k of a column is stream bit 144c + k
  logic [LDPC_Z-1:0]    gear_q;
  logic [FILL_W-1:0]    gear_fill_q;
  logic [GEAR_BITS-1:0] gear_joined;
  logic [FILL_W-1:0]    gear_sum;
  logic                 gear_emit;

  // column stage
  logic                               col_valid_q;
  logic                               col_last_q;
  logic [LDPC_Z-1:0]                  col_data_q;
  logic [COL_INDEX_W-1:0]             col_index_q;
  pnf_ldpc_lane_t [COL_DEG-1:0]       col_lane_q;
  pnf_ldpc_lane_t [COL_DEG-1:0]       col_lane_next;
  logic [COL_DEG-1:0][LDPC_Z-1:0]     lane_rotated;
  logic [LDPC_ROWS-1:0][LDPC_Z-1:0]   row_input;

  // row sums and parity
  logic [LDPC_ROWS-1:0][LDPC_Z-1:0]        lambda_q;
  logic                                    lambda_last_q;
  logic                                    parity_first_q;
  logic [LDPC_Z-1:0]                       parity_later [PARITY_COLS-1];
  logic [LDPC_Z-1:0]                       parity_first;
  logic [LDPC_Z-1:0]                       parity_stored;

  // write back
  logic [TAIL_BITS-1:0] tail_q;
  logic [1:0]           wr_word_q;
  logic [WORD_BITS-1:0] wr_data;
  logic                 wr_accept;
  logic                 done_accept;

  // block v rotated by s has element k equal to element (k + s) mod Z of v
  function automatic logic [LDPC_Z-1:0] rotate_fixed(input logic [LDPC_Z-1:0] block,
                                                     input int unsigned amount);
    logic [LDPC_Z-1:0] result;
    for (int unsigned k = 0; k < LDPC_Z; k++) begin
      result[k] = block[(k+amount)%LDPC_Z];
    end
    return result;
  endfunction

  function automatic logic [LDPC_Z-1:0] rotate(input logic [LDPC_Z-1:0] block,
                                               input logic [LDPC_SHIFT_W-1:0] shift);
    logic [LDPC_Z-1:0] result;
    result = block;
    for (int unsigned level = 0; level < LDPC_SHIFT_W; level++) begin
      if (shift[level]) begin
        result = rotate_fixed(result, 1 << level);
      end
    end
    return result;
  endfunction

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
          if (lambda_last_q) begin
            state_q <= ENC_PARITY;
          end
        end
        ENC_PARITY: begin
          if (parity_first_q) begin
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
      slot_base_q <= '0;
    end else if (pool_enc_job_start) begin
      job_q <= pool_enc_job;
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
  assign beat_raw = head_word[stream_word_q[1:0]*BEAT_BITS+:BEAT_BITS];

  always_comb begin
    for (int lane = 0; lane < BEAT_BITS / 8; lane++) begin
      beat_msb_first[BEAT_BITS-1-8*lane-:8] = beat_raw[8*lane+:8];
    end
  end

  // the last beat holds only the two metadata bytes
  assign stream_last = stream_word_q == BEAT_W'(LAST_BEAT);

  always_comb begin
    for (int unsigned k = 0; k < BEAT_BITS; k++) begin
      beat[k] = beat_msb_first[BEAT_BITS-1-k] && (!stream_last || k < META_BITS);
    end
  end

  assign beat_units = stream_last ? FILL_W'(META_BITS / GEAR_UNIT_BITS) : FILL_W'(BEAT_BITS / GEAR_UNIT_BITS);
  assign stream_step = state_q == ENC_STREAM && stream_word_q <= BEAT_W'(LAST_BEAT) && fifo_count_q != 2'd0;
  assign fifo_pop = stream_step && (stream_word_q[1:0] == 2'(BEATS_PER_BUF_WORD - 1) || stream_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_word_q <= '0;
    end else if (pool_enc_job_start) begin
      stream_word_q <= '0;
    end else if (stream_step) begin
      stream_word_q <= stream_word_q + BEAT_W'(1);
    end
  end

  // gearbox, a column leaves once 144 bits have arrived
  assign gear_joined = GEAR_BITS'(gear_q) | (GEAR_BITS'(beat) << {gear_fill_q, UNIT_SHIFT_W'(0)});
  assign gear_sum = gear_fill_q + beat_units;
  assign gear_emit = stream_step && gear_sum >= FILL_W'(COL_UNITS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_fill_q <= '0;
    end else if (pool_enc_job_start) begin
      gear_fill_q <= '0;
    end else if (stream_step) begin
      gear_fill_q <= gear_emit ? gear_sum - FILL_W'(COL_UNITS) : gear_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (pool_enc_job_start) begin
      gear_q <= '0;
    end else if (gear_emit) begin
      gear_q <= LDPC_Z'(gear_joined >> LDPC_Z);
    end else if (stream_step) begin
      gear_q <= gear_joined[LDPC_Z-1:0];
    end
  end

  // rows and shifts of the leaving column, lane 0 takes the lowest row
  always_comb begin
    int unsigned lane;
    lane = 0;
    col_lane_next = '0;
    for (int unsigned row = 0; row < LDPC_ROWS; row++) begin
      if (LDPC_BASE_VALID[row][col_index_q] && lane < COL_DEG) begin
        col_lane_next[lane].row = LDPC_ROWS'(1) << row;
        col_lane_next[lane].shift = LDPC_BASE_SHIFT[row][col_index_q];
        lane = lane + 1;
      end
    end
  end

  // column stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
      col_last_q <= 1'b0;
      col_index_q <= '0;
    end else begin
      col_valid_q <= gear_emit;
      col_last_q <= gear_emit && col_index_q == COL_INDEX_W'(LDPC_MSG_COLS - 1);
      if (pool_enc_job_start) begin
        col_index_q <= '0;
      end else if (gear_emit) begin
        col_index_q <= col_index_q + COL_INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gear_emit) begin
      col_data_q <= gear_joined[LDPC_Z-1:0];
      col_lane_q <= col_lane_next;
    end
  end

  // row sums, every row takes at most one lane per column
  for (genvar lane = 0; lane < COL_DEG; lane++) begin : g_lane
    assign lane_rotated[lane] = rotate(col_data_q, col_lane_q[lane].shift);
  end

  always_comb begin
    for (int unsigned row = 0; row < LDPC_ROWS; row++) begin
      row_input[row] = '0;
      for (int unsigned lane = 0; lane < COL_DEG; lane++) begin
        row_input[row] = row_input[row] | (lane_rotated[lane] & {LDPC_Z{col_lane_q[lane].row[row]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pool_enc_job_start) begin
      lambda_q <= '0;
    end else if (col_valid_q) begin
      lambda_q <= lambda_q ^ row_input;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lambda_last_q <= 1'b0;
      parity_first_q <= 1'b0;
    end else begin
      lambda_last_q <= col_valid_q && col_last_q;
      parity_first_q <= lambda_last_q;
    end
  end

  // parity by accumulation, p_0 first and p_1 to p_6 one clock later
  always_comb begin
    parity_first = '0;
    for (int unsigned row = 0; row < LDPC_ROWS; row++) begin
      parity_first = parity_first ^ lambda_q[row];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < LDPC_Z; k++) begin
      parity_stored[k] = tail_q[TAIL_BITS-META_BITS-1-k];
    end
  end

  always_comb begin
    logic [LDPC_Z-1:0] running;
    running = lambda_q[0] ^ rotate_fixed(parity_stored, 1);
    parity_later[0] = running;
    for (int unsigned row = 1; row < PARITY_COLS - 1; row++) begin
      running = running ^ lambda_q[row] ^ (row == 3 ? parity_stored : '0);
      parity_later[row] = running;
    end
  end

  // tail, stream bit i of metadata and parity sits at bit TAIL_BITS - 1 - i
  assign wr_accept = state_q == ENC_WRITE && pool_enc_req_ready;

  always_ff @(posedge clk) begin
    if (stream_step && stream_last) begin
      tail_q[TAIL_BITS-1-:META_BITS] <= beat_msb_first[BEAT_BITS-1-:META_BITS];
    end else if (lambda_last_q) begin
      for (int unsigned k = 0; k < LDPC_Z; k++) begin
        tail_q[TAIL_BITS-META_BITS-1-k] <= parity_first[k];
      end
    end else if (parity_first_q) begin
      for (int unsigned column = 1; column < PARITY_COLS; column++) begin
        for (int unsigned k = 0; k < LDPC_Z; k++) begin
          tail_q[TAIL_BITS-META_BITS-1-column*LDPC_Z-k] <= parity_later[column-1][k];
        end
      end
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

  always_comb begin
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      wr_data[8*lane+:8] = tail_q[TAIL_BITS-1-8*lane-:8];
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
