module pnf_bch_dec_chien
  import pnf_pkg::*;
  import pnf_bch_gf_pkg::*;
  import pnf_bch_dec_pkg::*;
  import pnf_bch_dec_tables_pkg::*;
#(
  parameter int unsigned T_LIMIT = T_MAX,
  localparam int unsigned LOCATOR_LEN = T_LIMIT + 1
) (
  input  logic clk,
  input  logic rst_n,

  input  logic                      bm_chien_valid,
  output logic                      chien_bm_ready,
  input  pnf_ecc_job_t              bm_chien_job,
  input  gf_t [LOCATOR_LEN-1:0]     bm_chien_locator,
  input  logic [BCH_LEN_W-1:0]      bm_chien_len,

  output logic                      chien_ram_we,
  output logic [FIX_ADDR_W-1:0]     chien_ram_waddr,
  output pnf_bch_fix_entry_t        chien_ram_wdata,

  output logic                      chien_fix_valid,
  output pnf_bch_fix_info_t         chien_fix_info,
  input  logic                      fix_chien_release
);

  localparam int unsigned PARTS_PER_WORD = WORD_BITS / BCH_CHUNK_BITS;
  localparam int unsigned COUNT_W = BCH_LEN_W;
  localparam int unsigned EVAL_ROWS = BCH_CHUNK_BITS * GF_M;

  // search
  logic                       load;
  logic                       run_q;
  logic [BCH_CHUNK_W-1:0]     chunk_q;
  logic [CODE_BITS_W-1:0]     code_bits_q;
  logic                       bank_q;
  gf_t [LOCATOR_LEN-1:0]      term_q;
  gf_t [LOCATOR_LEN-1:0]      term_start;
  gf_t [LOCATOR_LEN-1:0]      term_eval;
  logic [BCH_CHUNK_W-1:0]     eval_chunk;
  logic [CODE_BITS_W-1:0]     eval_code_bits;

  // root collection
  logic                                          found_valid_q;
  logic [BCH_CHUNK_BITS-1:0]                     found_root_q;
  logic [BCH_CHUNK_W-1:0]                        found_chunk_q;
  logic                                          found_bank_q;
  logic                                          found_first;
  logic                                          found_last;
  logic [1:0]                                    found_part;
  logic [COUNT_W-1:0]                            root_count_q;
  logic [COUNT_W-1:0]                            root_total;
  logic [PARTS_PER_WORD-2:0][BCH_CHUNK_BITS-1:0] word_flip_q;
  logic [WORD_BITS-1:0]                          word_flip;
  logic                                          word_hit;
  logic [FIX_COUNT_W-1:0]                        entry_q;
  logic [FIX_COUNT_W-1:0]                        entry_base;

  // list banks
  logic                                             wr_bank_q;
  logic                                             rd_bank_q;
  logic [FIX_BANKS-1:0]                             bank_busy_q;
  logic [FIX_BANKS-1:0]                             info_valid_q;
  pnf_bch_fix_info_t [FIX_BANKS-1:0]                info_q;
  pnf_ecc_job_t [FIX_BANKS-1:0]                     bank_job_q;
  logic [FIX_BANKS-1:0][BCH_LEN_W-1:0]              bank_len_q;
  logic [FIX_BANKS-1:0][T_LEVEL_W-1:0]              bank_t_level_q;
  logic [BCH_LEN_W-1:0]                             decide_len;
  logic [BCH_LEN_W-1:0]                             decide_t;
  logic                                             decide_fail;

  assign chien_bm_ready = !run_q && !bank_busy_q[wr_bank_q];
  assign load = bm_chien_valid && chien_bm_ready;

  function automatic gf_t [LOCATOR_LEN-1:0] chien_start(input gf_t [LOCATOR_LEN-1:0] locator);
    gf_t [LOCATOR_LEN-1:0] term;
    gf_t                   coefficient;
    gf_t                   product;
    for (int k = 0; k < LOCATOR_LEN; k++) begin
      coefficient = locator[k];
      for (int o = 0; o < GF_M; o++) begin
        product[o] = ^(coefficient & CHIEN_START_MASK[k][o]);
      end
      term[k] = product;
    end
    return term;
  endfunction

  function automatic gf_t [LOCATOR_LEN-1:0] chien_advance(input gf_t [LOCATOR_LEN-1:0] term);
    gf_t [LOCATOR_LEN-1:0] next;
    gf_t                   coefficient;
    gf_t                   product;
    for (int k = 0; k < LOCATOR_LEN; k++) begin
      coefficient = term[k];
      for (int o = 0; o < GF_M; o++) begin
        product[o] = ^(coefficient & CHIEN_ADVANCE_MASK[k][o]);
      end
      next[k] = product;
    end
    return next;
  endfunction

  // locator value at the 64 positions of the chunk, zero at a root
  // The rows are one flat loop, long enough that Verilator keeps it a loop. Unrolled, the search
  // alone becomes several megabytes of C++ per decoder.
  function automatic logic [BCH_CHUNK_BITS-1:0] chien_roots(input gf_t [LOCATOR_LEN-1:0] term);
    logic [EVAL_ROWS-1:0]      sum;
    logic [BCH_CHUNK_BITS-1:0] root;
    for (int r = 0; r < EVAL_ROWS; r++) begin
      sum[r] = ^(term & CHIEN_EVAL_MASK[r][LOCATOR_LEN*GF_M-1:0]);
    end
    for (int q = 0; q < BCH_CHUNK_BITS; q++) begin
      root[q] = (sum[q*GF_M +: GF_M] == '0);
    end
    return root;
  endfunction

  // the first chunk is searched in the load clock, straight from the locator
  assign term_start = chien_start(bm_chien_locator);
  assign term_eval = run_q ? term_q : term_start;
  assign eval_chunk = run_q ? chunk_q : '0;
  assign eval_code_bits = run_q ? code_bits_q : bch_code_bits(bm_chien_job.t_level);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      chunk_q <= '0;
    end else if (load) begin
      run_q <= 1'b1;
      chunk_q <= BCH_CHUNK_W'(1);
    end else if (run_q) begin
      chunk_q <= chunk_q + 1'b1;
      if (chunk_q == BCH_CHUNK_W'(BCH_CHUNKS - 1)) begin
        run_q <= 1'b0;
      end
    end
  end

  // The search functions are called inside the enabled flops, so an idle decoder costs the
  // simulator nothing. The netlist is the same as with separate next-state signals.
  always_ff @(posedge clk) begin
    if (load || run_q) begin
      term_q <= chien_advance(term_eval);
    end
    if (load) begin
      code_bits_q <= bch_code_bits(bm_chien_job.t_level);
      bank_q <= wr_bank_q;
    end
  end

  // found roots, one chunk per clock behind the search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_q <= 1'b0;
    end else begin
      found_valid_q <= load || run_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load || run_q) begin
      found_root_q <= chien_roots(term_eval) & chunk_valid_mask(eval_chunk, eval_code_bits);
      found_chunk_q <= eval_chunk;
      found_bank_q <= run_q ? bank_q : wr_bank_q;
    end
  end

  assign found_part = found_chunk_q[1:0];
  assign found_first = (found_chunk_q == '0);
  assign found_last = (found_chunk_q == BCH_CHUNK_W'(BCH_CHUNKS - 1));
  assign root_total = (found_first ? '0 : root_count_q) + COUNT_W'($countones(found_root_q));
  assign word_flip = {byte_swap64(found_root_q), word_flip_q};
  assign word_hit = (found_part == 2'(PARTS_PER_WORD - 1)) && (word_flip != '0);
  assign entry_base = found_first ? '0 : entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count_q <= '0;
      entry_q <= '0;
    end else if (found_valid_q) begin
      root_count_q <= root_total;
      entry_q <= entry_base + FIX_COUNT_W'(word_hit);
    end
  end

  always_ff @(posedge clk) begin
    if (found_valid_q && (found_part != 2'(PARTS_PER_WORD - 1))) begin
      word_flip_q[found_part] <= byte_swap64(found_root_q);
    end
  end

  // words with flips go to the list
  assign chien_ram_we = found_valid_q && word_hit;
  assign chien_ram_waddr = (found_bank_q ? FIX_ADDR_W'(WORDS_PER_SLOT) : '0) + FIX_ADDR_W'(entry_base);
  assign chien_ram_wdata.word = found_chunk_q[BCH_CHUNK_W-1:2];
  assign chien_ram_wdata.flip = word_flip;

  // a locator longer than t, or with a root count on the codeword other than its length, fails
  assign decide_len = bank_len_q[found_bank_q];
  assign decide_t = {1'b0, bank_t_level_q[found_bank_q], 3'b000};
  assign decide_fail = (decide_len > decide_t) || (root_total != decide_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
      bank_busy_q <= '0;
      info_valid_q <= '0;
    end else begin
      if (load) begin
        wr_bank_q <= !wr_bank_q;
        bank_busy_q[wr_bank_q] <= 1'b1;
      end
      if (found_valid_q && found_last) begin
        info_valid_q[found_bank_q] <= 1'b1;
      end
      if (fix_chien_release) begin
        rd_bank_q <= !rd_bank_q;
        bank_busy_q[rd_bank_q] <= 1'b0;
        info_valid_q[rd_bank_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bank_job_q[wr_bank_q] <= bm_chien_job;
      bank_len_q[wr_bank_q] <= bm_chien_len;
      bank_t_level_q[wr_bank_q] <= bm_chien_job.t_level;
    end
    if (found_valid_q && found_last) begin
      info_q[found_bank_q].job <= bank_job_q[found_bank_q];
      info_q[found_bank_q].bank <= found_bank_q;
      info_q[found_bank_q].fail <= decide_fail;
      info_q[found_bank_q].corrected <= decide_fail ? '0 : decide_len[NERR_W-1:0];
      info_q[found_bank_q].entries <= entry_base + FIX_COUNT_W'(word_hit);
    end
  end

  assign chien_fix_valid = info_valid_q[rd_bank_q];
  assign chien_fix_info = info_q[rd_bank_q];

endmodule
