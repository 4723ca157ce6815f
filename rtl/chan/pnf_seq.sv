module pnf_seq
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  // configuration
  input  logic                   cfg_init_done,
  input  pnf_profile_t     [1:0] cfg_profile,
  input  pnf_entry_table_t [1:0] cfg_entries,
  input  logic [NUM_CE-1:0]      cfg_ce_enable,
  output logic                   seq_cfg_mi_req,
  output logic                   seq_cfg_mi_bank,
  output logic [SEQ_PC_W-1:0]    seq_cfg_mi_pc,
  input  logic [31:0]            cfg_seq_mi_data,
  output logic                   seq_cfg_retry_req,
  output logic                   seq_cfg_retry_soft,
  output logic                   seq_cfg_retry_bank,
  output logic [CLUN_W-1:0]      seq_cfg_retry_lun,
  output logic [RETRY_STEP_W-1:0] seq_cfg_retry_step,
  input  logic [31:0]            cfg_seq_retry_data,

  // scheduler
  output logic         seq_init_done,
  input  logic         sched_seq_valid,
  output logic         seq_sched_ready,
  input  pnf_seq_op_t  sched_seq_op,
  output logic         seq_sched_evt_valid,
  input  logic         sched_seq_evt_ready,
  output pnf_seq_evt_t seq_sched_evt,

  // data mover
  output logic            seq_dmover_evt_valid,
  input  logic            dmover_seq_evt_ready,
  output pnf_seq_dm_evt_t seq_dmover_evt,

  // page buffer, nand side
  output logic                 seq_pbuf_valid,
  input  logic                 pbuf_seq_ready,
  output pnf_pbuf_req_t        seq_pbuf_req,
  input  logic                 pbuf_seq_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_seq_rdata,

  // timing and phy interface
  output logic              seq_phy_valid,
  input  logic              phy_seq_ready,
  output pnf_bus_cyc_t      seq_phy_cyc,
  input  logic              phy_seq_rdata_valid,
  input  logic [DQ_W-1:0]   phy_seq_rdata,
  input  logic [NUM_CE-1:0] phy_seq_rb_n,
  input  logic              phy_seq_idle
);

  localparam int unsigned NUM_LUNS = NUM_CE * LUNS_PER_CE;
  localparam int unsigned NUM_CTX = NUM_LUNS * CTX_PER_LUN;
  localparam int unsigned IDX_W = $clog2(NUM_CTX);
  localparam int unsigned CTX_PER_CE = LUNS_PER_CE * CTX_PER_LUN;

  // context array
  pnf_seq_ctx_op_t  [NUM_CTX-1:0] ctx_op_q;
  pnf_ctx_state_e   [NUM_CTX-1:0] ctx_state;
  pnf_seq_ctx_dyn_t [NUM_CTX-1:0] ctx_dyn;
  pnf_seq_evt_e     [NUM_CTX-1:0] ctx_evt_kind;
  pnf_status_e      [NUM_CTX-1:0] ctx_evt_status;
  logic             [NUM_CTX-1:0] ctx_req_short;
  logic             [NUM_CTX-1:0] ctx_req_long;
  logic             [NUM_CTX-1:0] ctx_req_poll;
  logic             [NUM_CTX-1:0] ctx_busy;
  logic             [NUM_CTX-1:0] ctx_abort_pending;
  logic             [NUM_CTX-1:0] ctx_free;
  logic             [NUM_CTX-1:0] ctx_done;
  logic             [NUM_CTX-1:0] ctx_other_quiet;
  logic             [NUM_CTX-1:0] ctx_suspend;
  logic             [NUM_CTX-1:0] ctx_install;
  logic             [NUM_CTX-1:0] ctx_abort_set;
  logic             [NUM_CTX-1:0] ctx_hold_set;
  logic             [NUM_CTX-1:0] ctx_park_set;
  logic             [NUM_CTX-1:0] ctx_wake_set;
  logic             [NUM_CTX-1:0] ctx_armed;
  logic             [NUM_CTX-1:0] ctx_arm_go;
  logic             [NUM_CTX-1:0] ctx_arm_end;
  logic             [NUM_CTX-1:0] ctx_evt_wait;
  logic             [NUM_CTX-1:0] ctx_grant;
  logic             [NUM_CTX-1:0] ctx_wb;
  logic             [NUM_CTX-1:0] ctx_positioned_clear;
  logic             [NUM_CTX-1:0] ctx_ready_seen;
  logic             [NUM_CTX-1:0] ctx_evt_taken;
  logic             [NUM_LUNS-1:0] lun_busy;
  logic             [NUM_LUNS-1:0] lun_suspending;

  // executor interface
  logic             exec_free;
  logic             exec_idle;
  logic [CTX_W-1:0] exec_ctx;
  logic             exec_ready_seen;
  logic             exec_wb_valid;
  pnf_seq_wb_t      exec_wb;
  logic             arb_valid;
  logic [CTX_W-1:0] arb_ctx;
  logic             arb_poll;
  logic             short_waiting;
  logic             exec_chunk_end;
  logic [IDX_W-1:0] exec_idx;

  assign exec_idx = exec_ctx[IDX_W-1:0];

  // initialization resets
  typedef enum logic [1:0] {
    INIT_WAIT_CFG,
    INIT_ISSUE,
    INIT_WAIT_IDLE,
    INIT_DONE
  } init_state_e;

  init_state_e       init_q;
  logic [CE_W:0]     init_ce_q;
  logic [MAX_CE-1:0] ce_enable;
  logic              init_ce_last;
  logic              init_ce_on;
  logic              init_inject;
  logic              op_valid_q;
  logic              op_leave;

  assign ce_enable = MAX_CE'(cfg_ce_enable);
  assign init_ce_last = (init_ce_q == (CE_W + 1)'(NUM_CE));
  assign init_ce_on = ce_enable[init_ce_q[CE_W-1:0]];
  assign init_inject = (init_q == INIT_ISSUE) && !op_valid_q && !init_ce_last && init_ce_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= INIT_WAIT_CFG;
      init_ce_q <= '0;
    end else begin
      if ((init_q == INIT_WAIT_CFG) && cfg_init_done) begin
        init_q <= INIT_ISSUE;
      end
      if ((init_q == INIT_ISSUE) && !init_ce_last && (init_inject || !init_ce_on)) begin
        init_ce_q <= init_ce_q + 1'b1;
      end
      if ((init_q == INIT_ISSUE) && init_ce_last) begin
        init_q <= INIT_WAIT_IDLE;
      end
      if ((init_q == INIT_WAIT_IDLE) && !op_valid_q && (&ctx_free)) begin
        init_q <= INIT_DONE;
      end
    end
  end

  assign seq_init_done = (init_q == INIT_DONE);

  // op register
  pnf_seq_ctx_op_t   op_q;
  pnf_seq_ctx_op_t   accept_op;
  pnf_seq_ctx_op_t   init_op;
  logic [CLUN_W-1:0] op_lun_q;
  logic [3:0]        accept_page_bits;
  logic [4:0]        accept_block_bits;
  logic              accept;

  // the register is free again in the clock its op leaves, so one op per clock gets in
  assign seq_sched_ready = seq_init_done && (!op_valid_q || op_leave);
  assign accept = sched_seq_valid && seq_sched_ready;
  assign accept_page_bits = cfg_profile[sched_seq_op.epoch[0]].page_bits;
  assign accept_block_bits = cfg_profile[sched_seq_op.epoch[0]].block_bits;

  logic accept_pair;

  assign accept_pair = sched_seq_op.pair_valid
                       && ((sched_seq_op.entry == EP_READ) || (sched_seq_op.entry == EP_PROGRAM)
                           || (sched_seq_op.entry == EP_ERASE));

  always_comb begin
    accept_op = '{
        tag: sched_seq_op.tag,
        entry: sched_seq_op.entry,
        epoch: sched_seq_op.epoch,
        row: row_address(sched_seq_op.lun[0], sched_seq_op.block, sched_seq_op.page,
                         accept_page_bits, accept_block_bits),
        buf_id: sched_seq_op.buf_id,
        scramble: sched_seq_op.scramble,
        internal: 1'b0,
        feat_addr: sched_seq_op.feat_addr,
        feat_param: sched_seq_op.feat_param,
        retry_step: sched_seq_op.retry_step,
        soft_step: sched_seq_op.soft_step,
        withdraw: sched_seq_op.withdraw,
        withdraw_timeout: sched_seq_op.withdraw_timeout,
        slot_mask: sched_seq_op.slot_mask,
        pair: accept_pair,
        pair_tag: sched_seq_op.pair_tag,
        pair_row: row_address(sched_seq_op.lun[0], sched_seq_op.pair_block, sched_seq_op.page,
                              accept_page_bits, accept_block_bits),
        pair_buf_id: sched_seq_op.pair_buf_id
    };
    init_op = '0;
    init_op.entry = EP_RESET;
    init_op.internal = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_q <= '0;
      op_lun_q <= '0;
    end else begin
      if (op_leave) begin
        op_valid_q <= 1'b0;
      end
      if (init_inject) begin
        op_valid_q <= 1'b1;
        op_lun_q <= {init_ce_q[CE_W-1:0], 1'b0};
        op_q <= init_op;
      end
      if (accept) begin
        op_valid_q <= 1'b1;
        op_lun_q <= sched_seq_op.lun;
        op_q <= accept_op;
      end
    end
  end

  // op waiting behind a suspend of its lun
  logic              follow_valid_q;
  pnf_seq_ctx_op_t   follow_q;
  logic [CLUN_W-1:0] follow_lun_q;
  logic [IDX_W-1:0]  follow_slot0;
  logic [IDX_W-1:0]  follow_slot1;
  logic [IDX_W-1:0]  follow_free_slot;
  logic              follow_install;
  logic              follow_park;

  assign follow_slot0 = IDX_W'({follow_lun_q, 1'b0});
  assign follow_slot1 = IDX_W'({follow_lun_q, 1'b1});
  assign follow_free_slot = ctx_free[follow_slot0] ? follow_slot0 : follow_slot1;
  // the other context must be free or parked, so a read never overtakes the
  // status read of an op that finished before its suspend took effect
  assign follow_install = follow_valid_q && !lun_suspending[follow_lun_q]
                          && (ctx_free[follow_slot0] || ctx_free[follow_slot1])
                          && ctx_other_quiet[follow_free_slot];

  // dispatch into a context
  pnf_entry_t       op_entry;
  logic             op_reset;
  logic             op_special;
  logic [IDX_W-1:0] slot0;
  logic [IDX_W-1:0] slot1;
  logic [IDX_W-1:0] mate0;
  logic [IDX_W-1:0] mate1;
  logic [IDX_W-1:0] free_slot;
  logic             any_free;
  logic             affected_quiet;
  logic             modify_ok;
  logic             install;
  logic             install_reset;
  logic             install_suspend;
  logic             install_other;
  logic [IDX_W-1:0] install_slot;

  assign op_entry = cfg_entries[op_q.epoch[0]][op_q.entry];
  assign op_reset = (op_q.entry == EP_RESET) || (op_q.entry == EP_LUN_RESET);
  assign op_special = op_reset || (op_q.entry == EP_SUSPEND) || (op_q.entry == EP_RESUME);
  assign slot0 = IDX_W'({op_lun_q, 1'b0});
  assign slot1 = IDX_W'({op_lun_q, 1'b1});
  assign mate0 = IDX_W'({op_lun_q ^ CLUN_W'(1), 1'b0});
  assign mate1 = IDX_W'({op_lun_q ^ CLUN_W'(1), 1'b1});
  assign any_free = ctx_free[slot0] || ctx_free[slot1];
  assign free_slot = ctx_free[slot0] ? slot0 : slot1;
  assign affected_quiet = ctx_free[slot0] && ctx_free[slot1]
                          && (!op_entry.target_scope || (ctx_free[mate0] && ctx_free[mate1]));

  // a context the arbiter is granting this clock is never changed by dispatch
  assign modify_ok = !arb_valid;

  assign install_reset = op_valid_q && op_reset && affected_quiet;
  assign install_suspend = op_valid_q && (op_q.entry == EP_SUSPEND) && any_free;
  assign install_other = op_valid_q && !op_special && any_free && !lun_suspending[op_lun_q];
  assign install = (install_reset || install_suspend || install_other
                    || (op_valid_q && (op_q.entry == EP_RESUME) && any_free)) && !follow_install;
  assign follow_park = op_valid_q && !op_special && lun_suspending[op_lun_q] && !follow_valid_q;
  assign op_leave = install || follow_park;
  assign install_slot = op_reset ? slot0 : free_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_valid_q <= 1'b0;
      follow_q <= '0;
      follow_lun_q <= '0;
    end else begin
      if (follow_install) begin
        follow_valid_q <= 1'b0;
      end
      if (follow_park) begin
        follow_valid_q <= 1'b1;
        follow_q <= op_q;
        follow_lun_q <= op_lun_q;
      end
    end
  end

  always_comb begin
    ctx_abort_set = '0;
    ctx_abort_set[slot0] = op_valid_q && op_reset && modify_ok;
    ctx_abort_set[slot1] = op_valid_q && op_reset && modify_ok;
    ctx_abort_set[mate0] = op_valid_q && op_reset && modify_ok && op_entry.target_scope;
    ctx_abort_set[mate1] = op_valid_q && op_reset && modify_ok && op_entry.target_scope;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_op_q <= '0;
    end else begin
      if (install) begin
        ctx_op_q[install_slot] <= op_q;
      end
      if (follow_install) begin
        ctx_op_q[follow_free_slot] <= follow_q;
      end
    end
  end

  // entry of the op being installed
  // a reset never waits behind a suspend, so the scope of a following op is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_entry_t          follow_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                install_entry_valid;
  logic                install_withdraw;
  logic                install_withdraw_timeout;
  logic                install_entry_armed;
  logic [SEQ_PC_W-1:0] install_entry_pc;

  assign follow_entry = cfg_entries[follow_q.epoch[0]][follow_q.entry];
  assign install_entry_valid = follow_install ? follow_entry.valid : op_entry.valid;
  assign install_entry_armed = !follow_install && (op_q.entry == EP_SUSPEND);
  assign install_entry_pc = follow_install ? follow_entry.pc : op_entry.pc;
  // a withdrawn soft step ends in the clock it is installed and never asks for the bus
  assign install_withdraw = follow_install ? follow_q.withdraw : op_q.withdraw;
  assign install_withdraw_timeout = follow_install ? follow_q.withdraw_timeout : op_q.withdraw_timeout;

  // suspend and resume act on the other context of the lun
  logic wb_done;

  assign wb_done = exec_wb_valid && (exec_wb.state == CTX_DONE);

  always_comb begin
    ctx_park_set = '0;
    ctx_wake_set = '0;
    ctx_park_set[exec_idx ^ IDX_W'(1)] = wb_done && (exec_wb.evt_kind == EVT_SUSPENDED);
    ctx_wake_set[exec_idx ^ IDX_W'(1)] = wb_done && ((exec_wb.evt_kind == EVT_NOT_SUSPENDED)
                                                     || (exec_wb.evt_kind == EVT_RESUMED));
  end

  // contexts
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign ctx_grant[c] = arb_valid && (arb_ctx == CTX_W'(c));
    assign ctx_wb[c] = exec_wb_valid && (exec_ctx == CTX_W'(c));
    // another lun or context on the same ce moves the die's column pointer
    assign ctx_positioned_clear[c] = arb_valid && (arb_ctx != CTX_W'(c))
                                     && (arb_ctx[CTX_W-1:2] == CE_W'(c / CTX_PER_CE));
    assign ctx_ready_seen[c] = exec_ready_seen && (exec_ctx == CTX_W'(c));
    assign ctx_free[c] = (ctx_state[c] == CTX_FREE);
    assign ctx_done[c] = (ctx_state[c] == CTX_DONE);
    assign ctx_other_quiet[c] = (ctx_state[c^1] == CTX_FREE) || (ctx_state[c^1] == CTX_PARKED);
    assign ctx_install[c] = (install && (install_slot == IDX_W'(c)))
                            || (follow_install && (follow_free_slot == IDX_W'(c)));
    assign ctx_suspend[c] = (ctx_op_q[c].entry == EP_SUSPEND);

    // An armed suspend touches the bus only once its op sits in the busy wait
    // after t_wb, so its cycles never land inside the op's own sequence. An op
    // that ends first, or has already reported its end, answers the suspend
    // without any bus cycle.
    assign ctx_armed[c] = (ctx_state[c] == CTX_ARMED);
    assign ctx_arm_go[c] = ctx_armed[c] && modify_ok && (ctx_state[c^1] == CTX_WAIT_RDY);
    assign ctx_arm_end[c] = ctx_armed[c] && ((ctx_state[c^1] == CTX_DONE) || (ctx_state[c^1] == CTX_FREE));

    // a free context still holds the status of whatever op it ran last
    pnf_status_e arm_status;

    assign arm_status = ctx_free[c^1] ? ST_SUCCESS : ctx_evt_status[c^1];
    assign ctx_hold_set[c] = ctx_arm_go[c^1] && (ctx_state[c] == CTX_WAIT_RDY);

    // the suspend reports before the op it names
    assign ctx_evt_wait[c] = !ctx_suspend[c] && ctx_suspend[c^1] && !ctx_free[c^1];

    pnf_seq_ctx u_ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctx_install         (ctx_install[c]),
      .ctx_install_invalid (!install_entry_valid),
      .ctx_install_armed   (install_entry_armed),
      .ctx_install_pc      (install_entry_pc),
      .ctx_install_withdraw(install_withdraw),
      .ctx_install_withdraw_timeout(install_withdraw_timeout),
      .ctx_abort_set       (ctx_abort_set[c]),
      .ctx_hold_set        (ctx_hold_set[c]),
      .ctx_park_set        (ctx_park_set[c]),
      .ctx_wake_set        (ctx_wake_set[c]),
      .ctx_arm_go          (ctx_arm_go[c]),
      .ctx_arm_end         (ctx_arm_end[c]),
      .ctx_arm_status      (arm_status),
      .ctx_arm_nand_status (ctx_dyn[c^1].nand_status),
      .ctx_grant           (ctx_grant[c]),
      .exec_wb_valid       (ctx_wb[c]),
      .exec_wb             (exec_wb),
      .ctx_positioned_clear(ctx_positioned_clear[c]),
      .ctx_ready_seen      (ctx_ready_seen[c]),
      .ctx_evt_taken       (ctx_evt_taken[c]),
      .rb_n                (phy_seq_rb_n[c/CTX_PER_CE]),
      .mate_busy           (lun_busy[(c/CTX_PER_LUN)^1]),
      .ctx_state           (ctx_state[c]),
      .ctx_req_short       (ctx_req_short[c]),
      .ctx_req_long        (ctx_req_long[c]),
      .ctx_req_poll        (ctx_req_poll[c]),
      .ctx_busy            (ctx_busy[c]),
      .ctx_abort_pending   (ctx_abort_pending[c]),
      .ctx_dyn             (ctx_dyn[c]),
      .ctx_evt_kind        (ctx_evt_kind[c]),
      .ctx_evt_status      (ctx_evt_status[c])
    );
  end

  for (genvar l = 0; l < NUM_LUNS; l++) begin : g_lun
    assign lun_busy[l] = ctx_busy[2*l] | ctx_busy[2*l+1];
    assign lun_suspending[l] = (ctx_suspend[2*l] && !ctx_free[2*l])
                               || (ctx_suspend[2*l+1] && !ctx_free[2*l+1]);
  end

  // bus hold from a confirmed suspension to the read behind it
  logic             handoff_q;
  logic [IDX_W-1:0] handoff_ctx_q;
  logic             handoff_start;
  logic             handoff_end;

  assign handoff_start = wb_done && (exec_wb.evt_kind == EVT_SUSPENDED) && follow_valid_q
                         && (follow_lun_q == exec_ctx[CTX_W-1:1]);
  // the release clock of a suspend that starts the hold already belongs to it
  assign exec_idle = exec_free && !handoff_start;
  assign handoff_end = handoff_q && (ctx_grant[handoff_ctx_q]
                                     || (!follow_valid_q && !ctx_req_short[handoff_ctx_q]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_q <= 1'b0;
      handoff_ctx_q <= '0;
    end else begin
      if (handoff_end) begin
        handoff_q <= 1'b0;
      end
      if (handoff_start) begin
        handoff_q <= 1'b1;
        handoff_ctx_q <= exec_idx;
      end
    end
  end

  // segment arbiter
  logic [NUM_CTX-1:0] short_req;
  logic [NUM_CTX-1:0] urgent_req;
  logic               urgent_any;
  logic [IDX_W-1:0]   short_ptr_q;
  logic [IDX_W-1:0]   short_idx;
  logic               short_any;
  logic [IDX_W-1:0]   long_ptr_q;
  logic [IDX_W-1:0]   long_idx;
  logic               long_any;
  logic               pick_long;
  logic [2:0]         starve_q;
  logic               normal_grant;
  logic               poll_credit_q;
  logic               poll_ok;
  logic               command_any;
  logic [NUM_CTX-1:0] long_started;
  logic [NUM_CTX-1:0] long_candidates;

  // a lun waiting for its suspension goes ahead of every other segment
  assign urgent_req = (ctx_req_short | ctx_req_poll) & ctx_suspend;
  assign urgent_any = |urgent_req;
  assign poll_ok = poll_credit_q || !long_any;
  assign short_req = urgent_any ? urgent_req : (ctx_req_short | (ctx_req_poll & {NUM_CTX{poll_ok}}));

  pnf_seq_rr #(
    .N(NUM_CTX)
  ) u_rr_short (
    .rr_req(short_req),
    .rr_ptr(short_ptr_q),
    .rr_any(short_any),
    .rr_idx(short_idx)
  );

  // a transfer that has moved part of its page finishes before another one starts
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_long
    assign long_started[c] = ctx_req_long[c] && (ctx_dyn[c].pos != '0);
  end

  assign long_candidates = (|long_started) ? long_started : ctx_req_long;

  pnf_seq_rr #(
    .N(NUM_CTX)
  ) u_rr_long (
    .rr_req(long_candidates),
    .rr_ptr(long_ptr_q),
    .rr_any(long_any),
    .rr_idx(long_idx)
  );

  assign pick_long = long_any && !urgent_any && (!short_any || (starve_q >= 3'(STARVE_LIMIT)));
  assign normal_grant = exec_idle && !handoff_q && (short_any || long_any);
  assign arb_valid = normal_grant || (exec_idle && handoff_q && ctx_req_short[handoff_ctx_q]);
  assign arb_ctx = CTX_W'(handoff_q ? handoff_ctx_q : (pick_long ? long_idx : short_idx));
  assign arb_poll = !handoff_q && !pick_long && ctx_req_poll[short_idx];
  // a busy poll cuts a data chunk only with the credit, so polls cannot crowd out data transfers
  assign command_any = |(ctx_req_short | urgent_req);
  assign short_waiting = command_any || handoff_q || ((|ctx_req_poll) && poll_credit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_ptr_q <= '0;
      long_ptr_q <= '0;
      starve_q <= '0;
      poll_credit_q <= 1'b1;
    end else begin
      if (normal_grant && arb_poll && !urgent_any) begin
        poll_credit_q <= 1'b0;
      end
      if (exec_chunk_end) begin
        poll_credit_q <= 1'b1;
      end
      if (normal_grant && pick_long) begin
        long_ptr_q <= long_idx + 1'b1;
        starve_q <= '0;
      end
      if (normal_grant && !pick_long) begin
        short_ptr_q <= short_idx + 1'b1;
      end
      if (normal_grant && !pick_long && long_any && (starve_q != 3'(STARVE_LIMIT))) begin
        starve_q <= starve_q + 3'd1;
      end
    end
  end

  // executor and data path
  logic                      exec_dp_rdata_valid;
  logic                      exec_dp_start;
  logic                      exec_dp_din;
  logic                      exec_dp_restore;
  pnf_seq_pos_t              exec_dp_pos;
  logic [SLOTS_PER_PAGE-1:0] exec_dp_mask;
  logic [31:0]               exec_dp_scram;
  logic [TAG_W-1:0]          exec_dp_tag;
  logic                      exec_dp_buf_id;
  logic                      exec_dp_soft_step;
  logic                      exec_dp_strobe0;
  logic [ROW_W-1:0]          exec_dp_row;
  logic                      exec_dp_scramble;
  logic                      exec_dp_stop;
  logic                      exec_dp_beat_take;
  logic                      dp_exec_beat_valid;
  logic [DQ_W-1:0]           dp_exec_beat;
  logic                      dp_exec_idle;
  logic                      dp_exec_dm_space;
  logic [31:0]               dp_exec_scram;
  logic                      evt_dm_valid;
  logic                      dm_evt_ready;
  pnf_seq_dm_evt_t           evt_dm;

  pnf_seq_exec u_exec (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_profile         (cfg_profile),
    .cfg_entries         (cfg_entries),
    .seq_cfg_mi_req      (seq_cfg_mi_req),
    .seq_cfg_mi_bank     (seq_cfg_mi_bank),
    .seq_cfg_mi_pc       (seq_cfg_mi_pc),
    .cfg_seq_mi_data     (cfg_seq_mi_data),
    .seq_cfg_retry_req   (seq_cfg_retry_req),
    .seq_cfg_retry_soft  (seq_cfg_retry_soft),
    .seq_cfg_retry_bank  (seq_cfg_retry_bank),
    .seq_cfg_retry_lun   (seq_cfg_retry_lun),
    .seq_cfg_retry_step  (seq_cfg_retry_step),
    .cfg_seq_retry_data  (cfg_seq_retry_data),
    .exec_idle           (exec_free),
    .arb_exec_valid      (arb_valid),
    .arb_exec_ctx        (arb_ctx),
    .arb_exec_poll       (arb_poll),
    .exec_ctx            (exec_ctx),
    .ctx_exec_op         (ctx_op_q[exec_idx]),
    .ctx_exec_dyn        (ctx_dyn[exec_idx]),
    .ctx_exec_abort      (ctx_abort_pending[exec_idx]),
    .ctx_exec_mate_entry (ctx_op_q[exec_idx^IDX_W'(1)].entry),
    .ctx_exec_short_req  (short_waiting),
    .exec_chunk_end      (exec_chunk_end),
    .exec_ready_seen     (exec_ready_seen),
    .exec_wb_valid       (exec_wb_valid),
    .exec_wb             (exec_wb),
    .seq_phy_valid       (seq_phy_valid),
    .phy_seq_ready       (phy_seq_ready),
    .seq_phy_cyc         (seq_phy_cyc),
    .phy_seq_rdata_valid (phy_seq_rdata_valid),
    .phy_seq_rdata       (phy_seq_rdata),
    .phy_seq_idle        (phy_seq_idle),
    .exec_dp_rdata_valid (exec_dp_rdata_valid),
    .exec_dp_start       (exec_dp_start),
    .exec_dp_din         (exec_dp_din),
    .exec_dp_restore     (exec_dp_restore),
    .exec_dp_pos         (exec_dp_pos),
    .exec_dp_mask        (exec_dp_mask),
    .exec_dp_scram       (exec_dp_scram),
    .exec_dp_tag         (exec_dp_tag),
    .exec_dp_buf_id      (exec_dp_buf_id),
    .exec_dp_soft_step   (exec_dp_soft_step),
    .exec_dp_strobe0     (exec_dp_strobe0),
    .exec_dp_row         (exec_dp_row),
    .exec_dp_scramble    (exec_dp_scramble),
    .exec_dp_stop        (exec_dp_stop),
    .exec_dp_beat_take   (exec_dp_beat_take),
    .dp_exec_beat_valid  (dp_exec_beat_valid),
    .dp_exec_beat        (dp_exec_beat),
    .dp_exec_idle        (dp_exec_idle),
    .dp_exec_dm_space    (dp_exec_dm_space),
    .dp_exec_scram       (dp_exec_scram)
  );

  pnf_seq_dp u_dp (
    .clk                 (clk),
    .rst_n               (rst_n),
    .exec_dp_start       (exec_dp_start),
    .exec_dp_din         (exec_dp_din),
    .exec_dp_restore     (exec_dp_restore),
    .exec_dp_pos         (exec_dp_pos),
    .exec_dp_mask        (exec_dp_mask),
    .exec_dp_scram       (exec_dp_scram),
    .exec_dp_tag         (exec_dp_tag),
    .exec_dp_buf_id      (exec_dp_buf_id),
    .exec_dp_soft_step   (exec_dp_soft_step),
    .exec_dp_strobe0     (exec_dp_strobe0),
    .exec_dp_row         (exec_dp_row),
    .exec_dp_scramble    (exec_dp_scramble),
    .exec_dp_stop        (exec_dp_stop),
    .exec_dp_beat_take   (exec_dp_beat_take),
    .dp_exec_beat_valid  (dp_exec_beat_valid),
    .dp_exec_beat        (dp_exec_beat),
    .exec_dp_rdata_valid (exec_dp_rdata_valid),
    .phy_seq_rdata       (phy_seq_rdata),
    .dp_exec_idle        (dp_exec_idle),
    .dp_exec_dm_space    (dp_exec_dm_space),
    .dp_exec_scram       (dp_exec_scram),
    .evt_dm_valid        (evt_dm_valid),
    .dm_evt_ready        (dm_evt_ready),
    .evt_dm              (evt_dm),
    .seq_pbuf_valid      (seq_pbuf_valid),
    .pbuf_seq_ready      (pbuf_seq_ready),
    .seq_pbuf_req        (seq_pbuf_req),
    .pbuf_seq_rvalid     (pbuf_seq_rvalid),
    .pbuf_seq_rdata      (pbuf_seq_rdata),
    .seq_dmover_evt_valid(seq_dmover_evt_valid),
    .dmover_seq_evt_ready(dmover_seq_evt_ready),
    .seq_dmover_evt      (seq_dmover_evt)
  );

  // terminal events
  logic [IDX_W-1:0]   evt_ptr_q;
  logic [IDX_W-1:0]   evt_idx;
  logic               evt_any;
  logic               evt_pick_valid_q;
  logic [IDX_W-1:0]   evt_pick_q;
  logic               evt_second_q;
  logic               evt_out_valid_q;
  pnf_seq_evt_t       evt_out_q;
  pnf_seq_evt_t       evt_out;
  pnf_entry_e         evt_entry;
  logic               evt_pair;
  logic [TAG_W-1:0]   evt_tag;
  logic               evt_internal;
  logic               evt_buf_id;
  logic               evt_read;
  logic               evt_need_dm;
  logic               evt_emit;
  logic               evt_pick;
  logic               evt_more;
  logic               evt_own_status;
  pnf_status_e        evt_status;
  pnf_status_e        evt_pair_status;
  logic [7:0]         evt_nand_status;

  pnf_seq_rr #(
    .N(NUM_CTX)
  ) u_rr_evt (
    .rr_req(ctx_done & ~ctx_evt_wait),
    .rr_ptr(evt_ptr_q),
    .rr_any(evt_any),
    .rr_idx(evt_idx)
  );

  assign evt_entry = ctx_op_q[evt_pick_q].entry;
  assign evt_pair = ctx_op_q[evt_pick_q].pair;
  assign evt_pick = evt_any && !evt_pick_valid_q && !evt_out_valid_q;
  assign evt_tag = evt_second_q ? ctx_op_q[evt_pick_q].pair_tag : ctx_op_q[evt_pick_q].tag;
  assign evt_internal = ctx_op_q[evt_pick_q].internal;
  assign evt_buf_id = evt_second_q ? ctx_op_q[evt_pick_q].pair_buf_id : ctx_op_q[evt_pick_q].buf_id;
  assign evt_read = (evt_entry == EP_READ) || (evt_entry == EP_RETRY_READ);
  assign evt_need_dm = evt_read && !evt_internal
                       && ((ctx_evt_kind[evt_pick_q] == EVT_TIMEOUT)
                           || (ctx_evt_kind[evt_pick_q] == EVT_RESET_ABORT));
  assign evt_more = evt_pair && !evt_second_q;

  // the second half of a pair waits for the first to leave the output register
  assign evt_emit = evt_pick_valid_q && !(evt_second_q && evt_out_valid_q)
                    && (!evt_need_dm || dm_evt_ready);
  assign evt_dm_valid = evt_pick_valid_q && evt_need_dm && !(evt_second_q && evt_out_valid_q);
  assign evt_dm = '{
      kind: DM_DOUT_ABORT,
      status: ctx_evt_status[evt_pick_q],
      tag: evt_tag,
      buf_id: evt_buf_id,
      slot: '0,
      soft_step: ctx_op_q[evt_pick_q].soft_step,
      strobe0: 1'b0
  };

  // second plane of a finished program or erase, from its own status byte
  assign evt_own_status = (ctx_evt_kind[evt_pick_q] == EVT_DONE) && ctx_dyn[evt_pick_q].pair_status_valid
                          && ((evt_entry == EP_PROGRAM) || (evt_entry == EP_ERASE));
  assign evt_pair_status = !evt_own_status ? ctx_evt_status[evt_pick_q]
                         : !ctx_dyn[evt_pick_q].pair_nand_status[SR_WP_N] ? ST_WRITE_PROTECTED
                         : !ctx_dyn[evt_pick_q].pair_nand_status[SR_FAIL] ? ST_SUCCESS
                         : (evt_entry == EP_ERASE) ? ST_ERASE_FAIL : ST_PROGRAM_FAIL;
  assign evt_status = evt_second_q ? evt_pair_status : ctx_evt_status[evt_pick_q];
  assign evt_nand_status = (evt_second_q && ctx_dyn[evt_pick_q].pair_status_valid) ? ctx_dyn[evt_pick_q].pair_nand_status
                         : ctx_dyn[evt_pick_q].nand_status;

  always_comb begin
    ctx_evt_taken = '0;
    ctx_evt_taken[evt_pick_q] = evt_emit && !evt_more;
  end

  always_comb begin
    evt_out = '{
      tag: evt_tag,
      lun: CLUN_W'(evt_pick_q >> 1),
      entry: evt_entry,
      kind: ctx_evt_kind[evt_pick_q],
      status: evt_status,
      nand_status: evt_nand_status,
      result: ctx_dyn[evt_pick_q].result
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_ptr_q <= '0;
      evt_pick_valid_q <= 1'b0;
      evt_pick_q <= '0;
      evt_second_q <= 1'b0;
      evt_out_valid_q <= 1'b0;
      evt_out_q <= '0;
    end else begin
      if (evt_emit) begin
        evt_pick_valid_q <= evt_more;
        evt_second_q <= evt_more;
      end
      if (evt_pick) begin
        evt_pick_valid_q <= 1'b1;
        evt_pick_q <= evt_idx;
        evt_ptr_q <= evt_idx + 1'b1;
      end

      if (seq_sched_evt_valid && sched_seq_evt_ready) begin
        evt_out_valid_q <= 1'b0;
      end
      if (evt_emit && !evt_internal) begin
        evt_out_valid_q <= 1'b1;
        evt_out_q <= evt_out;
      end
    end
  end

  assign seq_sched_evt_valid = evt_out_valid_q;
  assign seq_sched_evt = evt_out_q;

endmodule
