// soft channel values from the soft store's words
module pnf_ldpc_dec_soft
  import pnf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic              ctl_soft_start,
  input  logic [SLOT_W-1:0] ctl_soft_slot,
  input  pnf_soft_mag_t     ctl_soft_mag,

  output logic              dec_soft_load_valid,
  input  logic              soft_dec_load_ready,
  output logic [SLOT_W-1:0] dec_soft_load_slot,

  input  logic                 soft_dec_word_valid,
  input  logic [WORD_BITS-1:0] soft_dec_word,

  output logic                                       soft_fill_valid,
  output logic [LDPC_LOAD_BITS-1:0][LDPC_LLR_W-1:0] soft_fill_llr
);

  localparam int unsigned COUNT_BASE = SOFT_CHUNK_BITS;
  localparam int unsigned NUM_COUNTS = 1 << SOFT_COUNT_W;

  logic                                         load_valid_q;
  logic [SLOT_W-1:0]                            load_slot_q;
  logic [NUM_COUNTS-1:0][LDPC_MAG_W-1:0]        count_mag;
  logic [SOFT_CHUNK_BITS-1:0]                   word_sign;
  logic [SOFT_CHUNK_BITS-1:0][SOFT_COUNT_W-1:0] word_count;

  // load request, held until the store takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_slot_q <= '0;
    end else if (ctl_soft_start) begin
      load_valid_q <= 1'b1;
      load_slot_q <= ctl_soft_slot;
    end else if (soft_dec_load_ready) begin
      load_valid_q <= 1'b0;
    end
  end

  assign dec_soft_load_valid = load_valid_q;
  assign dec_soft_load_slot = load_slot_q;

  // A magnitude of 0 is taken as 1, as for hard jobs. A count of 7 would need a seventh strobe,
  // so it takes the magnitude of count 6.
  always_comb begin
    for (int count = 0; count < int'(NUM_COUNTS); count++) begin
      count_mag[count] = ctl_soft_mag[(count < int'(SOFT_NUM_MAG)) ? count : SOFT_NUM_MAG-1];
      if (count_mag[count] == '0) begin
        count_mag[count] = LDPC_MAG_W'(1);
      end
    end
  end

  always_comb begin
    for (int m = 0; m < int'(SOFT_CHUNK_BITS); m++) begin
      word_sign[m] = soft_dec_word[m];
      word_count[m] = soft_dec_word[COUNT_BASE+SOFT_COUNT_W*m+:SOFT_COUNT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_fill_valid <= 1'b0;
    end else begin
      soft_fill_valid <= soft_dec_word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (soft_dec_word_valid) begin
      for (int m = 0; m < int'(SOFT_CHUNK_BITS); m++) begin
        soft_fill_llr[m] <= {word_sign[m], count_mag[word_count[m]]};
      end
    end
  end

endmodule
