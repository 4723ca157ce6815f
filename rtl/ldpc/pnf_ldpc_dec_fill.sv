// channel values gathered into columns of 144 for the store
module pnf_ldpc_dec_fill
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic ctl_fill_start,
  output logic fill_ctl_done,

  input  logic                                       llr_fill_valid,
  input  logic [LDPC_LOAD_BITS-1:0][LDPC_LLR_W-1:0] llr_fill_llr,

  output logic                  fill_store_we,
  output logic [LDPC_COL_W-1:0] fill_store_col,
  output pnf_ldpc_llr_col_t     fill_store_wdata
);

  // positions move in steps of 16 values, the largest common divisor of 64 and 144
  localparam int unsigned UNIT = 16;
  localparam int unsigned CHUNK_UNITS = LDPC_LOAD_BITS / UNIT;
  localparam int unsigned COL_UNITS = LDPC_Z / UNIT;
  localparam int unsigned HOLD = LDPC_Z + LDPC_LOAD_BITS;
  localparam int unsigned COUNT_W = 4;

  logic [HOLD-1:0][LDPC_LLR_W-1:0] hold_q;
  logic [HOLD-1:0][LDPC_LLR_W-1:0] full;
  logic [COUNT_W-1:0]              count_q;
  logic                            emit;
  logic [LDPC_COL_W-1:0]           col_q;
  logic                            last_q;

  assign emit = llr_fill_valid && (count_q + COUNT_W'(CHUNK_UNITS) >= COUNT_W'(COL_UNITS));

  always_comb begin
    full = hold_q;
    for (int unit = 0; unit < int'(COL_UNITS); unit++) begin
      if (count_q == COUNT_W'(unit)) begin
        for (int m = 0; m < int'(LDPC_LOAD_BITS); m++) begin
          full[unit*UNIT+m] = llr_fill_llr[m];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      col_q <= '0;
      fill_store_we <= 1'b0;
      last_q <= 1'b0;
      fill_ctl_done <= 1'b0;
    end else begin
      fill_store_we <= emit;
      fill_ctl_done <= fill_store_we && last_q;
      if (ctl_fill_start) begin
        count_q <= '0;
        col_q <= '0;
        last_q <= 1'b0;
      end else if (llr_fill_valid) begin
        if (emit) begin
          count_q <= count_q + COUNT_W'(CHUNK_UNITS) - COUNT_W'(COL_UNITS);
          col_q <= col_q + 1'b1;
          last_q <= (col_q == LDPC_COL_W'(LDPC_COLS - 1));
        end else begin
          count_q <= count_q + COUNT_W'(CHUNK_UNITS);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (llr_fill_valid) begin
      if (emit) begin
        hold_q <= '0;
        for (int m = 0; m < int'(LDPC_LOAD_BITS); m++) begin
          hold_q[m] <= full[LDPC_Z+m];
        end
      end else begin
        hold_q <= full;
      end
    end
    if (emit) begin
      fill_store_col <= col_q;
      fill_store_wdata <= full[LDPC_Z-1:0];
    end
  end

endmodule
