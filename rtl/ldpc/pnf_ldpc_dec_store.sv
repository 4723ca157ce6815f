module pnf_ldpc_dec_store
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
#(
  parameter int unsigned CIRC_PER_CLK = 7
) (
  input logic clk,

  input logic                    fill_store_we,
  input logic                    fill_store_par,
  input logic [LDPC_COL_W-1:0]   fill_store_col,
  input pnf_ldpc_llr_col_t       fill_store_wdata,

  input  logic                                      core_store_par,
  input  logic [CIRC_PER_CLK-1:0]                  core_store_re,
  input  logic [CIRC_PER_CLK-1:0][LDPC_ADDR_W-1:0] core_store_raddr,
  output pnf_ldpc_llr_col_t [CIRC_PER_CLK-1:0]     store_core_rdata,
  input  logic [CIRC_PER_CLK-1:0]                  core_store_we,
  input  logic [CIRC_PER_CLK-1:0][LDPC_ADDR_W-1:0] core_store_waddr,
  input  pnf_ldpc_bit_col_t [CIRC_PER_CLK-1:0]     core_store_wdata,

  input  logic                  wb_store_re,
  input  logic                  wb_store_par,
  input  logic [LDPC_COL_W-1:0] wb_store_col,
  output pnf_ldpc_llr_col_t     store_wb_llr,
  output pnf_ldpc_bit_col_t     store_wb_hard
);

  localparam int unsigned BANKS = CIRC_PER_CLK;
  localparam pnf_ldpc_place_t [LDPC_COLS-1:0] PLACE = ldpc_placement(BANKS);
  localparam int unsigned DEPTH = ldpc_bank_depth(PLACE);
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned RAM_DEPTH = 1 << AW;

  pnf_ldpc_place_t fill_place;
  pnf_ldpc_place_t wb_place;
  logic            core_par_q;
  logic            wb_par_q;
  logic [LDPC_BANK_W-1:0] wb_bank_q;

  pnf_ldpc_llr_col_t [BANKS-1:0][1:0] llr_rdata;
  pnf_ldpc_bit_col_t [BANKS-1:0]      hard_rdata;

  assign fill_place = PLACE[fill_store_col];
  assign wb_place = PLACE[wb_store_col];

  always_ff @(posedge clk) begin
    if (core_store_re != '0) begin
      core_par_q <= core_store_par;
    end
    if (wb_store_re) begin
      wb_par_q <= wb_store_par;
      wb_bank_q <= wb_place.bank;
    end
  end

  // The core and the write-back always work on different jobs, so on different halves.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar par = 0; par < 2; par++) begin : g_par
      logic            core_side;
      logic            wb_side;
      logic            llr_re;
      logic [AW-1:0]   raddr;

      assign core_side = core_store_re[bank] && (core_store_par == 1'(par));
      assign wb_side = wb_store_re && (wb_store_par == 1'(par))
                       && (wb_place.bank == LDPC_BANK_W'(bank));
      assign llr_re = core_side || wb_side;
      assign raddr = core_side ? core_store_raddr[bank][AW-1:0] : wb_place.addr[AW-1:0];

      pnf_ram_1r1w #(
        .DEPTH (RAM_DEPTH),
        .WIDTH ($bits(pnf_ldpc_llr_col_t))
      ) u_llr (
        .clk       (clk),
        .ram_we    (fill_store_we && (fill_store_par == 1'(par))
                    && (fill_place.bank == LDPC_BANK_W'(bank))),
        .ram_waddr (fill_place.addr[AW-1:0]),
        .ram_wdata (fill_store_wdata),
        .ram_re    (llr_re),
        .ram_raddr (raddr),
        .ram_rdata (llr_rdata[bank][par])
      );

    end

    // both job places share one decision array per bank, written by the core and read by the
    // write-back, which always work on different places
    pnf_ram_1r1w #(
      .DEPTH (2 * RAM_DEPTH),
      .WIDTH ($bits(pnf_ldpc_bit_col_t))
    ) u_hard (
      .clk       (clk),
      .ram_we    (core_store_we[bank]),
      .ram_waddr ({core_store_par, core_store_waddr[bank][AW-1:0]}),
      .ram_wdata (core_store_wdata[bank]),
      .ram_re    (wb_store_re && (wb_place.bank == LDPC_BANK_W'(bank))),
      .ram_raddr ({wb_store_par, wb_place.addr[AW-1:0]}),
      .ram_rdata (hard_rdata[bank])
    );

    assign store_core_rdata[bank] = llr_rdata[bank][core_par_q];
  end

  assign store_wb_llr = llr_rdata[wb_bank_q][wb_par_q];
  assign store_wb_hard = hard_rdata[wb_bank_q];

endmodule
