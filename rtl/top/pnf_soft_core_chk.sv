module pnf_soft_core_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic            [NUM_CH-1:0] seq_dmover_evt_valid,
  input logic            [NUM_CH-1:0] dmover_seq_evt_ready,
  // only the kind, buffer, slot and soft flag of an event are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_seq_dm_evt_t [NUM_CH-1:0] seq_dmover_evt,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic             soft_ldpc_comb_done_valid,
  input logic             ldpc_soft_comb_done_ready,
  // only the slot address and kind of a combine result are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_ldpc_result_t soft_ldpc_comb_done
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_SLOTS = NUM_CH * BUFS_PER_CH * SLOTS_PER_PAGE;

  // slots landed by a soft step whose combine read has not ended
  logic [NUM_SLOTS-1:0] pending_q;
  logic [NUM_SLOTS-1:0] landed;
  logic [NUM_SLOTS-1:0] combined;
  logic                 done_fire;

  assign done_fire = soft_ldpc_comb_done_valid && ldpc_soft_comb_done_ready
                     && (soft_ldpc_comb_done.kind == LDPC_COMBINE);

  always_comb begin
    landed = '0;
    combined = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (seq_dmover_evt_valid[ch] && dmover_seq_evt_ready[ch]
          && (seq_dmover_evt[ch].kind == DM_SLOT_LANDED) && seq_dmover_evt[ch].soft_step) begin
        landed[(ch * BUFS_PER_CH + 32'(seq_dmover_evt[ch].buf_id)) * SLOTS_PER_PAGE
               + 32'(seq_dmover_evt[ch].slot)] = 1'b1;
      end
    end
    if (done_fire) begin
      combined[(32'(soft_ldpc_comb_done.ch) * BUFS_PER_CH + 32'(soft_ldpc_comb_done.buf_id))
               * SLOTS_PER_PAGE + 32'(soft_ldpc_comb_done.slot)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~combined) | landed;
    end
  end

  // The next step's data-out overwrites the slot before its landed event, so a landed event over
  // a pending combine means the combine may have read strobe k + 1 instead of strobe k.
  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot
    a_land_over_combine :
    assert property (@(posedge clk) disable iff (!rst_n) landed[i] |-> !pending_q[i] || combined[i])
    else
      $error(
        "soft step landed channel %0d buffer %0d slot %0d before the last combine read it",
        i / (BUFS_PER_CH * SLOTS_PER_PAGE),
        (i / SLOTS_PER_PAGE) % BUFS_PER_CH,
        i % SLOTS_PER_PAGE
      );

    a_combine_of_landed :
    assert property (@(posedge clk) disable iff (!rst_n) combined[i] |-> pending_q[i])
    else
      $error(
        "combine result for channel %0d buffer %0d slot %0d that no soft step landed",
        i / (BUFS_PER_CH * SLOTS_PER_PAGE),
        (i / SLOTS_PER_PAGE) % BUFS_PER_CH,
        i % SLOTS_PER_PAGE
      );
  end

endmodule

bind pnf_core pnf_soft_core_chk #(
  .NUM_CH(NUM_CH)
) u_soft_core_chk (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .seq_dmover_evt_valid     (seq_dmover_evt_valid),
  .dmover_seq_evt_ready     (dmover_seq_evt_ready),
  .seq_dmover_evt           (seq_dmover_evt),
  .soft_ldpc_comb_done_valid(soft_ldpc_comb_done_valid),
  .ldpc_soft_comb_done_ready(ldpc_soft_comb_done_ready),
  .soft_ldpc_comb_done      (soft_ldpc_comb_done)
);
