module pnf_ldpc_soft_comb
  import pnf_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic             ldpc_comb_valid,
  output logic             comb_ldpc_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // a combine job carries no decoder settings
  input  pnf_ldpc_job_t    ldpc_comb_job,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic             comb_ldpc_done_valid,
  input  logic             ldpc_comb_done_ready,
  output pnf_ldpc_result_t comb_ldpc_done,

  output logic                 comb_pbuf_valid,
  input  logic                 pbuf_comb_ready,
  output logic [CH_W-1:0]      comb_pbuf_ch,
  output pnf_pbuf_req_t        comb_pbuf_req,
  input  logic                 pbuf_comb_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_comb_rdata,

  input  logic                   load_comb_busy,
  output logic                   comb_busy,
  output logic                   comb_store_en,
  output logic                   comb_store_we,
  output logic [SOFT_ADDR_W-1:0] comb_store_addr,
  output logic [WORD_BITS-1:0]   comb_store_wdata,
  input  logic [WORD_BITS-1:0]   store_comb_rdata
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned PAIRS = SOFT_WORDS_PER_SLOT / 2;
  localparam int unsigned PAIR_W = 7;
  localparam logic [SOFT_COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic [1:0] {
    COMB_IDLE,
    COMB_RUN,
    COMB_DONE
  } comb_state_e;

  typedef enum logic [1:0] {
    PHASE_READ_EVEN,
    PHASE_READ_ODD,
    PHASE_WRITE_EVEN,
    PHASE_WRITE_ODD
  } comb_phase_e;

  comb_state_e       state_q;
  comb_phase_e       phase_q;
  logic              started_q;
  logic [CH_W-1:0]   job_ch_q;
  logic              job_buf_q;
  logic [SLOT_W-1:0] job_slot_q;
  logic              job_strobe0_q;
  logic              job_take;

  // page-buffer reads
  logic [BUF_ADDR_W-1:0] pbuf_addr_q;
  logic [WORD_W-1:0]     issued_q;
  logic [PTR_W:0]        credit_q;
  logic                  pbuf_issue;

  // word queue
  logic [DEPTH-1:0][WORD_BITS-1:0] data_q;
  logic [PTR_W-1:0]                wr_ptr_q;
  logic [PTR_W-1:0]                rd_ptr_q;
  logic [PTR_W:0]                  count_q;
  logic                            word_pop;
  logic [WORD_BITS-1:0]            head;

  // store read-modify-write, two chunks at a time
  logic [PAIR_W-1:0]      pair_q;
  logic [SOFT_ADDR_W-1:0] base_q;
  logic                   pair_start;
  logic                   pair_end;
  logic                   last_pair;
  logic [1:0]             part;
  logic [WORD_BITS-1:0]   merged;
  logic [WORD_BITS-1:0]   even_q;
  logic [WORD_BITS-1:0]   odd_q;

  assign job_take = ldpc_comb_valid && comb_ldpc_ready;
  assign comb_ldpc_ready = started_q && (state_q == COMB_IDLE) && !load_comb_busy;
  assign comb_busy = (state_q != COMB_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ch_q <= '0;
      job_buf_q <= 1'b0;
      job_slot_q <= '0;
      job_strobe0_q <= 1'b0;
    end else if (job_take) begin
      job_ch_q <= ldpc_comb_job.ch;
      job_buf_q <= ldpc_comb_job.buf_id;
      job_slot_q <= ldpc_comb_job.slot;
      job_strobe0_q <= ldpc_comb_job.strobe0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COMB_IDLE;
    end else begin
      case (state_q)
        COMB_IDLE: if (job_take) state_q <= COMB_RUN;
        COMB_RUN: if (pair_end && last_pair) state_q <= COMB_DONE;
        COMB_DONE: if (ldpc_comb_done_ready) state_q <= COMB_IDLE;
        default: state_q <= COMB_IDLE;
      endcase
    end
  end

  // slot words of the page buffer, at most four ahead of their use
  assign comb_pbuf_valid = (state_q == COMB_RUN) && (issued_q != WORD_W'(WORDS_PER_SLOT)) &&
    (credit_q != (PTR_W + 1)'(DEPTH));
  assign comb_pbuf_ch = job_ch_q;
  assign comb_pbuf_req = '{we: 1'b0, buf_id: job_buf_q, addr: pbuf_addr_q, wdata: '0};
  assign pbuf_issue = comb_pbuf_valid && pbuf_comb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbuf_addr_q <= '0;
      issued_q <= '0;
    end else if (job_take) begin
      pbuf_addr_q <= BUF_ADDR_W'(ldpc_comb_job.slot) * BUF_ADDR_W'(WORDS_PER_SLOT);
      issued_q <= '0;
    end else if (pbuf_issue) begin
      pbuf_addr_q <= pbuf_addr_q + 1'b1;
      issued_q <= issued_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (pbuf_issue || word_pop) begin
      credit_q <= credit_q + (PTR_W + 1)'(pbuf_issue) - (PTR_W + 1)'(word_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (pbuf_comb_rvalid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (word_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (pbuf_comb_rvalid || word_pop) begin
        count_q <= count_q + (PTR_W + 1)'(pbuf_comb_rvalid) - (PTR_W + 1)'(word_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pbuf_comb_rvalid) begin
      data_q[wr_ptr_q] <= pbuf_comb_rdata;
    end
  end

  assign head = data_q[rd_ptr_q];

  // one page-buffer word holds four chunks, so it serves two pairs
  assign pair_start = (state_q == COMB_RUN) && (phase_q == PHASE_READ_EVEN) && (count_q != '0);
  assign pair_end = (phase_q == PHASE_WRITE_ODD);
  assign last_pair = (pair_q == PAIR_W'(PAIRS - 1));
  assign word_pop = pair_end && pair_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_READ_EVEN;
    end else if (pair_start || (phase_q != PHASE_READ_EVEN)) begin
      phase_q <= comb_phase_e'(phase_q + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
      base_q <= '0;
    end else if (job_take) begin
      pair_q <= '0;
      base_q <= SOFT_ADDR_W'(ldpc_comb_job.slot) * SOFT_ADDR_W'(SOFT_WORDS_PER_SLOT);
    end else if (pair_end) begin
      pair_q <= pair_q + 1'b1;
      base_q <= base_q + SOFT_ADDR_W'(2);
    end
  end

  // the chunk of the word the store has just returned
  assign part = {pair_q[0], (phase_q == PHASE_WRITE_EVEN)};

  always_comb begin
    merged = store_comb_rdata;
    for (int m = 0; m < int'(SOFT_CHUNK_BITS); m++) begin
      logic                    bit_read;
      logic                    sign;
      logic [SOFT_COUNT_W-1:0] count;
      bit_read = head[int'(part)*SOFT_CHUNK_BITS+(m/8)*8+7-(m%8)];
      sign = store_comb_rdata[m];
      count = store_comb_rdata[SOFT_CHUNK_BITS+m*SOFT_COUNT_W+:SOFT_COUNT_W];
      if (job_strobe0_q) begin
        sign = bit_read;
        count = '0;
      end else if ((bit_read != sign) && (count != COUNT_MAX)) begin
        count = count + 1'b1;
      end
      merged[m] = sign;
      merged[SOFT_CHUNK_BITS+m*SOFT_COUNT_W+:SOFT_COUNT_W] = count;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_READ_ODD) begin
      even_q <= merged;
    end
    if (phase_q == PHASE_WRITE_EVEN) begin
      odd_q <= merged;
    end
  end

  assign comb_store_en = pair_start || (phase_q != PHASE_READ_EVEN);
  assign comb_store_we = (phase_q == PHASE_WRITE_EVEN) || (phase_q == PHASE_WRITE_ODD);
  assign comb_store_addr = {base_q[SOFT_ADDR_W-1:1], phase_q[0]};
  assign comb_store_wdata = (phase_q == PHASE_WRITE_ODD) ? odd_q : even_q;

  // result
  assign comb_ldpc_done_valid = (state_q == COMB_DONE);

  always_comb begin
    comb_ldpc_done = '0;
    comb_ldpc_done.ch = job_ch_q;
    comb_ldpc_done.buf_id = job_buf_q;
    comb_ldpc_done.slot = job_slot_q;
    comb_ldpc_done.kind = LDPC_COMBINE;
    comb_ldpc_done.fail = 1'b1;
  end

endmodule
