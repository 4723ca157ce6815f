module pnf_seq_chk
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
#(
  parameter  int unsigned NUM_CE  = RING_NUM_CE,
  localparam int unsigned NUM_CTX = NUM_CE * LUNS_PER_CE * CTX_PER_LUN,
  localparam int unsigned IDX_W   = $clog2(NUM_CTX)
) (
  input logic clk,
  input logic rst_n,

  input logic            seq_init_done,
  input logic            sched_seq_valid,
  input logic            seq_sched_ready,
  input pnf_seq_op_t     sched_seq_op,
  input logic            seq_sched_evt_valid,
  input logic            sched_seq_evt_ready,
  input pnf_seq_evt_t    seq_sched_evt,
  input logic            seq_dmover_evt_valid,
  input logic            dmover_seq_evt_ready,
  input pnf_seq_dm_evt_t seq_dmover_evt,
  input logic            seq_pbuf_valid,
  input logic            pbuf_seq_ready,
  input pnf_pbuf_req_t   seq_pbuf_req,
  input logic            seq_phy_valid,
  input logic            phy_seq_ready,
  input pnf_bus_cyc_t    seq_phy_cyc,
  input logic            phy_seq_rdata_valid,

  input pnf_seq_ctx_op_t [NUM_CTX-1:0] ctx_op_q,
  input pnf_ctx_state_e  [NUM_CTX-1:0] ctx_state,
  input logic            [NUM_CTX-1:0] ctx_busy,
  input logic            [NUM_CTX-1:0] ctx_evt_taken,
  input logic            [CTX_W-1:0]   exec_ctx,
  input logic                          exec_push,
  input pnf_cyc_type_e                 exec_push_type,
  input logic            [CE_W-1:0]    exec_push_ce,
  input logic            [EPOCH_W-1:0] exec_push_epoch,
  input logic            [7:0]         exec_push_byte,
  input logic            [7:0]         exec_outstanding,
  input logic                          dp_word_done,
  input logic                          dp_wr_valid,
  input logic                          dp_wr_fire,
  input logic                          dp_wr_land,
  input logic                          dp_land_pending,
  input logic                          dp_dm_push,
  input logic                          dp_dm_full
);

  logic [IDX_W-1:0] idx;
  logic [IDX_W-1:0] mate_idx;
  pnf_entry_e       run_entry;
  logic             lun_exempt;
  logic             cmd_exempt;
  logic             target_busy;

  assign idx = exec_ctx[IDX_W-1:0];
  assign mate_idx = idx ^ IDX_W'(2);
  assign run_entry = ctx_op_q[idx].entry;
  assign lun_exempt = (run_entry == EP_SUSPEND) || (run_entry == EP_RESUME) || (run_entry == EP_RESET)
                      || (run_entry == EP_LUN_RESET) || (run_entry == EP_READ_STATUS);
  assign cmd_exempt = (exec_push_byte == NAND_STATUS) || (exec_push_byte == NAND_LUN_STATUS)
                      || (exec_push_byte == 8'hFF);
  assign target_busy = ctx_busy[mate_idx] || ctx_busy[mate_idx^IDX_W'(1)];

  // handshakes hold their payload
  a_op_hold: assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid && !seq_sched_ready |=> sched_seq_valid && $stable(sched_seq_op));
  a_evt_hold: assert property (@(posedge clk) disable iff (!rst_n)
      seq_sched_evt_valid && !sched_seq_evt_ready |=> seq_sched_evt_valid && $stable(seq_sched_evt));
  a_dm_hold: assert property (@(posedge clk) disable iff (!rst_n)
      seq_dmover_evt_valid && !dmover_seq_evt_ready |=> seq_dmover_evt_valid && $stable(seq_dmover_evt));
  a_pbuf_hold: assert property (@(posedge clk) disable iff (!rst_n)
      seq_pbuf_valid && !pbuf_seq_ready |=> seq_pbuf_valid && $stable(seq_pbuf_req));
  a_phy_hold: assert property (@(posedge clk) disable iff (!rst_n)
      seq_phy_valid && !phy_seq_ready |=> seq_phy_valid && $stable(seq_phy_cyc));

  // nothing is taken before the init resets finish
  a_ready_after_init: assert property (@(posedge clk) disable iff (!rst_n)
      seq_sched_ready |-> seq_init_done);

  // every bus cycle of a run carries the epoch and ce of its op
  a_cycle_epoch: assert property (@(posedge clk) disable iff (!rst_n)
      exec_push |-> (exec_push_epoch == ctx_op_q[idx].epoch)
                    && (exec_push_ce == exec_ctx[CTX_W-1:2]));

  // no command but status or reset reaches a lun that another op keeps busy
  a_busy_lun: assert property (@(posedge clk) disable iff (!rst_n)
      exec_push && (exec_push_type == CYC_CMD) && !cmd_exempt && !lun_exempt
      |-> !ctx_busy[idx^IDX_W'(1)]);
  a_busy_target: assert property (@(posedge clk) disable iff (!rst_n)
      exec_push && (exec_push_type == CYC_CMD) && !cmd_exempt && !lun_exempt
      && ((run_entry == EP_READ_ID) || (run_entry == EP_FEATURE)) |-> !target_busy);

  // a finished op leaves its context only through its event
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_done
    a_done_held: assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_state[c] == CTX_DONE) && !ctx_evt_taken[c] |=> (ctx_state[c] == CTX_DONE));
    a_taken_once: assert property (@(posedge clk) disable iff (!rst_n)
        ctx_evt_taken[c] |-> (ctx_state[c] == CTX_DONE));
  end

  // data path queues
  a_rdata_expected: assert property (@(posedge clk) disable iff (!rst_n)
      phy_seq_rdata_valid |-> (exec_outstanding != '0));
  a_word_overrun: assert property (@(posedge clk) disable iff (!rst_n)
      dp_word_done |-> (!dp_wr_valid || dp_wr_fire));
  a_land_overrun: assert property (@(posedge clk) disable iff (!rst_n)
      dp_wr_fire && dp_wr_land |-> !dp_land_pending);
  a_dm_overflow: assert property (@(posedge clk) disable iff (!rst_n)
      dp_dm_push |-> !dp_dm_full);

endmodule

bind pnf_seq pnf_seq_chk #(
  .NUM_CE(NUM_CE)
) u_pnf_seq_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .seq_init_done       (seq_init_done),
  .sched_seq_valid     (sched_seq_valid),
  .seq_sched_ready     (seq_sched_ready),
  .sched_seq_op        (sched_seq_op),
  .seq_sched_evt_valid (seq_sched_evt_valid),
  .sched_seq_evt_ready (sched_seq_evt_ready),
  .seq_sched_evt       (seq_sched_evt),
  .seq_dmover_evt_valid(seq_dmover_evt_valid),
  .dmover_seq_evt_ready(dmover_seq_evt_ready),
  .seq_dmover_evt      (seq_dmover_evt),
  .seq_pbuf_valid      (seq_pbuf_valid),
  .pbuf_seq_ready      (pbuf_seq_ready),
  .seq_pbuf_req        (seq_pbuf_req),
  .seq_phy_valid       (seq_phy_valid),
  .phy_seq_ready       (phy_seq_ready),
  .seq_phy_cyc         (seq_phy_cyc),
  .phy_seq_rdata_valid (phy_seq_rdata_valid),
  .ctx_op_q            (ctx_op_q),
  .ctx_state           (ctx_state),
  .ctx_busy            (ctx_busy),
  .ctx_evt_taken       (ctx_evt_taken),
  .exec_ctx            (exec_ctx),
  .exec_push           (u_exec.cyc_push),
  .exec_push_type      (u_exec.cyc_in.ctype),
  .exec_push_ce        (u_exec.cyc_in.ce),
  .exec_push_epoch     (u_exec.cyc_in.epoch),
  .exec_push_byte      (u_exec.cyc_in.data[7:0]),
  .exec_outstanding    (u_exec.outstanding_q),
  .dp_word_done        (u_dp.exec_dp_rdata_valid && !u_dp.din_q && u_dp.word_done),
  .dp_wr_valid         (u_dp.wr_valid_q),
  .dp_wr_fire          (u_dp.wr_fire),
  .dp_wr_land          (u_dp.wr_land_q),
  .dp_land_pending     (u_dp.land_pending_q),
  .dp_dm_push          (u_dp.dm_push),
  .dp_dm_full          (u_dp.dm_full)
);
