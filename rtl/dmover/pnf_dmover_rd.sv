module pnf_dmover_rd
  import pnf_pkg::*;
  import pnf_dmover_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH,
  localparam int unsigned NUM_IDS = 1 << HMEM_ID_W,
  localparam int unsigned RAM_ADDR_W = $clog2(NUM_BUFS * SG_BEATS)
) (
  input logic clk,
  input logic rst_n,

  // burst state written when the read address is granted
  input  logic                 alloc_valid,
  input  logic [HMEM_ID_W-1:0] alloc_id,
  input  pnf_dmover_rd_tag_t   alloc_tag,
  output logic [NUM_IDS-1:0]   id_busy,

  // read data
  input  logic            hmem_r_valid,
  output logic            hmem_r_ready,
  input  pnf_hmem_rdata_t hmem_r,

  // page buffer writes
  output logic          [NUM_CH-1:0] pbuf_valid,
  input  logic          [NUM_CH-1:0] pbuf_ready,
  output pnf_pbuf_req_t              pbuf_req,

  // scatter-gather ram writes
  output logic                  ram_we,
  output logic [RAM_ADDR_W-1:0] ram_waddr,
  output logic [WORD_BITS-1:0]  ram_wdata,

  // buffer events, one clock after the beat is handled
  output logic                  evt_valid,
  output logic [BUF_W-1:0]      evt_buf,
  output logic                  evt_word,
  output logic [SLOT_W-1:0]     evt_slot,
  output logic                  evt_burst_done,
  output logic                  evt_error,
  output logic                  evt_list,
  output pnf_dmover_list_beat_t evt_list_info
);

  localparam int unsigned RFIFO_DEPTH = 2;
  localparam logic [31:0] MAX_ENTRY_BYTES = 32'(PAGE_DATA_BYTES);

  pnf_dmover_rd_tag_t [NUM_IDS-1:0] tag_q;
  logic [NUM_IDS-1:0]                busy_q;

  logic               head_valid;
  logic               head_pop;
  pnf_hmem_rdata_t    head;
  pnf_dmover_rd_tag_t head_tag;
  logic [CH_W-1:0]    head_ch;
  logic [SLOT_W-1:0]  meta_slot_q;
  logic               head_is_write;
  logic               write_fire;
  logic               beat_done;
  logic [SLOT_W-1:0]  word_slot;
  logic               head_error;
  logic [4:0]         entry_lo_addr;
  logic [31:0]        entry_lo_length;
  logic [4:0]         entry_hi_addr;
  logic [31:0]        entry_hi_length;

  pnf_dmover_fifo #(
    .WIDTH($bits(pnf_hmem_rdata_t)),
    .DEPTH(RFIFO_DEPTH)
  ) u_rfifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(hmem_r_valid),
    .push_ready(hmem_r_ready),
    .push_data (hmem_r),
    .pop_valid (head_valid),
    .pop_ready (head_pop),
    .pop_data  (head)
  );

  assign head_tag = tag_q[head.id];
  assign head_ch = head_tag.buf_index[BUF_W-1:1];
  assign head_is_write = head_valid && (head_tag.kind != RD_LIST);
  assign head_error = head.resp[1];

  // page buffer write
  // A metadata beat is spread over word 32 of every slot, lanes 0 and 1, so
  // it takes sixteen writes.
  always_comb begin
    pbuf_valid = '0;
    pbuf_valid[head_ch] = head_is_write;
    pbuf_req.we = 1'b1;
    pbuf_req.buf_id = head_tag.buf_index[0];
    if (head_tag.kind == RD_META) begin
      pbuf_req.addr = pbuf_word(meta_slot_q, BUF_ADDR_W'(META_WORD));
      pbuf_req.wdata = {{(WORD_BITS - 16) {1'b0}}, head.data[16*meta_slot_q +: 16]};
      word_slot = meta_slot_q;
    end else begin
      pbuf_req.addr = pbuf_word(head_tag.pos[POS_W-2 -: SLOT_W], BUF_ADDR_W'(head_tag.pos[4:0]));
      pbuf_req.wdata = head.data;
      word_slot = head_tag.pos[POS_W-2 -: SLOT_W];
    end
  end

  assign write_fire = head_is_write && pbuf_ready[head_ch];
  assign beat_done = (head_valid && (head_tag.kind == RD_LIST))
                     || (write_fire && ((head_tag.kind == RD_DATA) || (meta_slot_q == '1)));
  assign head_pop = beat_done;

  // list entries go to the ram as they arrive
  assign entry_lo_addr = head.data[4:0];
  assign entry_lo_length = head.data[95:64];
  assign entry_hi_addr = head.data[132:128];
  assign entry_hi_length = head.data[223:192];
  assign ram_we = head_valid && (head_tag.kind == RD_LIST)
                  && (head_tag.pos < POS_W'(SG_BEATS));
  assign ram_waddr = RAM_ADDR_W'({head_tag.buf_index, head_tag.pos[SG_BEAT_W-1:0]});
  assign ram_wdata = head.data;

  function automatic logic entry_bad(input logic [4:0] addr_low, input logic [31:0] length);
    return (addr_low != '0) || (length[4:0] != '0) || (length == '0) || (length > MAX_ENTRY_BYTES);
  endfunction

  // burst table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      tag_q <= '0;
      meta_slot_q <= '0;
    end else begin
      if (write_fire && (head_tag.kind == RD_META)) begin
        meta_slot_q <= meta_slot_q + 1'b1;
      end
      if (beat_done) begin
        tag_q[head.id].pos <= head_tag.pos + 1'b1;
        if (head.last) begin
          busy_q[head.id] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        busy_q[alloc_id] <= 1'b1;
        tag_q[alloc_id] <= alloc_tag;
      end
    end
  end

  assign id_busy = busy_q;

  // buffer events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_buf <= '0;
      evt_word <= 1'b0;
      evt_slot <= '0;
      evt_burst_done <= 1'b0;
      evt_error <= 1'b0;
      evt_list <= 1'b0;
      evt_list_info <= '0;
    end else begin
      evt_valid <= write_fire || beat_done;
      evt_buf <= head_tag.buf_index;
      evt_word <= write_fire;
      evt_slot <= word_slot;
      evt_burst_done <= beat_done && head.last;
      evt_error <= (write_fire || beat_done) && head_error;
      evt_list <= head_valid && (head_tag.kind == RD_LIST);
      evt_list_info <= '{
        index: head_tag.pos[SG_BEAT_W-1:0],
        bad_lo: entry_bad(entry_lo_addr, entry_lo_length) || (head_tag.pos >= POS_W'(SG_BEATS)),
        words_lo: entry_lo_length[5 +: POS_W],
        bad_hi: entry_bad(entry_hi_addr, entry_hi_length) || (head_tag.pos >= POS_W'(SG_BEATS)),
        words_hi: entry_hi_length[5 +: POS_W]
      };
    end
  end

endmodule
