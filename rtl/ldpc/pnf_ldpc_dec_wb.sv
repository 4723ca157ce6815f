module pnf_ldpc_dec_wb
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic                   ctl_wb_start,
  input  logic [CH_W-1:0]        ctl_wb_ch,
  input  logic                   ctl_wb_buf,
  input  logic [SLOT_W-1:0]      ctl_wb_slot,
  input  pnf_ldpc_kind_e         ctl_wb_kind,
  input  logic                   ctl_wb_soft,
  input  logic                   ctl_wb_par,
  input  logic                   ctl_wb_fail,
  input  logic [LDPC_ITER_W-1:0] ctl_wb_iterations,
  output logic                   wb_ctl_busy,
  output logic                   wb_ctl_release,

  output logic                  wb_store_re,
  output logic                  wb_store_par,
  output logic [LDPC_COL_W-1:0] wb_store_col,
  input  pnf_ldpc_llr_col_t     store_wb_llr,
  input  pnf_ldpc_bit_col_t     store_wb_hard,

  output logic            wb_port_valid,
  input  logic            port_wb_ready,
  input  logic            port_wb_pending,
  output logic [CH_W-1:0] wb_port_ch,
  output pnf_pbuf_req_t   wb_port_req,

  output logic             dec_pool_result_valid,
  input  logic             pool_dec_result_ready,
  output pnf_ldpc_result_t dec_pool_result
);

  // words are built from columns in units of 16 bits, the largest common divisor of 144 and 256
  localparam int unsigned UNIT = 16;
  localparam int unsigned COL_UNITS = LDPC_Z / UNIT;
  localparam int unsigned WORD_UNITS = WORD_BITS / UNIT;
  localparam int unsigned HOLD_UNITS = 2 * WORD_UNITS;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned PCOUNT_W = 8;

  logic                  active_q;
  logic [CH_W-1:0]       ch_q;
  logic                  buf_q;
  logic [SLOT_W-1:0]     slot_q;
  logic                  par_q;
  logic                  soft_q;
  logic                  soft_fail_q;
  logic [LDPC_COL_W-1:0] col_q;
  logic                  arrive_q;
  logic [LDPC_COL_W-1:0] arrive_col_q;
  logic [WORD_W-1:0]     word_q;
  logic [COUNT_W-1:0]    count_q;
  logic [COUNT_W-1:0]    kept;
  logic [COUNT_W-1:0]    count_next;
  logic                  pop;
  logic                  issue;
  logic                  finish;

  logic [HOLD_UNITS-1:0][UNIT-1:0] hard_q;
  logic [HOLD_UNITS-1:0][UNIT-1:0] raw_q;
  logic [HOLD_UNITS-1:0][UNIT-1:0] hard_next;
  logic [HOLD_UNITS-1:0][UNIT-1:0] raw_next;
  pnf_ldpc_bit_col_t               arrive_raw;
  pnf_ldpc_bit_col_t               arrive_flip;

  logic                  out_valid_q;
  pnf_pbuf_req_t         out_req_q;
  logic [WORD_BITS-1:0]  word_hard;
  logic [WORD_BITS-1:0]  word_raw;

  logic                  pcount_valid_q;
  logic [PCOUNT_W-1:0]   pcount_q;
  logic [LDPC_CORR_W-1:0] corrected_q;

  logic             result_valid_q;
  pnf_ldpc_result_t result_q;

  function automatic logic [WORD_BITS-1:0] word_order(logic [WORD_BITS-1:0] stream);
    logic [WORD_BITS-1:0] word;
    for (int bit_index = 0; bit_index < int'(WORD_BITS); bit_index++) begin
      word[(bit_index/8)*8+7-(bit_index%8)] = stream[bit_index];
    end
    return word;
  endfunction

  assign wb_ctl_busy = active_q || result_valid_q;
  assign wb_ctl_release = result_valid_q && pool_dec_result_ready;

  // column reads, paced so that the arriving column always fits
  assign pop = active_q && (count_q >= COUNT_W'(WORD_UNITS)) && (word_q < WORD_W'(LDPC_WB_WORDS))
               && (!out_valid_q || port_wb_ready);
  assign kept = pop ? count_q - COUNT_W'(WORD_UNITS) : count_q;
  assign count_next = kept + (arrive_q ? COUNT_W'(COL_UNITS) : '0);
  assign issue = active_q && (col_q < LDPC_COL_W'(LDPC_WB_COLS))
                 && (count_next <= COUNT_W'(HOLD_UNITS - COL_UNITS));

  assign wb_store_re = issue;
  assign wb_store_par = par_q;
  assign wb_store_col = col_q;

  always_comb begin
    for (int k = 0; k < LDPC_Z; k++) begin
      arrive_raw[k] = store_wb_llr[k][LDPC_LLR_W-1];
      arrive_flip[k] = store_wb_hard[k] ^ (arrive_raw[k] && (store_wb_llr[k][LDPC_MAG_W-1:0] != '0));
    end
  end

  always_comb begin
    hard_next = pop ? (hard_q >> WORD_BITS) : hard_q;
    raw_next = pop ? (raw_q >> WORD_BITS) : raw_q;
    if (arrive_q) begin
      for (int unit = 0; unit < int'(HOLD_UNITS - COL_UNITS + 1); unit++) begin
        if (kept == COUNT_W'(unit)) begin
          for (int j = 0; j < int'(COL_UNITS); j++) begin
            hard_next[unit+j] = store_wb_hard[j*UNIT+:UNIT];
            raw_next[unit+j] = arrive_raw[j*UNIT+:UNIT];
          end
        end
      end
    end
  end

  assign word_hard = word_order(hard_q[WORD_UNITS-1:0]);
  assign word_raw = word_order(raw_q[WORD_UNITS-1:0]);
  // the result waits until the last correction has left the port
  assign finish = active_q && (word_q == WORD_W'(LDPC_WB_WORDS)) && !out_valid_q && !port_wb_pending
                  && !pcount_valid_q && !arrive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      col_q <= '0;
      arrive_q <= 1'b0;
      word_q <= '0;
      count_q <= '0;
      out_valid_q <= 1'b0;
      pcount_valid_q <= 1'b0;
      corrected_q <= '0;
      result_valid_q <= 1'b0;
      soft_q <= 1'b0;
      soft_fail_q <= 1'b0;
    end else begin
      arrive_q <= issue;
      pcount_valid_q <= arrive_q && (arrive_col_q < LDPC_COL_W'(LDPC_MSG_COLS));
      if (pcount_valid_q) begin
        corrected_q <= corrected_q + LDPC_CORR_W'(pcount_q);
      end
      if (issue) begin
        col_q <= col_q + 1'b1;
      end
      count_q <= count_next;
      // A soft job writes every word, because the page buffer holds its last strobe by now. On
      // failure the words carry the input signs, which are the center read.
      if (pop) begin
        word_q <= word_q + 1'b1;
        out_valid_q <= soft_q || (word_hard != word_raw);
      end else if (port_wb_ready) begin
        out_valid_q <= 1'b0;
      end
      if (ctl_wb_start) begin
        active_q <= !ctl_wb_fail || ctl_wb_soft;
        col_q <= '0;
        word_q <= '0;
        count_q <= '0;
        corrected_q <= '0;
        result_valid_q <= ctl_wb_fail && !ctl_wb_soft;
        soft_q <= ctl_wb_soft;
        soft_fail_q <= ctl_wb_soft && ctl_wb_fail;
      end else if (finish) begin
        active_q <= 1'b0;
        result_valid_q <= 1'b1;
      end else if (wb_ctl_release) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_wb_start) begin
      ch_q <= ctl_wb_ch;
      buf_q <= ctl_wb_buf;
      slot_q <= ctl_wb_slot;
      par_q <= ctl_wb_par;
      result_q.ch <= ctl_wb_ch;
      result_q.buf_id <= ctl_wb_buf;
      result_q.slot <= ctl_wb_slot;
      result_q.kind <= ctl_wb_kind;
      result_q.fail <= ctl_wb_fail;
      result_q.iterations <= ctl_wb_iterations;
      result_q.corrected <= '0;
    end else if (finish) begin
      result_q.corrected <= soft_fail_q ? '0 : corrected_q;
    end
    if (issue) begin
      arrive_col_q <= col_q;
    end
    if (arrive_q) begin
      hard_q <= hard_next;
      raw_q <= raw_next;
      pcount_q <= PCOUNT_W'($countones(arrive_flip));
    end else if (pop) begin
      hard_q <= hard_next;
      raw_q <= raw_next;
    end
    if (pop) begin
      out_req_q.we <= 1'b1;
      out_req_q.buf_id <= buf_q;
      out_req_q.addr <= BUF_ADDR_W'(slot_q) * BUF_ADDR_W'(WORDS_PER_SLOT) + BUF_ADDR_W'(word_q);
      out_req_q.wdata <= soft_fail_q ? word_raw : word_hard;
    end
  end

  assign wb_port_valid = out_valid_q;
  assign wb_port_ch = ch_q;
  assign wb_port_req = out_req_q;

  assign dec_pool_result_valid = result_valid_q;
  assign dec_pool_result = result_q;

endmodule
