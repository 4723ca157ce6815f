module pnf_seq_exec
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
  import pnf_seq_default_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // configuration
  input  pnf_profile_t     [1:0]  cfg_profile,
  input  pnf_entry_table_t [1:0]  cfg_entries,
  output logic                    seq_cfg_mi_req,
  output logic                    seq_cfg_mi_bank,
  output logic [SEQ_PC_W-1:0]     seq_cfg_mi_pc,
  input  logic [31:0]             cfg_seq_mi_data,
  output logic                    seq_cfg_retry_req,
  output logic                    seq_cfg_retry_soft,
  output logic                    seq_cfg_retry_bank,
  output logic [CLUN_W-1:0]       seq_cfg_retry_lun,
  output logic [RETRY_STEP_W-1:0] seq_cfg_retry_step,
  input  logic [31:0]             cfg_seq_retry_data,

  // grant and the granted context
  output logic             exec_idle,
  input  logic             arb_exec_valid,
  input  logic [CTX_W-1:0] arb_exec_ctx,
  input  logic             arb_exec_poll,
  output logic [CTX_W-1:0] exec_ctx,
  input  pnf_seq_ctx_op_t  ctx_exec_op,
  input  pnf_seq_ctx_dyn_t ctx_exec_dyn,
  input  logic             ctx_exec_abort,
  input  pnf_entry_e       ctx_exec_mate_entry,
  input  logic             ctx_exec_short_req,
  output logic             exec_chunk_end,
  output logic             exec_ready_seen,
  output logic             exec_wb_valid,
  output pnf_seq_wb_t      exec_wb,

  // timing and phy interface
  output logic            seq_phy_valid,
  input  logic            phy_seq_ready,
  output pnf_bus_cyc_t    seq_phy_cyc,
  input  logic            phy_seq_rdata_valid,
  input  logic [DQ_W-1:0] phy_seq_rdata,
  input  logic            phy_seq_idle,

  // data path
  output logic                      exec_dp_rdata_valid,
  output logic                      exec_dp_start,
  output logic                      exec_dp_din,
  output logic                      exec_dp_restore,
  output pnf_seq_pos_t              exec_dp_pos,
  output logic [SLOTS_PER_PAGE-1:0] exec_dp_mask,
  output logic [31:0]               exec_dp_scram,
  output logic [TAG_W-1:0]          exec_dp_tag,
  output logic                      exec_dp_buf_id,
  output logic                      exec_dp_soft_step,
  output logic                      exec_dp_strobe0,
  output logic [ROW_W-1:0]          exec_dp_row,
  output logic                      exec_dp_scramble,
  output logic                      exec_dp_stop,
  output logic                      exec_dp_beat_take,
  input  logic                      dp_exec_beat_valid,
  input  logic [DQ_W-1:0]           dp_exec_beat,
  input  logic                      dp_exec_idle,
  input  logic                      dp_exec_dm_space,
  input  logic [31:0]               dp_exec_scram
);

  pnf_exec_state_e state_q;
  pnf_exec_state_e state_d;

  logic [CTX_W-1:0] ctx_q;
  logic             poll_q;
  logic             poll_d;
  logic             short_q;
  // the internal flag of the op is only read by the event unit
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_seq_ctx_op_t  op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pnf_seq_ctx_dyn_t dyn_q;
  pnf_seq_ctx_dyn_t dyn_d;
  pnf_mi_t          mi_q;
  pnf_seq_seg_t     seg_q;
  pnf_seq_seg_t     seg_d;
  pnf_seq_rel_t     rel_q;
  pnf_seq_rel_t     rel_d;
  logic             resel_q;
  logic             resel_d;
  logic [SEQ_PC_W-1:0] ret_pc_q;
  logic [SEQ_PC_W-1:0] ret_pc_d;
  logic [1:0]       drain_q;

  // transfer
  logic                      din_q;
  logic [SLOTS_PER_PAGE-1:0] mask_q;
  pnf_seq_pos_t              iss_pos_q;
  logic [BEAT_IDX_W-1:0]     iss_beat_q;
  logic [ELAPSED_W-1:0]      elapsed_q;
  logic [12:0]               word_clocks_q;
  logic                      chunk_word_q;
  logic                      skip_stop_q;
  logic                      xfer_second_q;
  logic                      xfer_more_q;

  logic [7:0]       outstanding_q;
  logic [SEQ_PC_W-1:0] resel_din_pc;
  logic [SEQ_PC_W-1:0] resel_dout_pc;
  logic             bank;
  pnf_mi_t          mi_in;
  logic [CE_W-1:0]  ce;

  assign bank = op_q.epoch[0];
  assign resel_din_pc = cfg_entries[bank][EP_RESEL_DIN].pc;
  assign resel_dout_pc = cfg_entries[bank][EP_RESEL_DOUT].pc;
  assign mi_in = pnf_mi_t'(cfg_seq_mi_data);
  assign ce = ctx_q[CTX_W-1:2];

  // plane of a pair that a microinstruction names
  pnf_plane_sel_e in_plane;
  pnf_plane_sel_e run_plane;
  logic           in_second;
  logic           run_second;
  logic           each_more;
  logic           xfer_here;
  logic [ROW_W-1:0] dec_row;

  assign in_plane = pnf_plane_sel_e'(mi_in.arg[MI_PLANE_LSB+:2]);
  assign run_plane = pnf_plane_sel_e'(mi_q.arg[MI_PLANE_LSB+:2]);
  // a reselect preamble addresses the plane of the transfer it serves
  assign in_second = op_q.pair && (resel_q ? xfer_second_q
                                   : ((in_plane == PLANE_SECOND)
                                      || ((in_plane == PLANE_EACH) && dyn_q.plane_step)));
  assign run_second = op_q.pair && ((run_plane == PLANE_SECOND)
                                    || ((run_plane == PLANE_EACH) && dyn_q.plane_step));
  assign each_more = op_q.pair && (run_plane == PLANE_EACH) && !dyn_q.plane_step;
  assign xfer_here = dyn_q.positioned && (dyn_q.plane == xfer_second_q);
  assign dec_row = in_second ? op_q.pair_row : op_q.row;

  // bus cycle queue
  pnf_bus_cyc_t [CYC_FIFO_DEPTH-1:0] cyc_mem_q;
  logic [1:0]   cyc_count_q;
  logic         cyc_rd_q;
  logic         cyc_wr_q;
  logic         cyc_push;
  pnf_bus_cyc_t cyc_in;
  logic         cyc_pop;
  logic         cyc_space;

  assign cyc_space = (cyc_count_q < 2'(CYC_FIFO_DEPTH));
  assign cyc_pop = seq_phy_valid && phy_seq_ready;
  assign seq_phy_valid = (cyc_count_q != 2'd0);
  assign seq_phy_cyc = cyc_mem_q[cyc_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_count_q <= '0;
      cyc_rd_q <= 1'b0;
      cyc_wr_q <= 1'b0;
    end else begin
      cyc_wr_q <= cyc_wr_q ^ cyc_push;
      cyc_rd_q <= cyc_rd_q ^ cyc_pop;
      cyc_count_q <= cyc_count_q + 2'(cyc_push) - 2'(cyc_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (cyc_push) begin
      cyc_mem_q[cyc_wr_q] <= cyc_in;
    end
  end

  // issue decisions
  logic           at_word_start;
  logic           at_slot_start;
  logic           budget_out;
  logic           data_stop;
  logic           beat_ok;
  logic           beat_fire;
  logic           word_end;
  logic           slot_end;
  logic           slot_skip;
  logic           failed_dout;
  pnf_slot_pick_t next_pick;
  pnf_slot_pick_t first_pick;
  logic           first_moves;
  logic           drained;
  logic           drain_ok;
  logic           stat_take;
  logic           stat_ready;
  logic [7:0]     stat_byte;
  logic           stat_record;
  logic           poll_busy;
  logic           loop_busy;
  logic           stop_save;
  logic           susp_seen;
  logic           status_op;
  pnf_status_e    op_status;
  pnf_seq_evt_e   end_kind;
  pnf_entry_e     status_entry;
  logic [15:0]    wait_interval;

  assign at_word_start = (iss_beat_q == '0);
  assign at_slot_start = at_word_start && (iss_pos_q.word == '0);
  assign budget_out = at_word_start && chunk_word_q
                      && ((14'(elapsed_q) + 14'(word_clocks_q)) > 14'(CHUNK_CLOCKS));
  // only commands and polls cut a transfer, so two data-outs never alternate chunk by chunk
  assign data_stop = ctx_exec_abort || (budget_out && ctx_exec_short_req);
  assign exec_chunk_end = (state_q == X_DATA) && budget_out;
  assign beat_ok = din_q ? dp_exec_beat_valid : (!at_slot_start || dp_exec_dm_space);
  assign beat_fire = (state_q == X_DATA) && !data_stop && beat_ok && cyc_space;
  assign word_end = (iss_beat_q == BEAT_IDX_W'(BEATS_PER_WORD - 1));
  assign slot_end = word_end && (iss_pos_q.word == WORD_IDX_W'(WORDS_PER_SLOT - 1));
  assign next_pick = next_slot_after(mask_q, iss_pos_q.slot);
  assign slot_skip = next_pick.found && (next_pick.slot != (iss_pos_q.slot + 1'b1));
  assign failed_dout = (mi_q.op == MI_DOUT) && (mi_q.arg[9:8] == DOUT_FAILED);
  assign first_pick = first_slot_from(failed_dout ? op_q.slot_mask : '1, dyn_q.pos.slot);
  assign first_moves = first_pick.found && (first_pick.slot != dyn_q.pos.slot);
  assign drained = (outstanding_q == '0) && dp_exec_idle;
  assign drain_ok = (cyc_count_q == '0) && phy_seq_idle && drained;
  assign stop_save = drained && !ctx_exec_abort;

  assign stat_take = phy_seq_rdata_valid
                     && ((state_q == X_STAT_WAIT) || (state_q == X_RESULT_WAIT));
  assign stat_byte = phy_seq_rdata[7:0];
  assign stat_ready = stat_byte[SR_RDY];
  assign stat_record = (state_q == X_STAT_WAIT) && stat_take && !poll_q && mi_q.arg[2];
  assign poll_busy = stat_take && poll_q && !stat_ready;
  assign loop_busy = stat_take && !poll_q && mi_q.arg[1] && !stat_ready;
  assign exec_dp_rdata_valid = phy_seq_rdata_valid && !stat_take;

  // status of a finished program or erase
  assign status_entry = (op_q.entry == EP_SUSPEND) ? ctx_exec_mate_entry : op_q.entry;
  assign susp_seen = dyn_q.status_valid && dyn_q.nand_status[cfg_profile[bank].susp_bit];
  assign status_op = dyn_q.status_valid
                     && ((status_entry == EP_PROGRAM) || (status_entry == EP_ERASE)
                         || (status_entry == EP_MP_FIRST) || (status_entry == EP_MP_SECOND));
  assign op_status = !status_op ? ST_SUCCESS
                   : !dyn_q.nand_status[SR_WP_N] ? ST_WRITE_PROTECTED
                   : !dyn_q.nand_status[SR_FAIL] ? ST_SUCCESS
                   : (status_entry == EP_ERASE) ? ST_ERASE_FAIL : ST_PROGRAM_FAIL;
  assign end_kind = ((op_q.entry == EP_READ) || (op_q.entry == EP_RETRY_READ)) ? EVT_DOUT_DONE
                  : (op_q.entry == EP_SUSPEND) ? (susp_seen ? EVT_SUSPENDED : EVT_NOT_SUSPENDED)
                  : (op_q.entry == EP_RESUME) ? EVT_RESUMED : EVT_DONE;

  // a lun waiting for its suspend polls at least every 32 clocks
  assign wait_interval = ((op_q.entry == EP_SUSPEND) && (cfg_profile[bank].poll_interval > SUSPEND_POLL_MAX))
                         ? SUSPEND_POLL_MAX : cfg_profile[bank].poll_interval;

  // cycle to queue
  always_comb begin
    cyc_push = 1'b0;
    cyc_in = '0;
    cyc_in.ce = ce;
    cyc_in.epoch = op_q.epoch;
    case (state_q)
      X_CMD: begin
        cyc_push = cyc_space && !ctx_exec_abort;
        cyc_in.ctype = CYC_CMD;
        cyc_in.data = 32'(seg_q.cmd);
      end
      X_ADDR: begin
        cyc_push = cyc_space && !ctx_exec_abort;
        cyc_in.ctype = CYC_ADDR;
        cyc_in.data = 32'(seg_q.addr[7:0]);
      end
      X_GAP: begin
        cyc_push = cyc_space && !ctx_exec_abort && (seg_q.gap != '0);
        cyc_in.ctype = CYC_IDLE;
        cyc_in.idle_count = seg_q.gap;
      end
      X_STAT: begin
        cyc_push = cyc_space;
        cyc_in.ctype = CYC_STAT;
      end
      X_RESULT: begin
        cyc_push = cyc_space;
        cyc_in.ctype = CYC_DOUT;
      end
      X_PARAM: begin
        cyc_push = cyc_space;
        cyc_in.ctype = CYC_DIN;
        cyc_in.data = seg_q.param;
      end
      X_DATA: begin
        cyc_push = beat_fire;
        cyc_in.ctype = din_q ? CYC_DIN : CYC_DOUT;
        cyc_in.data = din_q ? dp_exec_beat : '0;
      end
      default: begin
      end
    endcase
  end

  // configuration reads
  logic [1:0] feat_source;

  assign feat_source = mi_in.arg[17:16];
  assign seq_cfg_mi_req = (state_q == X_FETCH) || (state_q == X_NEXT);
  assign seq_cfg_mi_bank = bank;
  assign seq_cfg_mi_pc = (state_q == X_NEXT) ? (dyn_q.pc + 1'b1) : dyn_q.pc;
  assign seq_cfg_retry_req = (state_q == X_DECODE) && (mi_in.op == MI_FEATURE_WRITE)
                             && ((feat_source == FPARAM_RETRY_STEP) || (feat_source == FPARAM_RETRY_FIRST));
  assign seq_cfg_retry_bank = bank;
  assign seq_cfg_retry_lun = ctx_q[CTX_W-1:1];
  assign seq_cfg_retry_step = (feat_source == FPARAM_RETRY_STEP) ? op_q.retry_step : '0;
  assign seq_cfg_retry_soft = (feat_source == FPARAM_RETRY_STEP) && op_q.soft_step;

  // microinstruction decode
  pnf_exec_state_e  dec_state;
  pnf_seq_ctx_dyn_t dec_dyn;
  pnf_seq_seg_t     dec_seg;
  pnf_seq_rel_t     dec_rel;
  logic             dec_resel;

  pnf_seq_dec u_dec (
    .dec_op_code      (mi_in.op),
    .dec_arg          (mi_in.arg[23:0]),
    .dec_entry        (op_q.entry),
    .dec_pair         (op_q.pair),
    .dec_second       (in_second),
    .dec_row          (dec_row),
    .dec_feat_addr    (op_q.feat_addr),
    .dec_feat_param   (op_q.feat_param),
    .dec_dyn_in       (dyn_q),
    .dec_seg_in       (seg_q),
    .dec_rel_in       (rel_q),
    .dec_resel_in     (resel_q),
    .dec_ret_pc       (ret_pc_q),
    .dec_din          (din_q),
    .dec_lun          (ctx_q[1]),
    .dec_yield        (short_q && ctx_exec_short_req),
    .dec_t_wb         (cfg_profile[bank].t_wb),
    .dec_t_whr        (cfg_profile[bank].t_whr),
    .dec_t_adl        (cfg_profile[bank].t_adl),
    .dec_t_ccs        (cfg_profile[bank].t_ccs),
    .dec_timeout      (cfg_profile[bank].timeout[mi_in.arg[2:0]]),
    .dec_op_status    (op_status),
    .dec_end_kind     (end_kind),
    .dec_wait_interval(wait_interval),
    .dec_retry        (seq_cfg_retry_req),
    .dec_state        (dec_state),
    .dec_dyn          (dec_dyn),
    .dec_seg          (dec_seg),
    .dec_rel          (dec_rel),
    .dec_resel        (dec_resel)
  );

  // main sequence
  always_comb begin
    state_d = state_q;
    poll_d = poll_q;
    dyn_d = dyn_q;
    seg_d = seg_q;
    rel_d = rel_q;
    resel_d = resel_q;
    ret_pc_d = ret_pc_q;

    case (state_q)
      X_IDLE, X_RELEASE: begin
        state_d = arb_exec_valid ? X_LOAD : X_IDLE;
        poll_d = arb_exec_valid ? arb_exec_poll : poll_q;
      end

      // a busy poll goes straight to 78h with the row address
      X_LOAD: begin
        dyn_d = ctx_exec_dyn;
        resel_d = 1'b0;
        rel_d.timeout_load = 1'b0;
        seg_d.cmd = NAND_LUN_STATUS;
        seg_d.addr = 40'(ctx_exec_op.row);
        seg_d.addr_left = 3'd3;
        seg_d.after_cmd = X_ADDR;
        seg_d.after_addr = X_GAP;
        seg_d.gap = cfg_profile[ctx_exec_op.epoch[0]].t_whr;
        seg_d.after_gap = X_STAT;
        state_d = ctx_exec_abort ? X_ABORT : (poll_q ? X_CMD : X_FETCH);
      end

      X_FETCH: begin
        state_d = ctx_exec_abort ? X_ABORT : X_DECODE;
      end

      X_NEXT: begin
        dyn_d.pc = dyn_q.pc + 1'b1;
        state_d = ctx_exec_abort ? X_ABORT : X_DECODE;
      end

      X_DECODE: begin
        state_d = dec_state;
        dyn_d = dec_dyn;
        seg_d = dec_seg;
        rel_d = dec_rel;
        resel_d = dec_resel;
      end

      X_RETRY: begin
        seg_d.param = cfg_seq_retry_data;
        state_d = X_CMD;
      end

      X_CMD: begin
        state_d = ctx_exec_abort ? X_ABORT : (cyc_space ? seg_q.after_cmd : X_CMD);
      end

      X_ADDR: begin
        seg_d.addr = (cyc_space && !ctx_exec_abort) ? (seg_q.addr >> 8) : seg_q.addr;
        seg_d.addr_left = (cyc_space && !ctx_exec_abort) ? (seg_q.addr_left - 3'd1) : seg_q.addr_left;
        state_d = ctx_exec_abort ? X_ABORT
                : (cyc_space && (seg_q.addr_left == 3'd1)) ? seg_q.after_addr : X_ADDR;
      end

      X_GAP: begin
        state_d = ctx_exec_abort ? X_ABORT
                : (cyc_space || (seg_q.gap == '0)) ? seg_q.after_gap : X_GAP;
      end

      X_STAT: begin
        dyn_d.positioned = dyn_q.positioned && !cyc_space;
        state_d = cyc_space ? X_STAT_WAIT : X_STAT;
      end

      // busy polls and looping status polls release the bus until their next try
      X_STAT_WAIT: begin
        poll_d = poll_q && !stat_take;
        dyn_d.nand_status = (stat_record && !run_second) ? stat_byte : dyn_q.nand_status;
        dyn_d.status_valid = dyn_q.status_valid || (stat_record && !run_second);
        dyn_d.pair_nand_status = (stat_record && run_second) ? stat_byte : dyn_q.pair_nand_status;
        dyn_d.pair_status_valid = dyn_q.pair_status_valid || (stat_record && run_second);
        dyn_d.poll_loop = (stat_take && !poll_q) ? loop_busy : dyn_q.poll_loop;
        rel_d.state = poll_busy ? CTX_WAIT_RDY : (loop_busy ? CTX_POLL_WAIT : rel_q.state);
        rel_d.timeout_load = poll_busy ? 1'b0 : (loop_busy ? !dyn_q.poll_loop : rel_q.timeout_load);
        rel_d.timeout = loop_busy ? cfg_profile[bank].timeout[TO_STATUS] : rel_q.timeout;
        rel_d.interval = poll_busy ? wait_interval : (loop_busy ? cfg_profile[bank].poll_interval : rel_q.interval);
        state_d = !stat_take ? X_STAT_WAIT
                : poll_q ? (stat_ready ? X_FETCH : X_RELEASE)
                : loop_busy ? X_RELEASE
                : each_more ? X_CMD : X_NEXT;
        // the second plane's status read follows in the same hold
        if (stat_take && !poll_q && !loop_busy) begin
          dyn_d.plane_step = each_more;
          seg_d.addr = 40'(op_q.pair_row);
          seg_d.addr_left = 3'd3;
        end
      end

      X_RESULT: begin
        state_d = cyc_space ? X_RESULT_WAIT : X_RESULT;
      end

      X_RESULT_WAIT: begin
        dyn_d.result = stat_take ? phy_seq_rdata : dyn_q.result;
        state_d = stat_take ? X_NEXT : X_RESULT_WAIT;
      end

      X_PARAM: begin
        state_d = cyc_space ? X_NEXT : X_PARAM;
      end

      X_DATA_START: begin
        dyn_d.pos = !first_pick.found ? '0
                  : first_moves ? '{slot: first_pick.slot, word: '0} : dyn_q.pos;
        dyn_d.positioned = dyn_q.positioned && !first_moves;
        state_d = first_pick.found ? X_DATA_SETUP : X_NEXT;
      end

      // an unpositioned lun first runs the reselect preamble of the op's bank
      X_DATA_SETUP: begin
        resel_d = resel_q || !xfer_here;
        ret_pc_d = xfer_here ? ret_pc_q : dyn_q.pc;
        dyn_d.pc = xfer_here ? dyn_q.pc
                 : (din_q ? resel_din_pc : resel_dout_pc);
        seg_d.gap = !xfer_here ? seg_q.gap : (din_q ? cfg_profile[bank].t_adl : cfg_profile[bank].t_rr);
        seg_d.after_gap = xfer_here ? X_DATA : seg_q.after_gap;
        state_d = xfer_here ? X_GAP : X_FETCH;
      end

      X_DATA: begin
        state_d = data_stop ? X_DATA_STOP
                : (beat_fire && slot_end && !next_pick.found) ? X_DATA_END
                : (beat_fire && slot_end && slot_skip) ? X_DATA_STOP : X_DATA;
      end

      // a cut chunk saves its position and keystream in the context
      X_DATA_STOP: begin
        dyn_d.pos = stop_save ? iss_pos_q : dyn_q.pos;
        dyn_d.scram = stop_save ? dp_exec_scram : dyn_q.scram;
        dyn_d.long_req = dyn_q.long_req || stop_save;
        dyn_d.positioned = dyn_q.positioned && !(stop_save && skip_stop_q);
        rel_d.state = stop_save ? CTX_RUN : rel_q.state;
        state_d = !drained ? X_DATA_STOP : (ctx_exec_abort ? X_ABORT : X_RELEASE);
      end

      // a pair's second page follows at once unless short segments wait, and its
      // microinstruction is fetched again because a preamble has replaced it
      X_DATA_END: begin
        dyn_d.pos = drained ? '0 : dyn_q.pos;
        dyn_d.long_req = dyn_q.long_req && !drained;
        dyn_d.plane_step = drained ? xfer_more_q : dyn_q.plane_step;
        state_d = !drained ? X_DATA_END
                : !xfer_more_q ? X_NEXT
                : ctx_exec_short_req ? X_RELEASE : X_FETCH;
        if (drained && xfer_more_q && ctx_exec_short_req) begin
          dyn_d.long_req = 1'b1;
          rel_d.state = CTX_RUN;
        end
      end

      // the phy must be seen idle on three clocks in a row before r/b# is trusted
      X_DRAIN: begin
        state_d = (drain_ok && (drain_q == 2'd2)) ? X_RELEASE : X_DRAIN;
      end

      X_ABORT: begin
        rel_d.state = drained ? CTX_DONE : rel_q.state;
        rel_d.kind = drained ? EVT_RESET_ABORT : rel_q.kind;
        rel_d.status = drained ? ST_ABORTED_BY_RESET : rel_q.status;
        state_d = drained ? X_RELEASE : X_ABORT;
      end

      default: begin
        state_d = X_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= X_IDLE;
      poll_q <= 1'b0;
      dyn_q <= '0;
      seg_q <= '{after_cmd: X_IDLE, after_addr: X_IDLE, after_gap: X_IDLE, default: '0};
      rel_q <= '{state: CTX_FREE, kind: EVT_DONE, status: ST_SUCCESS, default: '0};
      resel_q <= 1'b0;
      ret_pc_q <= '0;
    end else begin
      state_q <= state_d;
      poll_q <= poll_d;
      dyn_q <= dyn_d;
      seg_q <= seg_d;
      rel_q <= rel_d;
      resel_q <= resel_d;
      ret_pc_q <= ret_pc_d;
    end
  end

  // granted context and its op
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
      op_q <= '0;
      short_q <= 1'b0;
      mi_q <= '0;
      drain_q <= '0;
    end else begin
      if (exec_idle && arb_exec_valid) begin
        ctx_q <= arb_exec_ctx;
      end
      if (state_q == X_LOAD) begin
        op_q <= ctx_exec_op;
        short_q <= !ctx_exec_dyn.long_req;
      end
      if ((state_q == X_DATA_END) && drained) begin
        short_q <= 1'b0;
      end
      if (state_q == X_DECODE) begin
        mi_q <= mi_in;
      end
      drain_q <= ((state_q == X_DRAIN) && drain_ok) ? (drain_q + 2'd1) : 2'd0;
    end
  end

  // transfer position and chunk budget
  logic [9:0] din_beat_clocks;
  logic [9:0] dout_beat_clocks;

  assign din_beat_clocks = beat_clocks(cfg_profile[bank].cyc[CYC_DIN]);
  assign dout_beat_clocks = beat_clocks(cfg_profile[bank].cyc[CYC_DOUT]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      din_q <= 1'b0;
      mask_q <= '0;
      iss_pos_q <= '0;
      iss_beat_q <= '0;
      elapsed_q <= '0;
      word_clocks_q <= '0;
      chunk_word_q <= 1'b0;
      skip_stop_q <= 1'b0;
      xfer_second_q <= 1'b0;
      xfer_more_q <= 1'b0;
    end else begin
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if ((state_q == X_DATA_SETUP) || ((state_q == X_DATA) && !data_stop && budget_out)) begin
        elapsed_q <= '0;
      end

      if (state_q == X_DATA_START) begin
        din_q <= (mi_q.op == MI_DIN);
        xfer_second_q <= run_second;
        xfer_more_q <= each_more;
        mask_q <= failed_dout ? op_q.slot_mask : '1;
        word_clocks_q <= 13'((mi_q.op == MI_DIN) ? din_beat_clocks : dout_beat_clocks) << 3;
      end

      if (state_q == X_DATA_SETUP) begin
        chunk_word_q <= 1'b0;
        skip_stop_q <= 1'b0;
        iss_pos_q <= dyn_q.pos;
        iss_beat_q <= '0;
      end

      if (beat_fire) begin
        iss_beat_q <= iss_beat_q + 1'b1;
      end
      if (beat_fire && word_end) begin
        chunk_word_q <= 1'b1;
        iss_pos_q.word <= iss_pos_q.word + 1'b1;
      end
      if (beat_fire && slot_end) begin
        iss_pos_q <= '{slot: next_pick.slot, word: '0};
        skip_stop_q <= slot_skip;
      end
    end
  end

  // read cycles whose data has not come back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q
                       + 8'(cyc_push && ((cyc_in.ctype == CYC_DOUT) || (cyc_in.ctype == CYC_STAT)))
                       - 8'(phy_seq_rdata_valid);
    end
  end

  // write back
  always_comb begin
    exec_wb = '0;
    exec_wb.state = rel_q.state;
    exec_wb.dyn = dyn_q;
    exec_wb.timeout_load = rel_q.timeout_load;
    exec_wb.timeout_value = rel_q.timeout;
    exec_wb.interval = rel_q.interval;
    exec_wb.evt_kind = rel_q.kind;
    exec_wb.evt_status = rel_q.status;
  end

  assign exec_idle = (state_q == X_IDLE) || (state_q == X_RELEASE);
  assign exec_wb_valid = (state_q == X_RELEASE);
  assign exec_ctx = ctx_q;
  assign exec_ready_seen = (state_q == X_STAT_WAIT) && stat_take && stat_ready && (poll_q || mi_q.arg[1]);

  // data path control
  assign exec_dp_start = (state_q == X_DATA_SETUP);
  assign exec_dp_din = din_q;
  assign exec_dp_restore = (dyn_q.pos.word != '0);
  assign exec_dp_pos = dyn_q.pos;
  assign exec_dp_mask = mask_q;
  assign exec_dp_scram = dyn_q.scram;
  assign exec_dp_tag = xfer_second_q ? op_q.pair_tag : op_q.tag;
  assign exec_dp_buf_id = xfer_second_q ? op_q.pair_buf_id : op_q.buf_id;
  assign exec_dp_soft_step = op_q.soft_step;
  assign exec_dp_strobe0 = op_q.soft_step && (op_q.retry_step == '0);
  assign exec_dp_row = xfer_second_q ? op_q.pair_row : op_q.row;
  assign exec_dp_scramble = op_q.scramble;
  assign exec_dp_stop = (state_q == X_DATA_STOP) || (state_q == X_DATA_END) || (state_q == X_ABORT);
  assign exec_dp_beat_take = beat_fire && din_q;

endmodule
