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
  output logic [NUM_CH-1:0] fetch_ready,
  input  pnf_dmover_fetch_t fetch,

  // page buffer reads
  output logic          [NUM_CH-1:0]                pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_rdata,

  // write data
  output logic            hmem_w_valid,
  input  logic            hmem_w_ready,
  output pnf_hmem_wdata_t hmem_w
);

  localparam int unsigned FETCH_DEPTH = 1;
  localparam int unsigned DATA_DEPTH = 12;
  localparam int unsigned RET_DEPTH = 4;
  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned DATA_PTR_W = $clog2(DATA_DEPTH);
  localparam int unsigned RESERVE_W = $clog2(DATA_DEPTH + 1);

  typedef struct packed {
    logic              meta;
    logic [SLOT_W-1:0] slot;
    logic              last;
  } ret_t;

  typedef struct packed {
    logic [WORD_BITS-1:0] data;
    logic                 last;
  } beat_t;

  logic [CH_W-1:0]       fetch_ch;
  logic                  fetch_fire;
  logic [NUM_CH-1:0]     stream_fetch_ready;
  logic                  order_push_ready;
  logic                  order_valid;
  logic [CH_W-1:0]       order_head;
  logic                  order_pop;
  logic [NUM_CH-1:0]     data_valid;
  beat_t [NUM_CH-1:0]    data_head;
  logic [NUM_CH-1:0]     data_pop;
  logic                  w_fire;

  // per channel, for the bound checker
  logic [NUM_CH-1:0]     data_push;
  // only the bound checker reads these two
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CH-1:0]     data_room;
  logic [NUM_CH-1:0]     ret_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_ch = fetch.buf_index[BUF_W-1:1];
  assign fetch_fire = fetch_valid && fetch_ready[fetch_ch];

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      fetch_ready[ch] = stream_fetch_ready[ch] && order_push_ready;
    end
  end

  // channel of every burst in address order
  pnf_dmover_fifo #(
    .WIDTH(CH_W),
    .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(fetch_fire),
    .push_ready(order_push_ready),
    .push_data (fetch_ch),
    .pop_valid (order_valid),
    .pop_ready (order_pop),
    .pop_data  (order_head)
  );

  // one read stream per channel
  // Each channel reads ahead into its own data fifo, so a page buffer port
  // that is busy on one channel never holds up the reads of another.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_stream
    logic                 head_valid;
    logic                 head_pop;
    pnf_dmover_fetch_t    head;
    logic [AXI_LEN_W-1:0] beat_q;
    logic                 head_last;
    logic [RESERVE_W-1:0] reserved_q;
    logic                 issue_valid;
    logic                 issue_fire;
    logic                 reserve_take;
    logic                 ret_push_ready;
    ret_t                 ret_head;
    logic [DATA_PTR_W-1:0] wr_ptr_q;
    logic [DATA_PTR_W-1:0] rd_ptr_q;
    logic [RESERVE_W-1:0] count_q;
    beat_t                mem_q [DATA_DEPTH];

    pnf_dmover_fifo #(
      .WIDTH($bits(pnf_dmover_fetch_t)),
      .DEPTH(FETCH_DEPTH)
    ) u_fetch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_fire && (fetch_ch == CH_W'(ch))),
      .push_ready(stream_fetch_ready[ch]),
      .push_data (fetch),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head)
    );

    // page buffer read issue
    // Every read holds a place in the data fifo from issue on, so data
    // returning from the page buffer never waits. A metadata beat takes one
    // place for its sixteen reads.
    assign head_last = head.meta ? (beat_q == AXI_LEN_W'(SLOTS_PER_PAGE - 1)) : (beat_q == head.len);
    assign issue_valid = head_valid && ret_push_ready
                         && ((reserved_q != RESERVE_W'(DATA_DEPTH)) || (head.meta && (beat_q != '0)));
    assign reserve_take = issue_fire && (!head.meta || (beat_q == '0));
    assign issue_fire = issue_valid && pbuf_ready[ch];
    assign head_pop = issue_fire && head_last;

    always_comb begin
      pbuf_valid[ch] = issue_valid;
      pbuf_req[ch].we = 1'b0;
      pbuf_req[ch].buf_id = head.buf_index[0];
      pbuf_req[ch].wdata = '0;
      if (head.meta) begin
        pbuf_req[ch].addr = pbuf_word(beat_q[SLOT_W-1:0], BUF_ADDR_W'(META_WORD));
      end else begin
        pbuf_req[ch].addr = head.start + BUF_ADDR_W'(beat_q);
      end
    end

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
        reserved_q <= reserved_q + RESERVE_W'(reserve_take) - RESERVE_W'(data_pop[ch]);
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
      .pop_valid (ret_valid[ch]),
      .pop_ready (pbuf_rvalid[ch]),
      .pop_data  (ret_head)
    );

    // data fifo
    // The sixteen metadata returns fill lanes 0 and 1 of each slot into the
    // tail entry in place, and the last of them commits it.
    assign data_push[ch] = pbuf_rvalid[ch] && (!ret_head.meta || ret_head.last);
    assign data_room[ch] = (count_q != RESERVE_W'(DATA_DEPTH));
    assign data_valid[ch] = (count_q != '0);
    assign data_head[ch] = mem_q[rd_ptr_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        count_q <= '0;
      end else begin
        if (data_push[ch]) begin
          wr_ptr_q <= (wr_ptr_q == DATA_PTR_W'(DATA_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        if (data_pop[ch]) begin
          rd_ptr_q <= (rd_ptr_q == DATA_PTR_W'(DATA_DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
        end
        count_q <= count_q + RESERVE_W'(data_push[ch]) - RESERVE_W'(data_pop[ch]);
      end
    end

    // storage holds no control state
    always_ff @(posedge clk) begin
      if (pbuf_rvalid[ch]) begin
        if (ret_head.meta) begin
          mem_q[wr_ptr_q].data[16*ret_head.slot +: 16] <= pbuf_rdata[ch][15:0];
        end else begin
          mem_q[wr_ptr_q].data <= pbuf_rdata[ch];
        end
        mem_q[wr_ptr_q].last <= ret_head.last;
      end
    end
  end

  // write data in address order
  assign hmem_w_valid = order_valid && data_valid[order_head];
  assign hmem_w = '{
    data: data_head[order_head].data,
    strb: '1,
    last: data_head[order_head].last
  };
  assign w_fire = hmem_w_valid && hmem_w_ready;
  assign order_pop = w_fire && hmem_w.last;

  always_comb begin
    data_pop = '0;
    data_pop[order_head] = w_fire;
  end

endmodule
