module pnf_phy_if_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic              cfg_wp,
  input logic              seq_phy_valid,
  input logic              phy_seq_ready,
  input pnf_bus_cyc_t      seq_phy_cyc,
  input logic              phy_seq_rdata_valid,
  input logic [NUM_CE-1:0] phy_seq_rb_n,
  input logic              phy_seq_idle,

  input logic [NUM_CE-1:0] phy_ce_n,
  input logic              phy_cle,
  input logic              phy_ale,
  input logic              phy_we_n,
  input logic              phy_re_n,
  input logic              phy_wp_n,
  input logic              phy_dq_oe,
  input logic              phy_dq_out_valid,
  input logic              phy_dq_in_valid,
  input logic [NUM_CE-1:0] phy_rb_n,
  input pnf_cyc_type_e     phy_cyc_type,
  input logic [1:0]        phy_phase,
  input logic              phy_phase_start
);

  logic        open_q;
  logic        read_cycle_start;
  logic [15:0] words_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // words the phy still owes
  assign read_cycle_start = phy_phase_start && (phy_phase == 2'd0)
      && (phy_cyc_type == CYC_DOUT || phy_cyc_type == CYC_STAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_owed_q <= '0;
    end else begin
      words_owed_q <= words_owed_q + 16'(read_cycle_start) - 16'(phy_dq_in_valid);
    end
  end

  // intake handshake
  a_cyc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_phy_valid && !phy_seq_ready |=> seq_phy_valid && $stable(
    seq_phy_cyc
  ));
  a_closed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q |-> !phy_seq_ready);

  // pins
  a_one_ce :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(~phy_ce_n));
  a_idle_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cyc_type == CYC_IDLE |-> !phy_cle && !phy_ale && phy_we_n && phy_re_n && !phy_dq_oe);
  a_unqueued_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_seq_idle |-> phy_ce_n == '1 && phy_cyc_type == CYC_IDLE && !phy_phase_start);
  a_din_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_dq_out_valid |-> phy_cyc_type == CYC_DIN && phy_phase_start && phy_phase == 2'd0);
  a_phase_moves_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
    phy_phase
  ) |-> phy_phase_start || phy_cyc_type == CYC_IDLE);
  a_wp :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> phy_wp_n == !$past(cfg_wp));

  // returning words and ready/busy
  a_rdata_delay :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> phy_seq_rdata_valid == $past(
    phy_dq_in_valid
  ));
  a_rb_delay :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> phy_seq_rb_n == $past(phy_rb_n));
  a_no_unasked_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_dq_in_valid |-> words_owed_q != '0 || read_cycle_start);

endmodule

bind pnf_phy_if pnf_phy_if_chk #(
  .NUM_CE(NUM_CE)
) u_phy_if_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .cfg_wp             (cfg_wp),
  .seq_phy_valid      (seq_phy_valid),
  .phy_seq_ready      (phy_seq_ready),
  .seq_phy_cyc        (seq_phy_cyc),
  .phy_seq_rdata_valid(phy_seq_rdata_valid),
  .phy_seq_rb_n       (phy_seq_rb_n),
  .phy_seq_idle       (phy_seq_idle),
  .phy_ce_n           (phy_ce_n),
  .phy_cle            (phy_cle),
  .phy_ale            (phy_ale),
  .phy_we_n           (phy_we_n),
  .phy_re_n           (phy_re_n),
  .phy_wp_n           (phy_wp_n),
  .phy_dq_oe          (phy_dq_oe),
  .phy_dq_out_valid   (phy_dq_out_valid),
  .phy_dq_in_valid    (phy_dq_in_valid),
  .phy_rb_n           (phy_rb_n),
  .phy_cyc_type       (phy_cyc_type),
  .phy_phase          (phy_phase),
  .phy_phase_start    (phy_phase_start)
);
