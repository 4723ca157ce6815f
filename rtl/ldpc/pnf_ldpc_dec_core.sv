module pnf_ldpc_dec_core
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
#(
  parameter int unsigned CIRC_PER_CLK = 7
) (
  input  logic clk,
  input  logic rst_n,

  input  logic                   ctl_core_start,
  input  logic [LDPC_ITER_W-1:0] ctl_core_limit,
  output logic                   core_ctl_busy,
  output logic                   core_ctl_done,
  output logic                   core_ctl_fail,
  output logic [LDPC_ITER_W-1:0] core_ctl_iterations,

  output logic [CIRC_PER_CLK-1:0]                  core_store_re,
  output logic [CIRC_PER_CLK-1:0][LDPC_ADDR_W-1:0] core_store_raddr,
  input  pnf_ldpc_llr_col_t [CIRC_PER_CLK-1:0]     store_core_rdata,

  output logic [CIRC_PER_CLK-1:0]                  core_store_we,
  output logic [CIRC_PER_CLK-1:0][LDPC_ADDR_W-1:0] core_store_waddr,
  output pnf_ldpc_bit_col_t [CIRC_PER_CLK-1:0]     core_store_wdata
);

  localparam int unsigned LANES = CIRC_PER_CLK;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned EDGE_W = LDPC_ISSUE_W + LANE_W;
  localparam pnf_ldpc_place_t [LDPC_COLS-1:0] PLACE = ldpc_placement(LANES);
  localparam int unsigned ISSUES = ldpc_max_issues(PLACE);
  localparam int unsigned ISSUE_BITS = $clog2(ISSUES);
  localparam int unsigned DEPTH = ldpc_bank_depth(PLACE);
  localparam int unsigned POST_AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned POST_DEPTH = 1 << POST_AW;
  localparam int unsigned QBUF_DEPTH = 2 << ISSUE_BITS;
  localparam int unsigned SIGN_DEPTH = 8 << ISSUE_BITS;
  localparam int unsigned LAST_LAYER = LDPC_ROWS - 1;

  typedef pnf_ldpc_lane_t [LANES-1:0] issue_t;

  typedef struct packed {
    logic [LDPC_RMAG_W-1:0] min1;
    logic [LDPC_RMAG_W-1:0] min2;
    logic [EDGE_W-1:0]      index;
  } check_min_t;

  typedef struct packed {
    logic [LDPC_RMAG_W-1:0] min1;
    logic [LDPC_RMAG_W-1:0] min2;
    logic [EDGE_W-1:0]      index;
    logic                   sign;
  } check_final_t;

  typedef struct packed {
    logic [LDPC_QMAG_W-1:0] min1;
    logic [LDPC_QMAG_W-1:0] min2;
    logic [EDGE_W-1:0]      index;
    logic                   sign;
  } check_run_t;

  typedef struct packed {
    logic                   hard;
    logic [LDPC_POST_W-1:0] value;
  } qbuf_elem_t;

  function automatic issue_t [LDPC_ROWS-1:0][ISSUES-1:0] lane_table();
    issue_t [LDPC_ROWS-1:0][ISSUES-1:0] table_out;
    int unsigned issues;
    for (int r = 0; r < LDPC_ROWS; r++) begin
      issues = ldpc_layer_issues(PLACE, r);
      for (int i = 0; i < int'(ISSUES); i++) begin
        for (int l = 0; l < int'(LANES); l++) begin
          table_out[r][i][l] = ldpc_lane(PLACE, issues, r, i, l);
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [LDPC_ROWS-1:0][LDPC_ISSUE_W-1:0] last_table();
    logic [LDPC_ROWS-1:0][LDPC_ISSUE_W-1:0] table_out;
    for (int r = 0; r < LDPC_ROWS; r++) begin
      table_out[r] = LDPC_ISSUE_W'(ldpc_layer_issues(PLACE, r) - 1);
    end
    return table_out;
  endfunction

  localparam issue_t [LDPC_ROWS-1:0][ISSUES-1:0] TABLE = lane_table();
  localparam logic [LDPC_ROWS-1:0][LDPC_ISSUE_W-1:0] LAST_ISSUE = last_table();

  // saturating arithmetic
  localparam logic signed [LDPC_POST_W+1:0] POST_MAX = (LDPC_POST_W + 2)'(LDPC_QMAG_MAX);
  localparam logic signed [LDPC_POST_W+1:0] POST_MIN = -POST_MAX;

  function automatic logic [LDPC_POST_W-1:0] sat_post(logic signed [LDPC_POST_W+1:0] value);
    if (value > POST_MAX) begin
      return POST_MAX[LDPC_POST_W-1:0];
    end else if (value < POST_MIN) begin
      return POST_MIN[LDPC_POST_W-1:0];
    end
    return value[LDPC_POST_W-1:0];
  endfunction

  function automatic logic signed [LDPC_POST_W+1:0] widen(logic [LDPC_POST_W-1:0] value);
    return {{2{value[LDPC_POST_W-1]}}, value};
  endfunction

  function automatic logic [LDPC_RMAG_W-1:0] scale(logic [LDPC_QMAG_W-1:0] mag);
    logic [LDPC_QMAG_W+1:0] triple;
    logic [LDPC_QMAG_W-1:0] scaled;
    triple = (LDPC_QMAG_W + 2)'(mag) + (LDPC_QMAG_W + 2)'({mag, 1'b0});
    scaled = LDPC_QMAG_W'(triple >> 2);
    return (scaled > LDPC_QMAG_W'(LDPC_RMAG_MAX)) ? LDPC_RMAG_W'(LDPC_RMAG_MAX) : scaled[LDPC_RMAG_W-1:0];
  endfunction

  function automatic logic signed [LDPC_POST_W+1:0] message(logic [LDPC_RMAG_W-1:0] mag,
                                                            logic negative);
    logic signed [LDPC_POST_W+1:0] wide;
    wide = {{(LDPC_POST_W + 2 - LDPC_RMAG_W) {1'b0}}, mag};
    return negative ? -wide : wide;
  endfunction

  // job control
  logic                   run_q;
  logic [LDPC_ITER_W-1:0] limit_q;
  logic                   job_end;
  logic                   job_success;
  logic                   done_q;
  logic                   fail_q;
  logic [LDPC_ITER_W-1:0] iterations_q;

  // first half of a layer: read, subtract, merge
  logic [LDPC_SEQ_W-1:0]    a_seq_q;
  logic [LDPC_LAYER_W-1:0]  a_layer_q;
  logic [LDPC_ISSUE_W-1:0]  a_issue_q;
  logic [LDPC_ITER_W:0]     a_iter_q;
  issue_t                   a_lanes;
  logic                     a_room;
  logic                     a_block;
  logic                     a_go;
  logic                     a_last;
  logic                     a_iter1;
  logic [LDPC_COLS-1:0]     pending_q;
  logic [LDPC_COLS-1:0]     pending_set;
  logic [LDPC_COLS-1:0]     pending_clear;

  logic                     a1_valid_q;
  issue_t                   a1_lanes_q;
  logic [LDPC_ISSUE_W-1:0]  a1_issue_q;
  logic                     a1_par_q;
  logic                     a1_first_q;
  logic                     a1_last_q;
  logic                     a1_iter1_q;
  logic [LANES-1:0]         a1_store_q;

  logic                     a2_valid_q;
  logic [LDPC_ISSUE_W-1:0]  a2_issue_q;
  logic                     a2_par_q;
  logic                     a2_first_q;
  logic                     a2_last_q;
  logic [LANES-1:0]         a2_lane_q;
  logic [LANES-1:0][LDPC_Z-1:0][LDPC_QMAG_W-1:0] a2_mag_q;
  logic [LANES-1:0][LDPC_Z-1:0]                  a2_sign_q;

  check_run_t   [LDPC_Z-1:0]      running_q;
  check_run_t   [LDPC_Z-1:0]      merged;
  check_final_t [1:0][LDPC_Z-1:0] final_q;
  logic         [1:0]             final_valid_q;
  logic         [1:0]             final_ready;
  logic         [1:0]             final_taken;

  // second half of a layer: add, write back
  logic [LDPC_SEQ_W-1:0]    b_seq_q;
  logic [LDPC_LAYER_W-1:0]  b_layer_q;
  logic [LDPC_ISSUE_W-1:0]  b_issue_q;
  logic [LDPC_ITER_W-1:0]   b_iter_q;
  logic                     iter_open_q;
  logic                     b_go;
  logic                     b_last;

  logic                     b1_valid_q;
  issue_t                   b1_lanes_q;
  logic [LDPC_LAYER_W-1:0]  b1_layer_q;
  logic [LDPC_ISSUE_W-1:0]  b1_issue_q;
  logic                     b1_par_q;
  logic                     b1_first_q;
  logic                     b1_last_q;

  logic                     changed_q;
  logic                     unsat_q;
  logic [LDPC_Z-1:0]        parity_q;
  logic [LDPC_Z-1:0]        parity_next;
  logic                     iter_end_q;

  // memories
  logic [LANES-1:0]                          post_re;
  logic [LANES-1:0]                          post_we;
  pnf_ldpc_post_col_t [LANES-1:0]            post_rdata;
  pnf_ldpc_post_col_t [LANES-1:0]            post_wdata;
  logic [LANES-1:0]                          qbuf_we;
  qbuf_elem_t [LANES-1:0][LDPC_Z-1:0]        qbuf_wdata;
  qbuf_elem_t [LANES-1:0][LDPC_Z-1:0]        qbuf_rdata;
  logic [LANES-1:0]                          sign_we;
  logic [LANES-1:0][LDPC_Z-1:0]              sign_wdata;
  logic [LANES-1:0][LDPC_Z-1:0]              sign_rdata;
  logic                                      min_we;
  check_min_t [LDPC_Z-1:0]                   min_wdata;
  check_min_t [LDPC_Z-1:0]                   min_rdata;

  logic [LANES-1:0][LDPC_Z-1:0] b_hard_old;
  logic [LANES-1:0][LDPC_Z-1:0] b_hard_new;
  logic [LANES-1:0][LDPC_Z-1:0] b_rsign;
  logic [LANES-1:0]             b_changed;

  assign core_ctl_busy = run_q;
  assign core_ctl_done = done_q;
  assign core_ctl_fail = fail_q;
  assign core_ctl_iterations = iterations_q;

  // issue of the first half
  assign a_lanes = TABLE[a_layer_q][a_issue_q[ISSUE_BITS-1:0]];
  assign a_room = ({1'b0, a_seq_q} <= ({1'b0, b_seq_q} + 1'b1));
  assign a_last = (a_issue_q == LAST_ISSUE[a_layer_q]);
  assign a_iter1 = (a_iter_q == (LDPC_ITER_W + 1)'(1));

  always_comb begin
    a_block = 1'b0;
    pending_set = '0;
    for (int l = 0; l < int'(LANES); l++) begin
      if (a_lanes[l].valid) begin
        a_block = a_block || pending_q[a_lanes[l].col];
        pending_set[a_lanes[l].col] = 1'b1;
      end
    end
  end

  assign a_go = run_q && !job_end && a_room && !a_block
                && (a_iter_q <= (LDPC_ITER_W + 1)'(limit_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_seq_q <= '0;
      a_layer_q <= '0;
      a_issue_q <= '0;
      a_iter_q <= '0;
    end else if (ctl_core_start) begin
      a_seq_q <= '0;
      a_layer_q <= '0;
      a_issue_q <= '0;
      a_iter_q <= (LDPC_ITER_W + 1)'(1);
    end else if (a_go) begin
      if (a_last) begin
        a_issue_q <= '0;
        a_seq_q <= a_seq_q + 1'b1;
        if (a_layer_q == LDPC_LAYER_W'(LAST_LAYER)) begin
          a_layer_q <= '0;
          a_iter_q <= a_iter_q + 1'b1;
        end else begin
          a_layer_q <= a_layer_q + 1'b1;
        end
      end else begin
        a_issue_q <= a_issue_q + 1'b1;
      end
    end
  end

  // A column is pending from the issue that reads it until the second half of that layer
  // has written it back, so no later layer reads it stale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (ctl_core_start) begin
      pending_q <= '0;
    end else if (a_go || (pending_clear != '0)) begin
      pending_q <= (pending_q & ~pending_clear) | (a_go ? pending_set : '0);
    end
  end

  // memory reads of the first half
  always_comb begin
    for (int l = 0; l < int'(LANES); l++) begin
      core_store_re[l] = a_go && a_lanes[l].valid && a_lanes[l].first && a_iter1;
      core_store_raddr[l] = a_lanes[l].addr;
      post_re[l] = a_go && a_lanes[l].valid && !(a_lanes[l].first && a_iter1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
      a2_valid_q <= 1'b0;
    end else if (ctl_core_start || job_end) begin
      a1_valid_q <= 1'b0;
      a2_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= a_go;
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_go) begin
      a1_lanes_q <= a_lanes;
      a1_issue_q <= a_issue_q;
      a1_par_q <= a_seq_q[0];
      a1_first_q <= (a_issue_q == '0);
      a1_last_q <= a_last;
      a1_iter1_q <= a_iter1;
      for (int l = 0; l < int'(LANES); l++) begin
        a1_store_q[l] <= a_lanes[l].first && a_iter1;
      end
    end
  end

  // rotate into check order and take the old message off
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sub
    pnf_ldpc_post_col_t source;
    pnf_ldpc_post_col_t aligned;

    always_comb begin
      for (int k = 0; k < LDPC_Z; k++) begin
        if (a1_store_q[lane]) begin
          source[k] = store_core_rdata[lane][k][LDPC_LLR_W-1] ?
                      -LDPC_POST_W'(store_core_rdata[lane][k][LDPC_MAG_W-1:0]) :
                      LDPC_POST_W'(store_core_rdata[lane][k][LDPC_MAG_W-1:0]);
        end else begin
          source[k] = post_rdata[lane][k];
        end
      end
    end

    pnf_ldpc_dec_rot #(
      .ELEM_W(LDPC_POST_W)
    ) u_rot (
      .rot_in    (source),
      .rot_shift (a1_lanes_q[lane].shift),
      .rot_out   (aligned)
    );

    always_comb begin
      for (int k = 0; k < LDPC_Z; k++) begin
        logic [LDPC_RMAG_W-1:0]         mag;
        logic signed [LDPC_POST_W+1:0] diff;
        mag = (min_rdata[k].index == {a1_issue_q, LANE_W'(lane)}) ? min_rdata[k].min2 :
              min_rdata[k].min1;
        diff = widen(aligned[k]);
        if (!a1_iter1_q) begin
          diff = diff - message(mag, sign_rdata[lane][k]);
        end
        qbuf_wdata[lane][k].hard = aligned[k][LDPC_POST_W-1];
        qbuf_wdata[lane][k].value = sat_post(diff);
      end
      qbuf_we[lane] = a1_valid_q && a1_lanes_q[lane].valid;
    end

    always_ff @(posedge clk) begin
      if (a1_valid_q) begin
        a2_lane_q[lane] <= a1_lanes_q[lane].valid;
        for (int k = 0; k < LDPC_Z; k++) begin
          logic [LDPC_POST_W-1:0] value;
          value = qbuf_wdata[lane][k].value;
          a2_sign_q[lane][k] <= value[LDPC_POST_W-1];
          a2_mag_q[lane][k] <= value[LDPC_POST_W-1] ? LDPC_QMAG_W'(-value) : LDPC_QMAG_W'(value);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a1_valid_q) begin
      a2_issue_q <= a1_issue_q;
      a2_par_q <= a1_par_q;
      a2_first_q <= a1_first_q;
      a2_last_q <= a1_last_q;
    end
  end

  // check-node minima
  for (genvar k = 0; k < LDPC_Z; k++) begin : g_cnu
    logic [LANES-1:0][LDPC_QMAG_W-1:0] mag;
    logic [LANES-1:0]                  sign;

    always_comb begin
      for (int l = 0; l < int'(LANES); l++) begin
        mag[l] = a2_mag_q[l][k];
        sign[l] = a2_sign_q[l][k];
      end
    end

    pnf_ldpc_dec_cnu #(
      .LANES  (LANES),
      .EDGE_W (EDGE_W),
      .LANE_W (LANE_W)
    ) u_cnu (
      .cnu_first     (a2_first_q),
      .cnu_issue     (a2_issue_q),
      .cnu_valid     (a2_lane_q),
      .cnu_mag       (mag),
      .cnu_sign      (sign),
      .cnu_min1_in   (running_q[k].min1),
      .cnu_min2_in   (running_q[k].min2),
      .cnu_index_in  (running_q[k].index),
      .cnu_sign_in   (running_q[k].sign),
      .cnu_min1_out  (merged[k].min1),
      .cnu_min2_out  (merged[k].min2),
      .cnu_index_out (merged[k].index),
      .cnu_sign_out  (merged[k].sign)
    );
  end

  always_ff @(posedge clk) begin
    if (a2_valid_q && !a2_last_q) begin
      running_q <= merged;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (a2_valid_q && a2_last_q && (a2_par_q == 1'(p))) begin
        for (int k = 0; k < LDPC_Z; k++) begin
          final_q[p][k].min1 <= scale(merged[k].min1);
          final_q[p][k].min2 <= scale(merged[k].min2);
          final_q[p][k].index <= merged[k].index;
          final_q[p][k].sign <= merged[k].sign;
        end
      end
    end
  end

  // The second half may start in the clock where the minima are written, so a layer that is
  // finished in that same clock never sets its flag.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      final_ready[p] = final_valid_q[p] || (a2_valid_q && a2_last_q && (a2_par_q == 1'(p)));
      final_taken[p] = b_go && b_last && (b_seq_q[0] == 1'(p));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= '0;
    end else if (ctl_core_start) begin
      final_valid_q <= '0;
    end else begin
      final_valid_q <= final_ready & ~final_taken;
    end
  end

  // issue of the second half
  // The first layer of a new iteration waits for the stop decision of the last one, which
  // costs two clocks per iteration.
  assign b_last = (b_issue_q == LAST_ISSUE[b_layer_q]);
  assign b_go = run_q && !job_end && iter_open_q && final_ready[b_seq_q[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_seq_q <= '0;
      b_layer_q <= '0;
      b_issue_q <= '0;
    end else if (ctl_core_start) begin
      b_seq_q <= '0;
      b_layer_q <= '0;
      b_issue_q <= '0;
    end else if (b_go) begin
      if (b_last) begin
        b_issue_q <= '0;
        b_seq_q <= b_seq_q + 1'b1;
        b_layer_q <= (b_layer_q == LDPC_LAYER_W'(LAST_LAYER)) ? '0 : b_layer_q + 1'b1;
      end else begin
        b_issue_q <= b_issue_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
    end else if (ctl_core_start || job_end) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= b_go;
    end
  end

  always_ff @(posedge clk) begin
    if (b_go) begin
      b1_lanes_q <= TABLE[b_layer_q][b_issue_q[ISSUE_BITS-1:0]];
      b1_layer_q <= b_layer_q;
      b1_issue_q <= b_issue_q;
      b1_par_q <= b_seq_q[0];
      b1_first_q <= (b_issue_q == '0);
      b1_last_q <= b_last;
    end
  end

  // new messages and posteriors, rotated back to column order
  for (genvar lane = 0; lane < LANES; lane++) begin : g_add
    pnf_ldpc_post_col_t updated;

    always_comb begin
      for (int k = 0; k < LDPC_Z; k++) begin
        logic [LDPC_RMAG_W-1:0]         mag;
        logic [LDPC_POST_W-1:0]         value;
        logic signed [LDPC_POST_W+1:0] sum;
        value = qbuf_rdata[lane][k].value;
        mag = (final_q[b1_par_q][k].index == {b1_issue_q, LANE_W'(lane)}) ?
              final_q[b1_par_q][k].min2 : final_q[b1_par_q][k].min1;
        b_rsign[lane][k] = final_q[b1_par_q][k].sign ^ value[LDPC_POST_W-1];
        sum = widen(value) + message(mag, b_rsign[lane][k]);
        updated[k] = sat_post(sum);
        b_hard_new[lane][k] = updated[k][LDPC_POST_W-1];
        b_hard_old[lane][k] = qbuf_rdata[lane][k].hard;
      end
      b_changed[lane] = b1_lanes_q[lane].valid && (b_hard_new[lane] != b_hard_old[lane]);
    end

    pnf_ldpc_dec_rot #(
      .ELEM_W(LDPC_POST_W)
    ) u_unrot (
      .rot_in    (updated),
      .rot_shift (b1_lanes_q[lane].unshift),
      .rot_out   (post_wdata[lane])
    );

    always_comb begin
      post_we[lane] = b1_valid_q && b1_lanes_q[lane].valid;
      core_store_we[lane] = post_we[lane];
      core_store_waddr[lane] = b1_lanes_q[lane].addr;
      for (int k = 0; k < LDPC_Z; k++) begin
        core_store_wdata[lane][k] = post_wdata[lane][k][LDPC_POST_W-1];
      end
      sign_we[lane] = post_we[lane];
      sign_wdata[lane] = b_rsign[lane];
    end
  end

  always_comb begin
    pending_clear = '0;
    for (int l = 0; l < int'(LANES); l++) begin
      if (post_we[l]) begin
        pending_clear[b1_lanes_q[l].col] = 1'b1;
      end
    end
  end

  always_comb begin
    min_we = b1_valid_q && b1_first_q;
    for (int k = 0; k < LDPC_Z; k++) begin
      min_wdata[k].min1 = final_q[b1_par_q][k].min1;
      min_wdata[k].min2 = final_q[b1_par_q][k].min2;
      min_wdata[k].index = final_q[b1_par_q][k].index;
    end
  end

  // stop rule flags
  always_comb begin
    parity_next = b1_first_q ? '0 : parity_q;
    for (int l = 0; l < int'(LANES); l++) begin
      if (b1_lanes_q[l].valid) begin
        parity_next = parity_next ^ b_hard_new[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b1_valid_q) begin
      parity_q <= parity_next;
    end
  end

  assign job_success = !changed_q && !unsat_q;
  assign job_end = iter_end_q && (job_success || (b_iter_q >= limit_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      limit_q <= '0;
      b_iter_q <= '0;
      iter_open_q <= 1'b0;
      changed_q <= 1'b0;
      unsat_q <= 1'b0;
      iter_end_q <= 1'b0;
      done_q <= 1'b0;
      fail_q <= 1'b0;
      iterations_q <= '0;
    end else begin
      done_q <= job_end;
      iter_end_q <= b1_valid_q && b1_last_q && (b1_layer_q == LDPC_LAYER_W'(LAST_LAYER));
      if (ctl_core_start) begin
        run_q <= 1'b1;
        limit_q <= (ctl_core_limit == '0) ? LDPC_ITER_W'(1) : ctl_core_limit;
        b_iter_q <= LDPC_ITER_W'(1);
        iter_open_q <= 1'b1;
        changed_q <= 1'b0;
        unsat_q <= 1'b0;
        iter_end_q <= 1'b0;
      end else if (job_end) begin
        run_q <= 1'b0;
        iter_open_q <= 1'b0;
        fail_q <= !job_success;
        iterations_q <= b_iter_q;
      end else if (iter_end_q) begin
        b_iter_q <= b_iter_q + 1'b1;
        iter_open_q <= 1'b1;
        changed_q <= 1'b0;
        unsat_q <= 1'b0;
      end else begin
        if (b_go && b_last && (b_layer_q == LDPC_LAYER_W'(LAST_LAYER))) begin
          iter_open_q <= 1'b0;
        end
        if (b1_valid_q && (b_changed != '0)) begin
          changed_q <= 1'b1;
        end
        if (b1_valid_q && b1_last_q && (parity_next != '0)) begin
          unsat_q <= 1'b1;
        end
      end
    end
  end

  // memories, one bank of each per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_mem
    pnf_ram_1r1w #(
      .DEPTH (POST_DEPTH),
      .WIDTH ($bits(pnf_ldpc_post_col_t))
    ) u_post (
      .clk       (clk),
      .ram_we    (post_we[lane]),
      .ram_waddr (b1_lanes_q[lane].addr[POST_AW-1:0]),
      .ram_wdata (post_wdata[lane]),
      .ram_re    (post_re[lane]),
      .ram_raddr (a_lanes[lane].addr[POST_AW-1:0]),
      .ram_rdata (post_rdata[lane])
    );

    pnf_ram_1r1w #(
      .DEPTH (QBUF_DEPTH),
      .WIDTH ($bits(qbuf_elem_t) * LDPC_Z)
    ) u_qbuf (
      .clk       (clk),
      .ram_we    (qbuf_we[lane]),
      .ram_waddr ({a1_par_q, a1_issue_q[ISSUE_BITS-1:0]}),
      .ram_wdata (qbuf_wdata[lane]),
      .ram_re    (b_go),
      .ram_raddr ({b_seq_q[0], b_issue_q[ISSUE_BITS-1:0]}),
      .ram_rdata (qbuf_rdata[lane])
    );

    pnf_ram_1r1w #(
      .DEPTH (SIGN_DEPTH),
      .WIDTH (LDPC_Z)
    ) u_sign (
      .clk       (clk),
      .ram_we    (sign_we[lane]),
      .ram_waddr ({b1_layer_q, b1_issue_q[ISSUE_BITS-1:0]}),
      .ram_wdata (sign_wdata[lane]),
      .ram_re    (a_go),
      .ram_raddr ({a_layer_q, a_issue_q[ISSUE_BITS-1:0]}),
      .ram_rdata (sign_rdata[lane])
    );
  end

  pnf_ram_1r1w #(
    .DEPTH (8),
    .WIDTH ($bits(check_min_t) * LDPC_Z)
  ) u_min (
    .clk       (clk),
    .ram_we    (min_we),
    .ram_waddr (b1_layer_q),
    .ram_wdata (min_wdata),
    .ram_re    (a_go),
    .ram_raddr (a_layer_q),
    .ram_rdata (min_rdata)
  );

endmodule
