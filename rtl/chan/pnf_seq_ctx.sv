module pnf_seq_ctx
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // dispatch
  input  logic                ctx_install,
  input  logic                ctx_install_invalid,
  input  logic                ctx_install_armed,
  input  logic [SEQ_PC_W-1:0] ctx_install_pc,
  input  logic                ctx_install_withdraw,
  input  logic                ctx_install_withdraw_timeout,
  input  logic                ctx_abort_set,
  input  logic                ctx_hold_set,
  input  logic                ctx_park_set,
  input  logic                ctx_wake_set,

  // armed suspend
  input  logic        ctx_arm_go,
  input  logic        ctx_arm_end,
  input  pnf_status_e ctx_arm_status,
  input  logic [7:0]  ctx_arm_nand_status,

  // executor
  input  logic        ctx_grant,
  input  logic        exec_wb_valid,
  input  pnf_seq_wb_t exec_wb,
  input  logic        ctx_positioned_clear,
  input  logic        ctx_ready_seen,

  // events
  input  logic ctx_evt_taken,

  // busy inputs
  input  logic rb_n,
  input  logic mate_busy,

  output pnf_ctx_state_e   ctx_state,
  output logic             ctx_req_short,
  output logic             ctx_req_long,
  output logic             ctx_req_poll,
  output logic             ctx_busy,
  output logic             ctx_abort_pending,
  output pnf_seq_ctx_dyn_t ctx_dyn,
  output pnf_seq_evt_e     ctx_evt_kind,
  output pnf_status_e      ctx_evt_status
);

  pnf_ctx_state_e       state_q;
  pnf_ctx_state_e       state_d;
  pnf_seq_ctx_dyn_t     dyn_q;
  pnf_seq_ctx_dyn_t     install_dyn;
  logic [TIMEOUT_W-1:0] timeout_q;
  logic [15:0]          interval_q;
  logic [1:0]           settle_q;
  logic                 timing_q;
  logic                 wait_q;
  logic                 abort_q;
  pnf_seq_evt_e         evt_kind_q;
  pnf_status_e          evt_status_q;
  pnf_seq_evt_e         evt_kind_d;
  pnf_status_e          evt_status_d;

  logic waiting;
  logic polling;
  logic delaying;
  logic holding;
  logic parked;
  logic armed;
  logic counting;
  logic stoppable;
  logic settled;
  logic expired;
  logic interval_done;
  logic wb_waits;
  logic ready_run;
  logic timed_out;

  assign waiting = (state_q == CTX_WAIT_RDY);
  assign polling = (state_q == CTX_POLL_WAIT);
  assign delaying = (state_q == CTX_DELAY);
  assign holding = (state_q == CTX_HOLD);
  assign parked = (state_q == CTX_PARKED);
  assign armed = (state_q == CTX_ARMED);
  assign counting = waiting | polling | delaying;
  assign stoppable = (state_q != CTX_FREE) && (state_q != CTX_EXEC) && (state_q != CTX_DONE);
  assign settled = (settle_q == 2'd0);
  assign expired = (timeout_q == '0);
  assign interval_done = (interval_q == '0);
  assign wb_waits = (exec_wb.state == CTX_WAIT_RDY) || (exec_wb.state == CTX_POLL_WAIT);
  assign ready_run = (waiting && settled && rb_n) || (polling && !expired && interval_done)
                     || (delaying && interval_done);
  assign timed_out = (waiting && settled && !rb_n && expired) || (polling && expired);

  // state
  always_comb begin
    state_d = state_q;
    evt_kind_d = evt_kind_q;
    evt_status_d = evt_status_q;

    if (ready_run) begin
      state_d = CTX_RUN;
    end
    if (timed_out) begin
      state_d = CTX_DONE;
      evt_kind_d = EVT_TIMEOUT;
      evt_status_d = ST_TIMEOUT;
    end
    if (waiting && ctx_hold_set) begin
      state_d = CTX_HOLD;
    end

    // suspension
    if ((holding || parked) && ctx_wake_set) begin
      state_d = CTX_WAIT_RDY;
    end
    if (holding && ctx_park_set) begin
      state_d = CTX_PARKED;
    end
    if (armed && ctx_arm_go) begin
      state_d = CTX_RUN;
    end
    if (armed && ctx_arm_end) begin
      state_d = CTX_DONE;
      evt_kind_d = EVT_NOT_SUSPENDED;
      evt_status_d = ctx_arm_status;
    end

    if (abort_q && stoppable) begin
      state_d = CTX_DONE;
      evt_kind_d = EVT_RESET_ABORT;
      evt_status_d = ST_ABORTED_BY_RESET;
    end
    if (ctx_grant) begin
      state_d = CTX_EXEC;
    end
    if (exec_wb_valid) begin
      state_d = exec_wb.state;
      evt_kind_d = exec_wb.evt_kind;
      evt_status_d = exec_wb.evt_status;
    end
    if (ctx_evt_taken) begin
      state_d = CTX_FREE;
    end
    if (ctx_install) begin
      state_d = ctx_install_invalid ? CTX_DONE : (ctx_install_armed ? CTX_ARMED : CTX_RUN);
      evt_kind_d = EVT_DONE;
      evt_status_d = ctx_install_invalid ? ST_INVALID : ST_SUCCESS;
    end
    if (ctx_install && ctx_install_withdraw) begin
      state_d = CTX_DONE;
      evt_kind_d = EVT_RESET_ABORT;
      evt_status_d = ctx_install_withdraw_timeout ? ST_TIMEOUT : ST_ABORTED_BY_RESET;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTX_FREE;
      evt_kind_q <= EVT_DONE;
      evt_status_q <= ST_SUCCESS;
    end else begin
      state_q <= state_d;
      evt_kind_q <= evt_kind_d;
      evt_status_q <= evt_status_d;
    end
  end

  // abort request stays until the op has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      if (ctx_abort_set) begin
        abort_q <= 1'b1;
      end
      if (ctx_install || (state_d == CTX_DONE) || (state_d == CTX_FREE)) begin
        abort_q <= 1'b0;
      end
    end
  end

  // executor fields
  always_comb begin
    install_dyn = '0;
    install_dyn.pc = ctx_install_pc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dyn_q <= '0;
    end else begin
      if (exec_wb_valid) begin
        dyn_q <= exec_wb.dyn;
      end
      if (ctx_positioned_clear) begin
        dyn_q.positioned <= 1'b0;
      end
      if (armed && ctx_arm_end) begin
        dyn_q.nand_status <= ctx_arm_nand_status;
        dyn_q.status_valid <= 1'b1;
      end
      if (ctx_install) begin
        dyn_q <= install_dyn;
      end
    end
  end

  // busy timers
  // A busy wait keeps its timeout running through the poll segments it asks
  // for, so a LUN that is slow to grant the bus still times out on schedule.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
      interval_q <= '0;
      settle_q <= '0;
    end else begin
      if (!exec_wb_valid && wait_q && !holding && !parked && !expired) begin
        timeout_q <= timeout_q - 1'b1;
      end
      if (exec_wb_valid && exec_wb.timeout_load) begin
        timeout_q <= exec_wb.timeout_value;
      end

      if (!exec_wb_valid && counting && !interval_done) begin
        interval_q <= interval_q - 16'd1;
      end
      if (exec_wb_valid) begin
        interval_q <= exec_wb.interval;
      end

      if (waiting && !settled) begin
        settle_q <= settle_q - 2'd1;
      end
      if (exec_wb_valid || ctx_wake_set) begin
        settle_q <= 2'(RB_SETTLE);
      end
    end
  end

  // busy wait in progress, polls included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      if ((waiting && (state_d == CTX_RUN)) || ctx_ready_seen || ctx_install
          || (state_d == CTX_DONE) || (state_d == CTX_FREE)) begin
        wait_q <= 1'b0;
      end
      if (exec_wb_valid) begin
        wait_q <= wb_waits;
      end
    end
  end

  // lun busy as seen by the ce mate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= 1'b0;
    end else begin
      if (state_d == CTX_WAIT_RDY) begin
        timing_q <= 1'b1;
      end
      if (ctx_ready_seen || ctx_install || (state_d == CTX_DONE) || (state_d == CTX_FREE)
          || (state_d == CTX_RUN) || (state_d == CTX_PARKED)) begin
        timing_q <= 1'b0;
      end
      if (exec_wb_valid) begin
        timing_q <= wb_waits;
      end
    end
  end

  assign ctx_state = state_q;
  assign ctx_dyn = dyn_q;
  assign ctx_evt_kind = evt_kind_q;
  assign ctx_evt_status = evt_status_q;
  assign ctx_abort_pending = abort_q;
  assign ctx_busy = timing_q;
  assign ctx_req_short = (state_q == CTX_RUN) && !dyn_q.long_req && !abort_q;
  assign ctx_req_long = (state_q == CTX_RUN) && dyn_q.long_req && !abort_q;
  assign ctx_req_poll = waiting && settled && !rb_n && interval_done && mate_busy && !expired && !abort_q;

endmodule
