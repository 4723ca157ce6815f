// two smallest magnitudes of one check row, merged over the lanes of an issue clock in a tree
module pnf_ldpc_dec_cnu
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
#(
  parameter int unsigned LANES = 4,
  parameter int unsigned EDGE_W = 7,
  parameter int unsigned LANE_W = 2
) (
  input  logic                              cnu_first,
  input  logic [LDPC_ISSUE_W-1:0]           cnu_issue,
  input  logic [LANES-1:0]                  cnu_valid,
  input  logic [LANES-1:0][LDPC_QMAG_W-1:0] cnu_mag,
  input  logic [LANES-1:0]                  cnu_sign,
  input  logic [LDPC_QMAG_W-1:0]            cnu_min1_in,
  input  logic [LDPC_QMAG_W-1:0]            cnu_min2_in,
  input  logic [EDGE_W-1:0]                 cnu_index_in,
  input  logic                              cnu_sign_in,
  output logic [LDPC_QMAG_W-1:0]            cnu_min1_out,
  output logic [LDPC_QMAG_W-1:0]            cnu_min2_out,
  output logic [EDGE_W-1:0]                 cnu_index_out,
  output logic                              cnu_sign_out
);

  localparam int unsigned LEAVES = LANES + 1;
  localparam int unsigned LEVELS = $clog2(LEAVES);

  typedef struct packed {
    logic [LDPC_QMAG_W-1:0] min1;
    logic [LDPC_QMAG_W-1:0] min2;
    logic [EDGE_W-1:0]      index;
    logic                   sign;
  } record_t;

  function automatic record_t merge(record_t left, record_t right);
    record_t result;
    if (right.min1 < left.min1) begin
      result.min1 = right.min1;
      result.index = right.index;
      result.min2 = (left.min1 < right.min2) ? left.min1 : right.min2;
    end else begin
      result.min1 = left.min1;
      result.index = left.index;
      result.min2 = (right.min1 < left.min2) ? right.min1 : left.min2;
    end
    result.sign = left.sign ^ right.sign;
    return result;
  endfunction

  // An empty lane counts as the largest magnitude. Where it wins, every real magnitude is 63,
  // so the minima and the message are the same whichever index is kept.
  record_t [LEVELS:0][LEAVES-1:0] tree;

  always_comb begin
    tree = '0;
    tree[0][0].min1 = cnu_first ? LDPC_QMAG_W'(LDPC_QMAG_MAX) : cnu_min1_in;
    tree[0][0].min2 = cnu_first ? LDPC_QMAG_W'(LDPC_QMAG_MAX) : cnu_min2_in;
    tree[0][0].index = cnu_first ? '0 : cnu_index_in;
    tree[0][0].sign = cnu_first ? 1'b0 : cnu_sign_in;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      tree[0][lane+1].min1 = cnu_valid[lane] ? cnu_mag[lane] : LDPC_QMAG_W'(LDPC_QMAG_MAX);
      tree[0][lane+1].min2 = LDPC_QMAG_W'(LDPC_QMAG_MAX);
      tree[0][lane+1].index = {cnu_issue, LANE_W'(lane)};
      tree[0][lane+1].sign = cnu_valid[lane] && cnu_sign[lane];
    end
    for (int level = 0; level < int'(LEVELS); level++) begin
      for (int node = 0; node < int'(LEAVES); node++) begin
        if (2 * node + 1 < int'(LEAVES)) begin
          tree[level+1][node] = merge(tree[level][2*node], tree[level][2*node+1]);
        end else if (2 * node < int'(LEAVES)) begin
          tree[level+1][node] = tree[level][2*node];
        end
      end
    end
  end

  assign cnu_min1_out = tree[LEVELS][0].min1;
  assign cnu_min2_out = tree[LEVELS][0].min2;
  assign cnu_index_out = tree[LEVELS][0].index;
  assign cnu_sign_out = tree[LEVELS][0].sign;

endmodule
