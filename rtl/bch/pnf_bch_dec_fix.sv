module pnf_bch_dec_fix
  import pnf_pkg::*;
  import pnf_bch_gf_pkg::*;
  import pnf_bch_dec_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic                 chien_fix_valid,
  input  pnf_bch_fix_info_t    chien_fix_info,
  output logic                 fix_chien_release,

  output logic                  fix_ram_re,
  output logic [FIX_ADDR_W-1:0] fix_ram_raddr,
  input  pnf_bch_fix_entry_t    ram_fix_rdata,

  output logic                 fix_pbuf_valid,
  input  logic                 pbuf_fix_ready,
  output pnf_pbuf_req_t        fix_pbuf_req,
  output logic [CH_W-1:0]      fix_pbuf_ch,
  input  logic                 pbuf_fix_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_fix_rdata,

  output logic                 fix_pool_result_valid,
  input  logic                 pool_fix_result_ready,
  output pnf_dec_result_t      fix_pool_result
);

  localparam int unsigned PEND_DEPTH = 4;
  localparam int unsigned PEND_PTR_W = 2;

  typedef enum logic [1:0] {
    FIX_IDLE,
    FIX_WRITE,
    FIX_RESULT
  } fix_state_e;

  typedef struct packed {
    logic [BUF_ADDR_W-1:0] addr;
    logic [WORD_BITS-1:0]  word;
  } pend_entry_t;

  fix_state_e             state_q;
  pnf_bch_fix_info_t      info_q;
  logic [BUF_ADDR_W-1:0]  base_q;
  logic [FIX_COUNT_W-1:0] fetch_q;
  logic [FIX_COUNT_W-1:0] written_q;
  logic                   stage_valid_q;
  logic                   stage_take;

  // read-modify-write window, data returns in request order
  pend_entry_t [PEND_DEPTH-1:0] pend_q;
  logic [PEND_DEPTH-1:0]        pend_data_q;
  logic [PEND_PTR_W-1:0]        pend_head_q;
  logic [PEND_PTR_W-1:0]        pend_tail_q;
  logic [PEND_PTR_W-1:0]        pend_fill_q;
  logic [PEND_PTR_W:0]          pend_count_q;
  logic                         pend_push;
  logic                         pend_pop;

  logic          req_valid_q;
  pnf_pbuf_req_t req_q;
  logic          req_free;
  logic          req_write;
  logic          req_read;
  logic          write_done;

  assign req_free = !req_valid_q || pbuf_fix_ready;
  assign req_write = (state_q == FIX_WRITE) && req_free && (pend_count_q != '0) && pend_data_q[pend_head_q];
  assign req_read = (state_q == FIX_WRITE) && req_free && !req_write && stage_valid_q
                    && (pend_count_q < (PEND_PTR_W + 1)'(PEND_DEPTH));
  assign pend_push = req_read;
  assign pend_pop = req_write;
  assign stage_take = req_read;
  assign write_done = req_valid_q && req_q.we && pbuf_fix_ready;

  // list fetch, one entry staged ahead of its read
  assign fix_ram_re = (state_q == FIX_WRITE) && (fetch_q != info_q.entries) && (!stage_valid_q || stage_take);
  assign fix_ram_raddr = (info_q.bank ? FIX_ADDR_W'(WORDS_PER_SLOT) : '0) + FIX_ADDR_W'(fetch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FIX_IDLE;
      fetch_q <= '0;
      written_q <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        FIX_IDLE: begin
          fetch_q <= '0;
          written_q <= '0;
          if (chien_fix_valid) begin
            state_q <= (chien_fix_info.fail || (chien_fix_info.entries == '0)) ? FIX_RESULT : FIX_WRITE;
          end
        end
        FIX_WRITE: begin
          if (fix_ram_re) begin
            fetch_q <= fetch_q + 1'b1;
          end
          if (write_done) begin
            written_q <= written_q + 1'b1;
            if (written_q + 1'b1 == info_q.entries) begin
              state_q <= FIX_RESULT;
            end
          end
        end
        FIX_RESULT: begin
          if (pool_fix_result_ready) begin
            state_q <= FIX_IDLE;
          end
        end
        default: begin
          state_q <= FIX_IDLE;
        end
      endcase
      if (fix_ram_re) begin
        stage_valid_q <= 1'b1;
      end else if (stage_take) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == FIX_IDLE) && chien_fix_valid) begin
      info_q <= chien_fix_info;
      base_q <= slot_base(chien_fix_info.job.slot);
    end
  end

  // pending words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_head_q <= '0;
      pend_tail_q <= '0;
      pend_fill_q <= '0;
      pend_count_q <= '0;
      pend_data_q <= '0;
    end else begin
      if (pend_push) begin
        pend_tail_q <= pend_tail_q + 1'b1;
        pend_data_q[pend_tail_q] <= 1'b0;
      end
      if (pbuf_fix_rvalid) begin
        pend_fill_q <= pend_fill_q + 1'b1;
        pend_data_q[pend_fill_q] <= 1'b1;
      end
      if (pend_pop) begin
        pend_head_q <= pend_head_q + 1'b1;
      end
      pend_count_q <= pend_count_q + (PEND_PTR_W + 1)'(pend_push) - (PEND_PTR_W + 1)'(pend_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pend_push) begin
      pend_q[pend_tail_q].addr <= base_q + BUF_ADDR_W'(ram_fix_rdata.word);
      pend_q[pend_tail_q].word <= ram_fix_rdata.flip;
    end
    if (pbuf_fix_rvalid) begin
      pend_q[pend_fill_q].word <= pend_q[pend_fill_q].word ^ pbuf_fix_rdata;
    end
  end

  // one held request toward the page buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_write || req_read) begin
      req_valid_q <= 1'b1;
    end else if (pbuf_fix_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_write) begin
      req_q.we <= 1'b1;
      req_q.buf_id <= info_q.job.buf_id;
      req_q.addr <= pend_q[pend_head_q].addr;
      req_q.wdata <= pend_q[pend_head_q].word;
    end else if (req_read) begin
      req_q.we <= 1'b0;
      req_q.buf_id <= info_q.job.buf_id;
      req_q.addr <= base_q + BUF_ADDR_W'(ram_fix_rdata.word);
      req_q.wdata <= '0;
    end
  end

  assign fix_pbuf_valid = req_valid_q;
  assign fix_pbuf_req = req_q;
  assign fix_pbuf_ch = info_q.job.ch;

  assign fix_chien_release = (state_q == FIX_RESULT) && pool_fix_result_ready;

  assign fix_pool_result_valid = (state_q == FIX_RESULT);
  assign fix_pool_result.ch = info_q.job.ch;
  assign fix_pool_result.buf_id = info_q.job.buf_id;
  assign fix_pool_result.slot = info_q.job.slot;
  assign fix_pool_result.fail = info_q.fail;
  assign fix_pool_result.corrected = info_q.corrected;

endmodule
