module pnf_bch_enc_mul
  import pnf_bch_enc_tables_pkg::*;
#(
  parameter int unsigned STAGE = 0,
  parameter int unsigned INDEX_W = 5,
  localparam int unsigned DEG = ENC_STAGE_DEG[STAGE]
) (
  input  logic clk,
  input  logic rst_n,

  input  logic                     mul_clear,
  input  logic                     prev_mul_valid,
  input  logic                     prev_mul_last,
  input  logic [INDEX_W-1:0]       prev_mul_index,
  input  logic [ENC_WORD_BITS-1:0] prev_mul_chunk,
  input  logic [DEG-1:0]           stage_mul_remainder,
  output logic                     mul_next_valid,
  output logic                     mul_next_last,
  output logic [INDEX_W-1:0]       mul_next_index,
  output logic [ENC_WORD_BITS-1:0] mul_next_chunk
);

  localparam int unsigned HISTORY_BITS = ENC_WINDOW_BITS - ENC_WORD_BITS;

  logic [HISTORY_BITS-1:0]    history_q;
  logic [ENC_WINDOW_BITS-1:0] window;
  logic [ENC_WORD_BITS-1:0]   remainder_chunk;
  logic [ENC_WORD_BITS-1:0]   product;

  assign window = {prev_mul_chunk, history_q};

  // remainder chunk, least significant first
  always_comb begin
    remainder_chunk = '0;
    if (prev_mul_index == INDEX_W'(0)) begin
      remainder_chunk = stage_mul_remainder[ENC_WORD_BITS-1:0];
    end else if (prev_mul_index == INDEX_W'(1)) begin
      remainder_chunk[DEG-ENC_WORD_BITS-1:0] = stage_mul_remainder[DEG-1:ENC_WORD_BITS];
    end
  end

  // chunk of the product with the stage polynomial
  always_comb begin
    for (int bit_index = 0; bit_index < ENC_WORD_BITS; bit_index++) begin
      product[bit_index] = ^(window & ENC_PRODUCT[STAGE][bit_index]);
    end
  end

  always_ff @(posedge clk) begin
    if (mul_clear) begin
      history_q <= '0;
    end else if (prev_mul_valid) begin
      history_q <= window[ENC_WINDOW_BITS-1:ENC_WORD_BITS];
    end
  end

  always_ff @(posedge clk) begin
    if (prev_mul_valid) begin
      mul_next_chunk <= product ^ remainder_chunk;
      mul_next_index <= prev_mul_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_next_valid <= 1'b0;
      mul_next_last <= 1'b0;
    end else begin
      mul_next_valid <= prev_mul_valid;
      mul_next_last <= prev_mul_valid & prev_mul_last;
    end
  end

endmodule
