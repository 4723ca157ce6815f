module pnf_ldpc_soft_load
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC,
  localparam int unsigned DEC_W = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1
) (
  input logic clk,
  input logic rst_n,

  input  logic [NUM_DECODERS-1:0]             dec_load_valid,
  output logic [NUM_DECODERS-1:0]             load_dec_ready,
  input  logic [NUM_DECODERS-1:0][SLOT_W-1:0] dec_load_slot,
  output logic [NUM_DECODERS-1:0]             load_dec_word_valid,
  output logic [WORD_BITS-1:0]                load_dec_word,

  input  logic                   comb_load_busy,
  input  logic                   comb_load_request,
  output logic                   load_busy,
  output logic                   load_store_en,
  output logic [SOFT_ADDR_W-1:0] load_store_addr,
  input  logic [WORD_BITS-1:0]   store_load_rdata
);

  localparam int unsigned WORD_W = 8;

  logic                    started_q;
  logic                    active_q;
  logic [DEC_W-1:0]        dec_q;
  logic [SOFT_ADDR_W-1:0]  addr_q;
  logic [WORD_W-1:0]       left_q;
  logic [DEC_W-1:0]        last_dec_q;
  logic                    open;
  logic                    take;
  logic [DEC_W-1:0]        pick;
  logic                    pick_valid;
  logic                    last_read;

  // store reads in flight, then the registered word
  logic                    read_q;
  logic [DEC_W-1:0]        read_dec_q;
  logic [NUM_DECODERS-1:0] word_valid_q;
  logic [WORD_BITS-1:0]    word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  // round robin from the decoder after the last one served
  always_comb begin
    pick = last_dec_q;
    pick_valid = 1'b0;
    for (int step = 1; step <= int'(NUM_DECODERS); step++) begin
      int candidate;
      candidate = int'(last_dec_q) + step;
      if (candidate >= int'(NUM_DECODERS)) begin
        candidate = candidate - int'(NUM_DECODERS);
      end
      if (!pick_valid && dec_load_valid[candidate]) begin
        pick = DEC_W'(candidate);
        pick_valid = 1'b1;
      end
    end
  end

  // a combine job waiting at the same time goes first
  assign open = started_q && !active_q && !comb_load_busy && !comb_load_request;

  always_comb begin
    load_dec_ready = '0;
    if (open && pick_valid) begin
      load_dec_ready[pick] = 1'b1;
    end
  end

  assign take = open && pick_valid;
  assign last_read = active_q && (left_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      dec_q <= '0;
      addr_q <= '0;
      left_q <= '0;
      last_dec_q <= DEC_W'(NUM_DECODERS - 1);
    end else if (take) begin
      active_q <= 1'b1;
      dec_q <= pick;
      addr_q <= SOFT_ADDR_W'(dec_load_slot[pick]) * SOFT_ADDR_W'(SOFT_WORDS_PER_SLOT);
      left_q <= WORD_W'(SOFT_WORDS_PER_SLOT - 1);
      last_dec_q <= pick;
    end else if (active_q) begin
      addr_q <= addr_q + 1'b1;
      left_q <= left_q - 1'b1;
      if (last_read) begin
        active_q <= 1'b0;
      end
    end
  end

  assign load_busy = active_q;
  assign load_store_en = active_q;
  assign load_store_addr = addr_q;

  // the word is registered on its way to the decoders, two clocks after its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      read_dec_q <= '0;
      word_valid_q <= '0;
    end else begin
      read_q <= active_q;
      if (active_q) begin
        read_dec_q <= dec_q;
      end
      word_valid_q <= '0;
      if (read_q) begin
        word_valid_q[read_dec_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      word_q <= store_load_rdata;
    end
  end

  assign load_dec_word_valid = word_valid_q;
  assign load_dec_word = word_q;

endmodule
