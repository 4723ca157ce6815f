package pnf_bch_gf_pkg;

  import pnf_pkg::*;

  // x^14 + x^7 + x^5 + x^3 + 1, the primitive polynomial of GF(2^14)
  localparam logic [GF_M:0] GF_POLY = 15'h40a9;

  localparam int unsigned T_FULL_PARITY_BITS = 1001;
  localparam int unsigned CODE_BITS_W = 14;

  localparam int unsigned BCH_CHUNK_BITS = 64;
  localparam int unsigned BCH_CHUNKS = WORDS_PER_SLOT * WORD_BITS / BCH_CHUNK_BITS;
  localparam int unsigned BCH_CHUNK_W = 8;
  localparam int unsigned BCH_LOCATOR_LEN = T_MAX + 1;
  localparam int unsigned BCH_LEN_W = 8;

  typedef logic [GF_M-1:0] gf_t;

  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    gf_t product;
    product = '0;
    for (int i = GF_M - 1; i >= 0; i--) begin
      product = {product[GF_M-2:0], 1'b0} ^ (product[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
      if (b[i]) begin
        product = product ^ a;
      end
    end
    return product;
  endfunction

  // the conjugates of alpha^129 number seven, so t = 72 has 1001 parity bits
  function automatic logic [CODE_BITS_W-1:0] bch_parity_bits(input logic [T_LEVEL_W-1:0] t_level);
    if (t_level >= T_LEVEL_W'(T_LEVEL_MAX)) begin
      return CODE_BITS_W'(T_FULL_PARITY_BITS);
    end
    return CODE_BITS_W'(GF_M * T_STEP) * CODE_BITS_W'(t_level);
  endfunction

  function automatic logic [CODE_BITS_W-1:0] bch_code_bits(input logic [T_LEVEL_W-1:0] t_level);
    return CODE_BITS_W'(MSG_BITS) + bch_parity_bits(t_level);
  endfunction

  function automatic logic [BUF_ADDR_W-1:0] slot_base(input logic [SLOT_W-1:0] slot);
    return (BUF_ADDR_W'(slot) << 5) + (BUF_ADDR_W'(slot) << 2);
  endfunction

  // the first stream bit of a chunk goes to bit 63, as a polynomial of descending degree
  function automatic logic [BCH_CHUNK_BITS-1:0] byte_swap64(input logic [BCH_CHUNK_BITS-1:0] value);
    logic [BCH_CHUNK_BITS-1:0] swapped;
    for (int b = 0; b < BCH_CHUNK_BITS / 8; b++) begin
      swapped[8*b +: 8] = value[BCH_CHUNK_BITS - 8 - 8*b +: 8];
    end
    return swapped;
  endfunction

  // chunk bits that belong to the codeword
  function automatic logic [BCH_CHUNK_BITS-1:0] chunk_valid_mask(
    input logic [BCH_CHUNK_W-1:0] chunk, input logic [CODE_BITS_W-1:0] code_bits);
    logic [CODE_BITS_W-1:0] start;
    logic [CODE_BITS_W-1:0] remain;
    start = {chunk, 6'b0};
    remain = code_bits - start;
    if (code_bits <= start) begin
      return '0;
    end
    if (remain >= CODE_BITS_W'(BCH_CHUNK_BITS)) begin
      return '1;
    end
    return ~({BCH_CHUNK_BITS{1'b1}} >> remain[5:0]);
  endfunction

endpackage
