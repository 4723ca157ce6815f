package pnf_ldpc_dec_pkg;

  import pnf_pkg::*;
  import pnf_ldpc_code_pkg::*;

  localparam int unsigned LDPC_MAX_BANKS = 32;
  localparam int unsigned LDPC_BANK_W = 5;
  localparam int unsigned LDPC_COL_W = 6;
  localparam int unsigned LDPC_ADDR_W = 6;
  localparam int unsigned LDPC_ISSUE_W = 5;
  localparam int unsigned LDPC_LAYER_W = 3;
  localparam int unsigned LDPC_SEQ_W = 9;
  localparam int unsigned LDPC_QMAG_W = 6;
  localparam int unsigned LDPC_RMAG_W = 4;
  localparam int unsigned LDPC_QMAG_MAX = 63;
  localparam int unsigned LDPC_RMAG_MAX = 15;
  localparam int unsigned LDPC_WB_COLS = 59;
  localparam int unsigned LDPC_WB_WORDS = 33;

  typedef logic [LDPC_Z-1:0][LDPC_LLR_W-1:0] pnf_ldpc_llr_col_t;
  typedef logic [LDPC_Z-1:0][LDPC_POST_W-1:0] pnf_ldpc_post_col_t;
  typedef logic [LDPC_Z-1:0] pnf_ldpc_bit_col_t;

  typedef struct packed {
    logic [LDPC_BANK_W-1:0] bank;
    logic [LDPC_ADDR_W-1:0] addr;
  } pnf_ldpc_place_t;

  // one circulant of an issue clock
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic [LDPC_COL_W-1:0]   col;
    logic [LDPC_ADDR_W-1:0]  addr;
    logic [LDPC_SHIFT_W-1:0] shift;
    logic [LDPC_SHIFT_W-1:0] unshift;
  } pnf_ldpc_lane_t;

  // column placement over the banks
  // Each column goes to the bank where its rows hold the fewest columns so far, then a few
  // sweeps move single columns while that lowers the worst row count.
  function automatic pnf_ldpc_place_t [LDPC_COLS-1:0] ldpc_placement(int unsigned banks);
    int count[LDPC_ROWS*LDPC_MAX_BANKS];
    int size[LDPC_MAX_BANKS];
    int bank_of[LDPC_COLS];
    int best;
    int best_cost;
    int cost;
    int worst;
    int sum;
    int at;
    int target;
    int ok;
    int moved;
    pnf_ldpc_place_t [LDPC_COLS-1:0] place;

    for (int i = 0; i < LDPC_ROWS * LDPC_MAX_BANKS; i++) begin
      count[i] = 0;
    end
    for (int b = 0; b < LDPC_MAX_BANKS; b++) begin
      size[b] = 0;
    end
    for (int c = 0; c < LDPC_COLS; c++) begin
      bank_of[c] = -1;
    end

    for (int sweep = 0; sweep < 8; sweep++) begin
      for (int c = 0; c < LDPC_COLS; c++) begin
        if (bank_of[c] >= 0) begin
          for (int r = 0; r < LDPC_ROWS; r++) begin
            if (LDPC_BASE_VALID[r][c]) begin
              at = r * LDPC_MAX_BANKS + bank_of[c];
              count[at] = count[at] - 1;
            end
          end
          at = bank_of[c];
          size[at] = size[at] - 1;
        end
        best = 0;
        best_cost = 0;
        for (int b = 0; b < int'(banks); b++) begin
          worst = 0;
          sum = 0;
          for (int r = 0; r < LDPC_ROWS; r++) begin
            if (LDPC_BASE_VALID[r][c]) begin
              at = r * LDPC_MAX_BANKS + b;
              sum = sum + count[at] * count[at];
              if (count[at] > worst) begin
                worst = count[at];
              end
            end
          end
          cost = worst * 4096 + sum * 64 + size[b];
          if (b == 0 || cost < best_cost) begin
            best = b;
            best_cost = cost;
          end
        end
        bank_of[c] = best;
        for (int r = 0; r < LDPC_ROWS; r++) begin
          if (LDPC_BASE_VALID[r][c]) begin
            at = r * LDPC_MAX_BANKS + best;
            count[at] = count[at] + 1;
          end
        end
        size[best] = size[best] + 1;
      end
    end

    // repair: a column of an overfull row moves to a bank with room in all its rows, or swaps
    // with a column of such a bank
    target = (LDPC_MAX_ROW_DEG - 1 + int'(banks) - 1) / int'(banks);
    for (int sweep = 0; sweep < 16; sweep++) begin
      for (int c = 0; c < LDPC_COLS; c++) begin
        worst = 0;
        for (int r = 0; r < LDPC_ROWS; r++) begin
          if (LDPC_BASE_VALID[r][c] && count[r*LDPC_MAX_BANKS+bank_of[c]] > worst) begin
            worst = count[r*LDPC_MAX_BANKS+bank_of[c]];
          end
        end
        if (worst > target) begin
          for (int d = 0; d < LDPC_COLS; d++) begin
            if (bank_of[d] != bank_of[c] && worst > target) begin
              // trial swap of c and d (d may stand for an empty place when it fits without a swap)
              ok = 1;
              for (int r = 0; r < LDPC_ROWS; r++) begin
                moved = count[r*LDPC_MAX_BANKS+bank_of[d]]
                        + (LDPC_BASE_VALID[r][c] ? 1 : 0) - (LDPC_BASE_VALID[r][d] ? 1 : 0);
                if ((LDPC_BASE_VALID[r][c] || LDPC_BASE_VALID[r][d]) && moved > target) begin
                  ok = 0;
                end
                moved = count[r*LDPC_MAX_BANKS+bank_of[c]]
                        - (LDPC_BASE_VALID[r][c] ? 1 : 0) + (LDPC_BASE_VALID[r][d] ? 1 : 0);
                if (LDPC_BASE_VALID[r][d] && moved > target) begin
                  ok = 0;
                end
              end
              if (ok == 1) begin
                for (int r = 0; r < LDPC_ROWS; r++) begin
                  if (LDPC_BASE_VALID[r][c]) begin
                    at = r * LDPC_MAX_BANKS + bank_of[c];
                    count[at] = count[at] - 1;
                    at = r * LDPC_MAX_BANKS + bank_of[d];
                    count[at] = count[at] + 1;
                  end
                  if (LDPC_BASE_VALID[r][d]) begin
                    at = r * LDPC_MAX_BANKS + bank_of[d];
                    count[at] = count[at] - 1;
                    at = r * LDPC_MAX_BANKS + bank_of[c];
                    count[at] = count[at] + 1;
                  end
                end
                at = bank_of[c];
                bank_of[c] = bank_of[d];
                bank_of[d] = at;
                worst = 0;
              end
            end
          end
        end
      end
    end

    for (int b = 0; b < LDPC_MAX_BANKS; b++) begin
      size[b] = 0;
    end
    for (int c = 0; c < LDPC_COLS; c++) begin
      at = bank_of[c];
      place[c].bank = LDPC_BANK_W'(at);
      place[c].addr = LDPC_ADDR_W'(size[at]);
      size[at] = size[at] + 1;
    end
    return place;
  endfunction

  function automatic int unsigned ldpc_bank_depth(pnf_ldpc_place_t [LDPC_COLS-1:0] place);
    int unsigned depth;
    depth = 1;
    for (int c = 0; c < LDPC_COLS; c++) begin
      if (int'(place[c].addr) + 1 > int'(depth)) begin
        depth = int'(place[c].addr) + 1;
      end
    end
    return depth;
  endfunction

  // issue clocks of a layer: its largest column count in one bank
  function automatic int unsigned ldpc_layer_issues(pnf_ldpc_place_t [LDPC_COLS-1:0] place,
                                                    int unsigned layer);
    int count[LDPC_MAX_BANKS];
    int unsigned issues;
    logic [LDPC_BANK_W-1:0] bank;
    for (int b = 0; b < LDPC_MAX_BANKS; b++) begin
      count[b] = 0;
    end
    for (int k = 0; k < int'(LDPC_ROW_DEG[layer]); k++) begin
      bank = place[LDPC_ROW_COL[layer][k]].bank;
      count[bank] = count[bank] + 1;
    end
    issues = 1;
    for (int b = 0; b < LDPC_MAX_BANKS; b++) begin
      if (count[b] > int'(issues)) begin
        issues = count[b];
      end
    end
    return issues;
  endfunction

  function automatic int unsigned ldpc_max_issues(pnf_ldpc_place_t [LDPC_COLS-1:0] place);
    int unsigned issues;
    int unsigned layer_issues;
    issues = 0;
    for (int r = 0; r < LDPC_ROWS; r++) begin
      layer_issues = ldpc_layer_issues(place, r);
      if (layer_issues > issues) begin
        issues = layer_issues;
      end
    end
    return issues;
  endfunction

  // lane of an issue clock
  // The column shared with the next layer goes in the first issue and the column shared with
  // the previous layer in the last, so that the next layer reads it as late as it can.
  function automatic pnf_ldpc_lane_t ldpc_lane(pnf_ldpc_place_t [LDPC_COLS-1:0] place,
                                               int unsigned issues, int unsigned layer,
                                               int unsigned issue, int unsigned lane);
    pnf_ldpc_lane_t result;
    int unsigned deg;
    int unsigned next_free;
    int at;
    int col;
    int rank;
    int next_layer;
    int last_layer;

    deg = int'(LDPC_ROW_DEG[layer]);
    result = '0;
    next_free = (int'(place[LDPC_ROW_COL[layer][0]].bank) == int'(lane)) ? 1 : 0;
    next_layer = (int'(layer) + 2) % LDPC_ROWS;
    last_layer = (int'(layer) + LDPC_ROWS - 2) % LDPC_ROWS;
    for (int group = 0; group < 3; group++) begin
      for (int k = 0; k < int'(deg); k++) begin
        col = int'(LDPC_ROW_COL[layer][k]);
        if (int'(place[col].bank) == int'(lane)) begin
          // columns that the layer two ahead reads go early, those that the layer two
          // before writes go late
          if (k == 0 || k == int'(deg) - 1) begin
            rank = -1;
          end else if (LDPC_BASE_VALID[last_layer][col]) begin
            rank = 2;
          end else if (LDPC_BASE_VALID[next_layer][col]) begin
            rank = 0;
          end else begin
            rank = 1;
          end
          at = -1;
          if (group == 0 && k == 0) begin
            at = 0;
          end else if (group == 0 && k == int'(deg) - 1) begin
            at = int'(issues) - 1;
          end else if (rank == group) begin
            at = int'(next_free);
            next_free = next_free + 1;
          end
          if (at >= 0 && at == int'(issue)) begin
            result.valid = 1'b1;
            result.col = LDPC_COL_W'(col);
            result.addr = place[col].addr;
            result.shift = LDPC_ROW_SHIFT[layer][k];
            result.unshift = (LDPC_ROW_SHIFT[layer][k] == 0) ? '0 :
                             LDPC_SHIFT_W'(LDPC_Z - int'(LDPC_ROW_SHIFT[layer][k]));
            result.first = 1'b1;
            for (int r = 0; r < int'(layer); r++) begin
              if (LDPC_BASE_VALID[r][col]) begin
                result.first = 1'b0;
              end
            end
          end
        end
      end
    end
    return result;
  endfunction

endpackage
