// two smallest magnitudes of one check row, merged over the lanes of an issue clock
module pnf_ldpc_dec_cnu
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
#(
  parameter int unsigned LANES = 4,
  parameter int unsigned EDGE_W = 7,
  parameter int unsigned LANE_W = 2
) (
  input  logic                               cnu_first,
  input  logic [LDPC_ISSUE_W-1:0]            cnu_issue,
  input  logic [LANES-1:0]                   cnu_valid,
  input  logic [LANES-1:0][LDPC_QMAG_W-1:0]  cnu_mag,
  input  logic [LANES-1:0]                   cnu_sign,
  input  logic [LDPC_QMAG_W-1:0]             cnu_min1_in,
  input  logic [LDPC_QMAG_W-1:0]             cnu_min2_in,
  input  logic [EDGE_W-1:0]                  cnu_index_in,
  input  logic                               cnu_sign_in,
  output logic [LDPC_QMAG_W-1:0]             cnu_min1_out,
  output logic [LDPC_QMAG_W-1:0]             cnu_min2_out,
  output logic [EDGE_W-1:0]                  cnu_index_out,
  output logic                               cnu_sign_out
);

  // An empty lane counts as the largest magnitude. Where it wins, every real magnitude is 63,
  // so the minima and the message are the same whichever index is kept.
  logic [LANES:0][LDPC_QMAG_W-1:0] min1;
  logic [LANES:0][LDPC_QMAG_W-1:0] min2;
  logic [LANES:0][EDGE_W-1:0]      index;
  logic [LANES:0]                  sign;

  assign min1[0] = cnu_first ? LDPC_QMAG_W'(LDPC_QMAG_MAX) : cnu_min1_in;
  assign min2[0] = cnu_first ? LDPC_QMAG_W'(LDPC_QMAG_MAX) : cnu_min2_in;
  assign index[0] = cnu_first ? '0 : cnu_index_in;
  assign sign[0] = cnu_first ? 1'b0 : cnu_sign_in;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [LDPC_QMAG_W-1:0] mag;
    assign mag = cnu_valid[lane] ? cnu_mag[lane] : LDPC_QMAG_W'(LDPC_QMAG_MAX);

    always_comb begin
      min1[lane+1] = min1[lane];
      min2[lane+1] = min2[lane];
      index[lane+1] = index[lane];
      if (mag < min1[lane]) begin
        min1[lane+1] = mag;
        min2[lane+1] = min1[lane];
        index[lane+1] = {cnu_issue, LANE_W'(lane)};
      end else if (mag < min2[lane]) begin
        min2[lane+1] = mag;
      end
    end

    assign sign[lane+1] = sign[lane] ^ (cnu_valid[lane] && cnu_sign[lane]);
  end

  assign cnu_min1_out = min1[LANES];
  assign cnu_min2_out = min2[LANES];
  assign cnu_index_out = index[LANES];
  assign cnu_sign_out = sign[LANES];

endmodule
