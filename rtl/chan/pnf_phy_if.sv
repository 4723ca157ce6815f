module pnf_phy_if
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  input  pnf_profile_t [1:0] cfg_profile,
  input  logic               cfg_wp,

  // bus cycles from the sequencer
  input  logic              seq_phy_valid,
  output logic              phy_seq_ready,
  input  pnf_bus_cyc_t      seq_phy_cyc,
  output logic              phy_seq_rdata_valid,
  output logic [DQ_W-1:0]   phy_seq_rdata,
  output logic [NUM_CE-1:0] phy_seq_rb_n,
  output logic              phy_seq_idle,

  // phy
  output logic [NUM_CE-1:0]  phy_ce_n,
  output logic               phy_cle,
  output logic               phy_ale,
  output logic               phy_we_n,
  output logic               phy_re_n,
  output logic               phy_wp_n,
  output logic               phy_dq_oe,
  output logic [DQ_W-1:0]    phy_dq_out,
  output logic               phy_dq_out_valid,
  input  logic [DQ_W-1:0]    phy_dq_in,
  input  logic               phy_dq_in_valid,
  input  logic [NUM_CE-1:0]  phy_rb_n,
  output logic [EPOCH_W-1:0] phy_epoch,
  output pnf_cyc_type_e      phy_cyc_type,
  output logic [1:0]         phy_phase,
  output logic               phy_phase_start
);
endmodule
