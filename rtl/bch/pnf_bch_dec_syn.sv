module pnf_bch_dec_syn
  import pnf_pkg::*;
  import pnf_bch_gf_pkg::*;
  import pnf_bch_dec_tables_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic         pool_syn_job_valid,
  output logic         syn_pool_job_ready,
  input  pnf_ecc_job_t pool_syn_job,
  output logic         syn_pool_idle,

  output logic                 syn_pbuf_valid,
  input  logic                 pbuf_syn_ready,
  output pnf_pbuf_req_t        syn_pbuf_req,
  output logic [CH_W-1:0]      syn_pbuf_ch,
  input  logic                 pbuf_syn_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_syn_rdata,

  output logic                 syn_bm_valid,
  input  logic                 bm_syn_ready,
  output pnf_ecc_job_t         syn_bm_job,
  output gf_t [T_MAX-1:0]      syn_bm_odd
);

  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned DATA_PTR_W = 2;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned PART_W = 2;
  localparam int unsigned PARTS_PER_WORD = WORD_BITS / BCH_CHUNK_BITS;

  // job queue, reader side at the tail and accumulator at the head
  pnf_ecc_job_t [JOB_DEPTH-1:0] job_q;
  logic                         job_wr_ptr_q;
  logic                         job_rd_ptr_q;
  logic [1:0]                   job_count_q;
  logic                         job_push;
  logic                         job_pop;
  pnf_ecc_job_t                 acc_job;

  // reader
  logic                    read_active_q;
  logic [CH_W-1:0]         read_ch_q;
  logic                    read_buf_q;
  logic [BUF_ADDR_W-1:0]   read_addr_q;
  logic [WORD_W-1:0]       read_word_q;
  logic                    req_valid_q;
  pnf_pbuf_req_t           req_q;
  logic [CH_W-1:0]         req_ch_q;
  logic                    req_load;
  logic [CREDIT_W-1:0]     credit_used_q;

  // word queue
  logic [DATA_DEPTH-1:0][WORD_BITS-1:0] data_q;
  logic [DATA_PTR_W-1:0]                data_wr_ptr_q;
  logic [DATA_PTR_W-1:0]                data_rd_ptr_q;
  logic [DATA_PTR_W:0]                  data_count_q;
  logic                                 data_pop;

  // accumulator
  logic [PART_W-1:0]          acc_part_q;
  logic [WORD_W-1:0]          acc_word_q;
  logic                       acc_first;
  logic                       acc_last;
  logic                       acc_step;
  logic [BCH_CHUNK_W-1:0]     acc_chunk;
  logic [BCH_CHUNK_BITS-1:0]  chunk_bits;
  gf_t [T_MAX-1:0]            syn_q;
  logic                       done_q;
  pnf_ecc_job_t               done_job_q;

  assign syn_pool_job_ready = !read_active_q && (job_count_q < 2'(JOB_DEPTH));
  assign syn_pool_idle = (job_count_q == '0) && !done_q;
  assign job_push = pool_syn_job_valid && syn_pool_job_ready;
  assign acc_job = job_q[job_rd_ptr_q];

  // job queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wr_ptr_q <= 1'b0;
      job_rd_ptr_q <= 1'b0;
      job_count_q <= '0;
    end else begin
      if (job_push) begin
        job_wr_ptr_q <= !job_wr_ptr_q;
      end
      if (job_pop) begin
        job_rd_ptr_q <= !job_rd_ptr_q;
      end
      job_count_q <= job_count_q + 2'(job_push) - 2'(job_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_q[job_wr_ptr_q] <= pool_syn_job;
    end
  end

  // slot reader, one word request at a time within the credit
  assign req_load = read_active_q && (credit_used_q < CREDIT_W'(DATA_DEPTH))
                    && (!req_valid_q || pbuf_syn_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_ch_q <= '0;
      read_buf_q <= 1'b0;
      read_addr_q <= '0;
      read_word_q <= '0;
    end else begin
      if (job_push) begin
        read_active_q <= 1'b1;
        read_ch_q <= pool_syn_job.ch;
        read_buf_q <= pool_syn_job.buf_id;
        read_addr_q <= slot_base(pool_syn_job.slot);
        read_word_q <= '0;
      end else if (req_load) begin
        read_addr_q <= read_addr_q + 1'b1;
        read_word_q <= read_word_q + 1'b1;
        if (read_word_q == WORD_W'(WORDS_PER_SLOT - 1)) begin
          read_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (pbuf_syn_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_q.we <= 1'b0;
      req_q.buf_id <= read_buf_q;
      req_q.addr <= read_addr_q;
      req_q.wdata <= '0;
      req_ch_q <= read_ch_q;
    end
  end

  assign syn_pbuf_valid = req_valid_q;
  assign syn_pbuf_req = req_q;
  assign syn_pbuf_ch = req_ch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q <= '0;
    end else begin
      credit_used_q <= credit_used_q + CREDIT_W'(req_load) - CREDIT_W'(data_pop);
    end
  end

  // word queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_wr_ptr_q <= '0;
      data_rd_ptr_q <= '0;
      data_count_q <= '0;
    end else begin
      if (pbuf_syn_rvalid) begin
        data_wr_ptr_q <= data_wr_ptr_q + 1'b1;
      end
      if (data_pop) begin
        data_rd_ptr_q <= data_rd_ptr_q + 1'b1;
      end
      data_count_q <= data_count_q + (DATA_PTR_W + 1)'(pbuf_syn_rvalid) - (DATA_PTR_W + 1)'(data_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pbuf_syn_rvalid) begin
      data_q[data_wr_ptr_q] <= pbuf_syn_rdata;
    end
  end

  // syndrome accumulation, 64 bits per clock
  // Every level runs the whole 9216-bit slot with the bits past the codeword zeroed. That scales S_j
  // by a fixed power of alpha, and the chien search works in the same frame.
  assign acc_first = (acc_part_q == '0) && (acc_word_q == '0);
  assign acc_last = (acc_part_q == PART_W'(PARTS_PER_WORD - 1))
                    && (acc_word_q == WORD_W'(WORDS_PER_SLOT - 1));
  assign acc_step = (data_count_q != '0) && (job_count_q != '0) && !(acc_first && done_q && !bm_syn_ready);
  assign data_pop = acc_step && (acc_part_q == PART_W'(PARTS_PER_WORD - 1));
  assign job_pop = acc_step && acc_last;
  assign acc_chunk = {acc_word_q, acc_part_q};
  assign chunk_bits = byte_swap64(data_q[data_rd_ptr_q][acc_part_q*BCH_CHUNK_BITS +: BCH_CHUNK_BITS])
                      & chunk_valid_mask(acc_chunk, bch_code_bits(acc_job.t_level));

  function automatic gf_t [T_MAX-1:0] syndrome_step(input gf_t [T_MAX-1:0] syndrome,
                                                    input logic [BCH_CHUNK_BITS-1:0] chunk);
    gf_t [T_MAX-1:0]                next;
    logic [GF_M+BCH_CHUNK_BITS-1:0] operand;
    gf_t                            value;
    for (int j = 0; j < T_MAX; j++) begin
      operand = {syndrome[j], chunk};
      for (int o = 0; o < GF_M; o++) begin
        value[o] = ^(operand & SYN_MASK[j][o]);
      end
      next[j] = value;
    end
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_part_q <= '0;
      acc_word_q <= '0;
    end else if (acc_step) begin
      acc_part_q <= acc_part_q + 1'b1;
      if (acc_part_q == PART_W'(PARTS_PER_WORD - 1)) begin
        acc_word_q <= acc_last ? '0 : acc_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_step) begin
      syn_q <= syndrome_step(acc_first ? '0 : syn_q, chunk_bits);
    end
  end

  // finished syndromes wait here until the bm stage takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (job_pop) begin
      done_q <= 1'b1;
    end else if (bm_syn_ready) begin
      done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      done_job_q <= acc_job;
    end
  end

  assign syn_bm_valid = done_q;
  assign syn_bm_job = done_job_q;
  assign syn_bm_odd = syn_q;

endmodule
