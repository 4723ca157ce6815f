module pnf_seq_chk
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
#(
  parameter  int unsigned NUM_CE  = RING_NUM_CE,
  localparam int unsigned NUM_LUNS = NUM_CE * LUNS_PER_CE,
  localparam int unsigned NUM_CTX = NUM_LUNS * CTX_PER_LUN,
  localparam int unsigned IDX_W   = $clog2(NUM_CTX)
) (
  input logic clk,
  input logic rst_n,

  input logic            seq_init_done,
  input pnf_entry_table_t [1:0] cfg_entries,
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
  input logic            seq_cfg_mi_req,

  input pnf_seq_ctx_op_t [NUM_CTX-1:0] ctx_op_q,
  input pnf_ctx_state_e  [NUM_CTX-1:0] ctx_state,
  input logic            [NUM_CTX-1:0] ctx_busy,
  input logic            [NUM_CTX-1:0] ctx_evt_taken,
  input logic                          evt_pick,
  input logic            [IDX_W-1:0]   evt_idx,
  input logic            [NUM_LUNS-1:0] lun_suspending,
  input logic            [CLUN_W-1:0]  op_lun_q,
  input logic                          follow_park,
  input logic                          follow_install,
  input logic                          follow_valid_q,
  input logic            [CLUN_W-1:0]  follow_lun_q,
  input logic            [TAG_W-1:0]   follow_tag,
  input logic            [IDX_W-1:0]   follow_free_slot,
  input logic                          handoff_start,
  input logic                          handoff_q,
  input logic            [IDX_W-1:0]   handoff_ctx_q,
  input logic                          arb_valid,
  input logic            [CTX_W-1:0]   arb_ctx,
  input logic            [CTX_W-1:0]   exec_ctx,
  input logic                          exec_abort,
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
  logic             run_target;

  assign idx = exec_ctx[IDX_W-1:0];
  assign mate_idx = idx ^ IDX_W'(2);
  assign run_entry = ctx_op_q[idx].entry;
  assign lun_exempt = (run_entry == EP_SUSPEND) || (run_entry == EP_RESUME) || (run_entry == EP_RESET)
                      || (run_entry == EP_LUN_RESET) || (run_entry == EP_READ_STATUS);
  assign cmd_exempt = (exec_push_byte == NAND_STATUS) || (exec_push_byte == NAND_LUN_STATUS)
                      || (exec_push_byte == 8'hFF);
  assign target_busy = ctx_busy[mate_idx] || ctx_busy[mate_idx^IDX_W'(1)];
  assign run_target = cfg_entries[ctx_op_q[idx].epoch[0]][run_entry].target_scope;

  // handshakes hold their payload
  a_op_hold:
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid && !seq_sched_ready |=> sched_seq_valid && $stable(
    sched_seq_op
  ));
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sched_evt_valid && !sched_seq_evt_ready |=> seq_sched_evt_valid && $stable(
    seq_sched_evt
  ));
  a_dm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dmover_evt_valid && !dmover_seq_evt_ready |=> seq_dmover_evt_valid && $stable(
    seq_dmover_evt
  ));
  a_pbuf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pbuf_valid && !pbuf_seq_ready |=> seq_pbuf_valid && $stable(
    seq_pbuf_req
  ));
  a_phy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phy_valid && !phy_seq_ready |=> seq_phy_valid && $stable(
    seq_phy_cyc
  ));

  // a fetch leaves the next clock of the table port free
  a_fetch_gap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfg_mi_req |=> !seq_cfg_mi_req);

  // nothing is taken before the init resets finish
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sched_ready |-> seq_init_done);

  // every bus cycle of a run carries the epoch and ce of its op
  a_cycle_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_push |-> (exec_push_epoch == ctx_op_q[idx].epoch)
                    && (exec_push_ce == exec_ctx[CTX_W-1:2]));

  // no command but status or reset reaches a lun that another op keeps busy
  a_busy_lun :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_push && (exec_push_type == CYC_CMD) && !cmd_exempt && !lun_exempt
      |-> !ctx_busy[idx^IDX_W'(1)]);
  a_busy_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_push && (exec_push_type == CYC_CMD) && !cmd_exempt && !lun_exempt
      && ((run_entry == EP_READ_ID) || (run_entry == EP_FEATURE)) && run_target
      |-> !target_busy);

  // a finished op leaves its context only through its event
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_done
    a_done_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_state[c] == CTX_DONE) && !ctx_evt_taken[c] |=> (ctx_state[c] == CTX_DONE));
    a_taken_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_evt_taken[c] |-> (ctx_state[c] == CTX_DONE));
  end

  // follow register
  a_follow_behind_suspend :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_park |-> lun_suspending[op_lun_q] && !follow_valid_q);
  a_follow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_valid_q && !follow_install
      |=> follow_valid_q && $stable(
    follow_tag
  ) && $stable(
    follow_lun_q
  ));
  a_follow_install_lun :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_install |-> follow_valid_q && !lun_suspending[follow_lun_q]
                         && (follow_free_slot[IDX_W-1:1] == follow_lun_q)
                         && (ctx_state[follow_free_slot] == CTX_FREE)
                         && ((ctx_state[follow_free_slot^IDX_W'(1)] == CTX_FREE)
                             || (ctx_state[follow_free_slot^IDX_W'(1)] == CTX_PARKED)));

  // suspend bus hold
  logic [TAG_W-1:0] handoff_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_tag_q <= '0;
    end else if (handoff_start) begin
      handoff_tag_q <= follow_tag;
    end
  end

  a_handoff_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_start |-> follow_valid_q && (follow_lun_q == exec_ctx[CTX_W-1:1])
                        && (ctx_op_q[idx].entry == EP_SUSPEND));
  a_handoff_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_q && arb_valid |-> (arb_ctx[IDX_W-1:0] == handoff_ctx_q)
                                 && (ctx_op_q[handoff_ctx_q].tag == handoff_tag_q)
                                 && (ctx_op_q[handoff_ctx_q].entry != EP_SUSPEND));
  a_handoff_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_q |-> !exec_push);

  // a suspend reaches the bus only while its op is held or gone
  a_suspend_held_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_push && (run_entry == EP_SUSPEND) && !exec_abort
      |-> (ctx_state[idx^IDX_W'(1)] == CTX_HOLD) || (ctx_state[idx^IDX_W'(1)] == CTX_FREE));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_hold
    a_hold_from_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_state[c] != CTX_WAIT_RDY) && (ctx_state[c] != CTX_HOLD) |=> (ctx_state[c] != CTX_HOLD));
  end

  // the event of an op waits for an unfinished suspend of its lun
  a_suspend_reports_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_pick && (ctx_op_q[evt_idx].entry != EP_SUSPEND)
      |-> (ctx_op_q[evt_idx^IDX_W'(1)].entry != EP_SUSPEND) || (ctx_state[evt_idx^IDX_W'(1)] == CTX_FREE));

  // data path queues
  a_rdata_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_seq_rdata_valid |-> (exec_outstanding != '0));
  a_word_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_word_done |-> (!dp_wr_valid || dp_wr_fire));
  a_land_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_wr_fire && dp_wr_land |-> !dp_land_pending);
  a_dm_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dp_dm_push |-> !dp_dm_full);

endmodule

bind pnf_seq pnf_seq_chk #(
  .NUM_CE(NUM_CE)
) u_pnf_seq_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .seq_init_done       (seq_init_done),
  .cfg_entries         (cfg_entries),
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
  .seq_cfg_mi_req      (seq_cfg_mi_req),
  .ctx_op_q            (ctx_op_q),
  .ctx_state           (ctx_state),
  .ctx_busy            (ctx_busy),
  .ctx_evt_taken       (ctx_evt_taken),
  .evt_pick            (evt_pick),
  .evt_idx             (evt_idx),
  .lun_suspending      (lun_suspending),
  .op_lun_q            (op_lun_q),
  .follow_park         (follow_park),
  .follow_install      (follow_install),
  .follow_valid_q      (follow_valid_q),
  .follow_lun_q        (follow_lun_q),
  .follow_tag          (follow_q.tag),
  .follow_free_slot    (follow_free_slot),
  .handoff_start       (handoff_start),
  .handoff_q           (handoff_q),
  .handoff_ctx_q       (handoff_ctx_q),
  .arb_valid           (arb_valid),
  .arb_ctx             (arb_ctx),
  .exec_ctx            (exec_ctx),
  .exec_abort          (u_exec.ctx_exec_abort),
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
