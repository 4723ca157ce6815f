// output element k is input element (k + shift) mod 144, in eight levels of two-input muxes
module pnf_ldpc_dec_rot
  import pnf_pkg::*;
#(
  parameter int unsigned ELEM_W = LDPC_POST_W
) (
  input  logic [LDPC_Z-1:0][ELEM_W-1:0] rot_in,
  input  logic [LDPC_SHIFT_W-1:0]       rot_shift,
  output logic [LDPC_Z-1:0][ELEM_W-1:0] rot_out
);

  logic [LDPC_SHIFT_W:0][LDPC_Z-1:0][ELEM_W-1:0] level;

  assign level[0] = rot_in;

  for (genvar step = 0; step < LDPC_SHIFT_W; step++) begin : g_level
    localparam int unsigned AMOUNT = (1 << step) % LDPC_Z;
    for (genvar k = 0; k < LDPC_Z; k++) begin : g_elem
      assign level[step+1][k] = rot_shift[step] ? level[step][(k+AMOUNT)%LDPC_Z] : level[step][k];
    end
  end

  assign rot_out = level[LDPC_SHIFT_W];

endmodule
