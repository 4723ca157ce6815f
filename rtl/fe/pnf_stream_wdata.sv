module pnf_stream_wdata
  import pnf_pkg::*;
  import pnf_dmover_pkg::*;
#(
  parameter int unsigned MAX_PAGES = STREAM_NUM_CH * BUFS_PER_CH
) (
  input logic clk,
  input logic rst_n,

  // write-data stream
  input  logic                 s_wdata_tvalid,
  output logic                 s_wdata_tready,
  input  logic [WORD_BITS-1:0] s_wdata_tdata,

  // host reads of the data mover
  input  logic            dmover_hmem_ar_valid,
  output logic            hmem_dmover_ar_ready,
  input  pnf_hmem_req_t   dmover_hmem_ar,
  output logic            hmem_dmover_r_valid,
  input  logic            dmover_hmem_r_ready,
  output pnf_hmem_rdata_t hmem_dmover_r,

  // data requests
  output logic             wdata_cmpl_req_valid,
  input  logic             cmpl_wdata_req_ready,
  output logic [TAG_W-1:0] wdata_cmpl_req_tag,
  output logic [CID_W-1:0] wdata_cmpl_req_cid
);

  localparam int unsigned NUM_IDS = 1 << HMEM_ID_W;
  localparam int unsigned PAGE_BEATS = PAGE_WORDS + 1;
  localparam int unsigned CREDIT_W = $clog2(MAX_PAGES * PAGE_BEATS + 1);
  localparam int unsigned BEAT_POS_W = STREAM_WORD_W + 1;
  localparam int unsigned INGRESS_DEPTH = 2;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [CID_W-1:0]     cid;
    logic [HMEM_ID_W-1:0] meta_id;
  } request_t;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [HMEM_ID_W-1:0] meta_id;
  } page_t;

  // read bursts of the data mover, by id
  logic [NUM_IDS-1:0]                    burst_open_q;
  logic [NUM_IDS-1:0][TAG_W-1:0]         burst_tag_q;
  logic [NUM_IDS-1:0][STREAM_WORD_W-1:0] burst_start_q;
  logic [NUM_IDS-1:0][AXI_LEN_W-1:0]     burst_len_q;

  logic                 ar_fire;
  logic                 ar_meta;
  logic [TAG_W-1:0]     ar_tag;
  logic                 request_push_ready;
  logic                 request_valid;
  request_t             request_head;
  logic                 request_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  // a page is queued only for a program with a buffer, so the fifo never fills
  logic                 page_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 page_valid;
  page_t                page_head;
  logic                 page_done;

  // write-data credit and ingress
  logic [CREDIT_W-1:0]  credit_q;
  logic                 wdata_fire;
  logic                 ingress_push_ready;
  logic                 ingress_valid;
  logic [WORD_BITS-1:0] ingress_data;
  logic                 ingress_pop;

  // burst being served
  logic [BEAT_POS_W-1:0] pos_q;
  logic                  serve_valid_q;
  logic                  serve_meta_q;
  logic [HMEM_ID_W-1:0]  serve_id_q;
  logic [AXI_LEN_W-1:0]  serve_left_q;
  logic                  serve_last;
  logic [BEAT_POS_W-1:0] next_pos;
  logic                  serve_free;
  logic [NUM_IDS-1:0]    match;
  logic                  match_found;
  logic [HMEM_ID_W-1:0]  match_id;
  logic                  start_data;
  logic                  start_meta;
  logic                  r_fire;
  logic                  r_last;

  // read addresses
  // Every read is taken at once, because a burst of a later page may arrive
  // before the bursts of the page at the head of the stream.
  assign hmem_dmover_ar_ready = request_push_ready;
  assign ar_fire = dmover_hmem_ar_valid && hmem_dmover_ar_ready;
  assign ar_meta = dmover_hmem_ar.addr[STREAM_META_BIT];
  assign ar_tag = dmover_hmem_ar.addr[STREAM_TAG_LSB+:TAG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= '0;
      burst_tag_q <= '0;
      burst_start_q <= '0;
      burst_len_q <= '0;
    end else begin
      if (r_fire && r_last && !serve_meta_q) begin
        burst_open_q[serve_id_q] <= 1'b0;
      end
      if (ar_fire && !ar_meta) begin
        burst_open_q[dmover_hmem_ar.id] <= 1'b1;
        burst_tag_q[dmover_hmem_ar.id] <= ar_tag;
        burst_start_q[dmover_hmem_ar.id] <= dmover_hmem_ar.addr[STREAM_WORD_LSB+:STREAM_WORD_W];
        burst_len_q[dmover_hmem_ar.id] <= dmover_hmem_ar.len;
      end
    end
  end

  // data requests
  // The metadata read is the first read of every program, so it marks the
  // reserved buffer. Its burst is answered last, with the metadata beat.
  pnf_dmover_fifo #(
    .WIDTH($bits(request_t)),
    .DEPTH(MAX_PAGES)
  ) u_request_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(ar_fire && ar_meta),
    .push_ready(request_push_ready),
    .push_data (request_t'{
      tag: ar_tag,
      cid: dmover_hmem_ar.addr[STREAM_CID_LSB+:CID_W],
      meta_id: dmover_hmem_ar.id
    }),
    .pop_valid (request_valid),
    .pop_ready (cmpl_wdata_req_ready),
    .pop_data  (request_head)
  );

  assign wdata_cmpl_req_valid = request_valid;
  assign wdata_cmpl_req_tag = request_head.tag;
  assign wdata_cmpl_req_cid = request_head.cid;
  assign request_taken = request_valid && cmpl_wdata_req_ready;

  // pages in request order
  pnf_dmover_fifo #(
    .WIDTH($bits(page_t)),
    .DEPTH(MAX_PAGES)
  ) u_page_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(request_taken),
    .push_ready(page_push_ready),
    .push_data (page_t'{tag: request_head.tag, meta_id: request_head.meta_id}),
    .pop_valid (page_valid),
    .pop_ready (page_done),
    .pop_data  (page_head)
  );

  // write-data credit
  assign s_wdata_tready = (credit_q != '0) && ingress_push_ready;
  assign wdata_fire = s_wdata_tvalid && s_wdata_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + (request_taken ? CREDIT_W'(PAGE_BEATS) : '0) - CREDIT_W'(wdata_fire);
    end
  end

  pnf_dmover_fifo #(
    .WIDTH(WORD_BITS),
    .DEPTH(INGRESS_DEPTH)
  ) u_ingress_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(s_wdata_tvalid && (credit_q != '0)),
    .push_ready(ingress_push_ready),
    .push_data (s_wdata_tdata),
    .pop_valid (ingress_valid),
    .pop_ready (ingress_pop),
    .pop_data  (ingress_data)
  );

  // next burst of the head page
  // On the last beat of a data burst the match looks one beat ahead, so the
  // next burst starts in the clock that beat is taken.
  assign serve_last = serve_valid_q && !serve_meta_q && (serve_left_q == '0);
  assign next_pos = serve_last ? pos_q + 1'b1 : pos_q;
  assign serve_free = !serve_valid_q || (serve_last && r_fire);

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      match[i] = burst_open_q[i] && (burst_tag_q[i] == page_head.tag)
                 && (burst_start_q[i] == next_pos[STREAM_WORD_W-1:0]);
    end
    match_found = |match;
    match_id = '0;
    for (int i = NUM_IDS - 1; i >= 0; i--) begin
      if (match[i]) begin
        match_id = HMEM_ID_W'(i);
      end
    end
  end

  assign start_data = page_valid && serve_free && !next_pos[BEAT_POS_W-1] && match_found;
  assign start_meta = page_valid && serve_free && next_pos[BEAT_POS_W-1];

  // read data
  assign hmem_dmover_r_valid = serve_valid_q && ingress_valid;
  assign r_last = (serve_left_q == '0);
  assign hmem_dmover_r = '{data: ingress_data, last: r_last, resp: 2'b00, id: serve_id_q};
  assign r_fire = hmem_dmover_r_valid && dmover_hmem_r_ready;
  assign ingress_pop = r_fire;
  assign page_done = r_fire && serve_meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
      serve_valid_q <= 1'b0;
      serve_meta_q <= 1'b0;
      serve_id_q <= '0;
      serve_left_q <= '0;
    end else begin
      if (start_data) begin
        serve_valid_q <= 1'b1;
        serve_meta_q <= 1'b0;
        serve_id_q <= match_id;
        serve_left_q <= burst_len_q[match_id];
      end else if (start_meta) begin
        serve_valid_q <= 1'b1;
        serve_meta_q <= 1'b1;
        serve_id_q <= page_head.meta_id;
        serve_left_q <= '0;
      end else if (r_fire) begin
        serve_left_q <= serve_left_q - 1'b1;
        if (r_last) begin
          serve_valid_q <= 1'b0;
        end
      end

      if (page_done) begin
        pos_q <= '0;
      end else if (r_fire) begin
        pos_q <= pos_q + 1'b1;
      end
    end
  end

endmodule
