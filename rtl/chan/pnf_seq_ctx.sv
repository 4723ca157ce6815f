module pnf_seq_ctx
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // dispatch
  input  logic                ctx_install,
  input  logic                ctx_install_invalid,
  input  logic [SEQ_PC_W-1:0] ctx_install_pc,
  input  logic                ctx_abort_set,
  input  logic                ctx_hold_set,
  input  logic                ctx_park_set,
  input  logic                ctx_wake_set,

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
  logic [TIMEOUT_W-1:0] timeout_q;
  logic [15:0]          interval_q;
  logic [1:0]           settle_q;
  logic                 timing_q;
  logic                 abort_q;
  pnf_seq_evt_e         evt_kind_q;
  pnf_status_e          evt_status_q;
  pnf_seq_evt_e         evt_kind_d;
  pnf_status_e          evt_status_d;

  logic waiting;
  logic counting;
  logic stoppable;

  assign waiting = (state_q == CTX_WAIT_RDY);
  assign counting = waiting | (state_q == CTX_POLL_WAIT) | (state_q == CTX_DELAY);
  assign stoppable = (state_q != CTX_FREE) && (state_q != CTX_EXEC) && (state_q != CTX_DONE);

  // state
  always_comb begin
    state_d = state_q;
    evt_kind_d = evt_kind_q;
    evt_status_d = evt_status_q;

    case (state_q)
      CTX_WAIT_RDY: begin
        if (settle_q == 2'd0) begin
          if (rb_n) begin
            state_d = CTX_RUN;
          end else if (timeout_q == '0) begin
            state_d = CTX_DONE;
            evt_kind_d = EVT_TIMEOUT;
            evt_status_d = ST_TIMEOUT;
          end
        end
        if (ctx_hold_set) begin
          state_d = CTX_HOLD;
        end
      end
      CTX_POLL_WAIT: begin
        if (timeout_q == '0) begin
          state_d = CTX_DONE;
          evt_kind_d = EVT_TIMEOUT;
          evt_status_d = ST_TIMEOUT;
        end else if (interval_q == '0) begin
          state_d = CTX_RUN;
        end
      end
      CTX_DELAY: begin
        if (interval_q == '0) begin
          state_d = CTX_RUN;
        end
      end
      CTX_HOLD: begin
        if (ctx_park_set) begin
          state_d = CTX_PARKED;
        end else if (ctx_wake_set) begin
          state_d = CTX_WAIT_RDY;
        end
      end
      CTX_PARKED: begin
        if (ctx_wake_set) begin
          state_d = CTX_WAIT_RDY;
        end
      end
      default: begin
      end
    endcase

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
      state_d = ctx_install_invalid ? CTX_DONE : CTX_RUN;
      evt_kind_d = EVT_DONE;
      evt_status_d = ctx_install_invalid ? ST_INVALID : ST_SUCCESS;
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
    end else if (ctx_install || (state_d == CTX_DONE) || (state_d == CTX_FREE)) begin
      abort_q <= 1'b0;
    end else if (ctx_abort_set) begin
      abort_q <= 1'b1;
    end
  end

  // executor fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dyn_q <= '0;
    end else if (ctx_install) begin
      dyn_q <= '0;
      dyn_q.pc <= ctx_install_pc;
    end else begin
      if (exec_wb_valid) begin
        dyn_q <= exec_wb.dyn;
      end
      if (ctx_positioned_clear) begin
        dyn_q.positioned <= 1'b0;
      end
    end
  end

  // busy timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
      interval_q <= '0;
      settle_q <= '0;
    end else if (exec_wb_valid) begin
      if (exec_wb.timeout_load) begin
        timeout_q <= exec_wb.timeout_value;
      end
      interval_q <= exec_wb.interval;
      settle_q <= 2'(RB_SETTLE);
    end else begin
      if (ctx_wake_set) begin
        settle_q <= 2'(RB_SETTLE);
      end else if (waiting && (settle_q != 2'd0)) begin
        settle_q <= settle_q - 2'd1;
      end
      if (counting && (state_q != CTX_DELAY) && (timeout_q != '0)) begin
        timeout_q <= timeout_q - 1'b1;
      end
      if (counting && (interval_q != '0)) begin
        interval_q <= interval_q - 16'd1;
      end
    end
  end

  // lun busy as seen by the ce mate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= 1'b0;
    end else if (exec_wb_valid) begin
      timing_q <= (exec_wb.state == CTX_WAIT_RDY) || (exec_wb.state == CTX_POLL_WAIT);
    end else if (ctx_ready_seen || ctx_install || (state_d == CTX_DONE) || (state_d == CTX_FREE)
                 || (state_d == CTX_RUN) || (state_d == CTX_PARKED)) begin
      timing_q <= 1'b0;
    end else if (state_d == CTX_WAIT_RDY) begin
      timing_q <= 1'b1;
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
  assign ctx_req_poll = waiting && (settle_q == 2'd0) && !rb_n && (interval_q == '0) && mate_busy
                        && (timeout_q != '0) && !abort_q;

endmodule
