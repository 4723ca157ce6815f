module pnf_bch_enc_stage
  import pnf_bch_enc_tables_pkg::*;
#(
  parameter int unsigned STAGE = 0,
  localparam int unsigned DEG = ENC_STAGE_DEG[STAGE]
) (
  input  logic clk,
  input  logic rst_n,

  input  logic                     stage_clear,
  input  logic                     prev_stage_valid,
  input  logic                     prev_stage_last,
  input  logic [ENC_WORD_BITS-1:0] prev_stage_word,
  output logic                     stage_next_valid,
  output logic                     stage_next_last,
  output logic [ENC_WORD_BITS-1:0] stage_next_word,
  output logic [DEG-1:0]           stage_remainder
);

  logic [DEG-1:0]           remainder_q;
  logic [DEG-1:0]           remainder_next;
  logic [ENC_WORD_BITS-1:0] remainder_top;
  logic [ENC_WORD_BITS-1:0] quotient;
  logic [DEG-1:0]           shifted;

  assign remainder_top = remainder_q[DEG-1-:ENC_WORD_BITS];
  assign shifted = {remainder_q[DEG-ENC_WORD_BITS-1:0], prev_stage_word};

  // divide by the stage polynomial, one word per clock
  always_comb begin
    for (int bit_index = 0; bit_index < DEG; bit_index++) begin
      remainder_next[bit_index] = shifted[bit_index] ^ ^(remainder_top & ENC_FEEDBACK[STAGE][bit_index]);
    end
    for (int bit_index = 0; bit_index < ENC_WORD_BITS; bit_index++) begin
      quotient[bit_index] = ^(remainder_top & ENC_QUOTIENT[STAGE][bit_index]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_clear) begin
      remainder_q <= '0;
    end else if (prev_stage_valid) begin
      remainder_q <= remainder_next;
    end
  end

  always_ff @(posedge clk) begin
    if (prev_stage_valid) begin
      stage_next_word <= quotient;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_next_valid <= 1'b0;
      stage_next_last <= 1'b0;
    end else begin
      stage_next_valid <= prev_stage_valid;
      stage_next_last <= prev_stage_valid & prev_stage_last;
    end
  end

  assign stage_remainder = remainder_q;

endmodule
