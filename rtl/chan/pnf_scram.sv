module pnf_scram
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic              scram_seed_load,
  input  logic              scram_restore,
  input  logic [31:0]       scram_restore_state,
  input  logic              scram_step,
  input  logic              scram_step_slot_end,
  input  logic [ROW_W-1:0]  scram_row,
  input  logic [SLOT_W-1:0] scram_slot,
  output logic [31:0]       scram_keystream
);

  logic [31:0] keystream_q;
  logic [31:0] advance_in;
  logic        keystream_en;

  // a new slot starts from its seed, advanced once like every other beat
  always_comb begin
    if (scram_seed_load || (scram_step && scram_step_slot_end)) begin
      advance_in = scram_seed(scram_row, scram_slot);
    end else begin
      advance_in = keystream_q;
    end
  end

  assign keystream_en = scram_seed_load | scram_restore | scram_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keystream_q <= '0;
    end else if (keystream_en) begin
      keystream_q <= scram_restore ? scram_restore_state : scram_advance(advance_in);
    end
  end

  assign scram_keystream = keystream_q;

endmodule
