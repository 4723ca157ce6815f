module pnf_dmover_wr
  import pnf_pkg::*;
  import pnf_dmover_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input logic clk,
  input logic rst_n,

  // bursts in write address order
  input  logic              fetch_valid,
  output logic              fetch_ready,
  input  pnf_dmover_fetch_t fetch,

  // page buffer reads
  output logic          [NUM_CH-1:0]                pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_ready,
  output pnf_pbuf_req_t                             pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_rdata,

  // write data
  output logic            hmem_w_valid,
  input  logic            hmem_w_ready,
  output pnf_hmem_wdata_t hmem_w
);

  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned WFIFO_DEPTH = 8;
  localparam int unsigned RET_DEPTH = 4;
  localparam int unsigned RESERVE_W = $clog2(WFIFO_DEPTH + 1);

  typedef struct packed {
    logic              meta;
    logic [SLOT_W-1:0] slot;
    logic              last;
  } ret_t;

  logic              head_valid;
  logic              head_pop;
  pnf_dmover_fetch_t head;
  logic [CH_W-1:0]   head_ch;
  logic [AXI_LEN_W-1:0] beat_q;
  logic              head_last;
  logic [RESERVE_W-1:0] reserved_q;
  logic              issue_valid;
  logic              issue_fire;
  logic              reserve_take;
  logic              ret_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // returns arrive a fixed two clocks after issue, so these are only checked
  logic              ret_valid;
  logic              wfifo_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  ret_t              ret_head;
  logic              rdata_valid;
  logic [WORD_BITS-1:0] rdata;
  logic [WORD_BITS-1:0] gather_q;
  logic [WORD_BITS-1:0] gather_next;
  logic              wfifo_push;
  pnf_hmem_wdata_t   wfifo_data;
  logic              w_fire;

  pnf_dmover_fifo #(
    .WIDTH($bits(pnf_dmover_fetch_t)),
    .DEPTH(FETCH_DEPTH)
  ) u_fetch_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(fetch_valid),
    .push_ready(fetch_ready),
    .push_data (fetch),
    .pop_valid (head_valid),
    .pop_ready (head_pop),
    .pop_data  (head)
  );

  // page buffer read issue
  // Every read holds a place in the write data fifo from issue on, so data
  // returning from the page buffer never waits. A metadata beat takes one
  // place for its sixteen reads.
  assign head_ch = head.buf_index[BUF_W-1:1];
  assign head_last = head.meta ? (beat_q == AXI_LEN_W'(SLOTS_PER_PAGE - 1)) : (beat_q == head.len);
  assign issue_valid = head_valid && ret_push_ready
                       && ((reserved_q != RESERVE_W'(WFIFO_DEPTH)) || (head.meta && (beat_q != '0)));
  assign reserve_take = issue_fire && (!head.meta || (beat_q == '0));

  always_comb begin
    pbuf_valid = '0;
    pbuf_valid[head_ch] = issue_valid;
    pbuf_req.we = 1'b0;
    pbuf_req.buf_id = head.buf_index[0];
    pbuf_req.wdata = '0;
    if (head.meta) begin
      pbuf_req.addr = pbuf_word(beat_q[SLOT_W-1:0], BUF_ADDR_W'(META_WORD));
    end else begin
      pbuf_req.addr = head.start + BUF_ADDR_W'(beat_q);
    end
  end

  assign issue_fire = issue_valid && pbuf_ready[head_ch];
  assign head_pop = issue_fire && head_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (issue_fire) begin
      beat_q <= head_last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + RESERVE_W'(reserve_take) - RESERVE_W'(w_fire);
    end
  end

  // returns in issue order
  pnf_dmover_fifo #(
    .WIDTH($bits(ret_t)),
    .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(issue_fire),
    .push_ready(ret_push_ready),
    .push_data (ret_t'{meta: head.meta, slot: beat_q[SLOT_W-1:0], last: head_last}),
    .pop_valid (ret_valid),
    .pop_ready (rdata_valid),
    .pop_data  (ret_head)
  );

  always_comb begin
    rdata_valid = 1'b0;
    rdata = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (pbuf_rvalid[ch]) begin
        rdata_valid = 1'b1;
        rdata = pbuf_rdata[ch];
      end
    end
  end

  // metadata gather, lanes 0 and 1 of word 32 of each slot
  always_comb begin
    gather_next = gather_q;
    gather_next[16*ret_head.slot +: 16] = rdata[15:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_q <= '0;
    end else if (rdata_valid && ret_head.meta) begin
      gather_q <= gather_next;
    end
  end

  assign wfifo_push = rdata_valid && (!ret_head.meta || ret_head.last);
  assign wfifo_data = '{
    data: ret_head.meta ? gather_next : rdata,
    strb: '1,
    last: ret_head.last
  };

  pnf_dmover_fifo #(
    .WIDTH($bits(pnf_hmem_wdata_t)),
    .DEPTH(WFIFO_DEPTH)
  ) u_wfifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(wfifo_push),
    .push_ready(wfifo_push_ready),
    .push_data (wfifo_data),
    .pop_valid (hmem_w_valid),
    .pop_ready (hmem_w_ready),
    .pop_data  (hmem_w)
  );

  assign w_fire = hmem_w_valid && hmem_w_ready;

endmodule
