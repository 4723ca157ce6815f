module pnf_seq_exec
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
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
  input  logic             ctx_exec_other_req,
  output logic             exec_owner_clear,
  output logic [CTX_W-1:0] exec_owner_clear_ctx,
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

  typedef enum logic [4:0] {
    X_IDLE,
    X_LOAD,
    X_FETCH,
    X_NEXT,
    X_DECODE,
    X_RETRY,
    X_CMD,
    X_ADDR,
    X_GAP,
    X_STAT,
    X_STAT_WAIT,
    X_RESULT,
    X_RESULT_WAIT,
    X_PARAM,
    X_DATA_START,
    X_DATA_SETUP,
    X_DATA,
    X_DATA_STOP,
    X_DATA_END,
    X_DRAIN,
    X_ABORT,
    X_RELEASE
  } exec_state_e;

  exec_state_e state_q;
  exec_state_e after_cmd_q;
  exec_state_e after_addr_q;
  exec_state_e after_gap_q;

  logic [CTX_W-1:0] ctx_q;
  logic             poll_q;
  logic             short_q;
  // the internal flag of the op is only read by the event unit
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_seq_ctx_op_t  op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pnf_seq_ctx_dyn_t dyn_q;
  pnf_mi_t          mi_q;
  logic [7:0]       cmd_q;
  logic [39:0]      addr_q;
  logic [2:0]       addr_left_q;
  logic [15:0]      gap_q;
  logic [31:0]      param_q;
  logic             resel_q;
  logic [SEQ_PC_W-1:0] ret_pc_q;

  // transfer
  logic                      din_q;
  logic [SLOTS_PER_PAGE-1:0] mask_q;
  pnf_seq_pos_t              iss_pos_q;
  logic [BEAT_IDX_W-1:0]     iss_beat_q;
  logic [ELAPSED_W-1:0]      elapsed_q;
  logic [12:0]               word_clocks_q;
  logic                      chunk_word_q;
  logic                      skip_stop_q;

  // release
  pnf_ctx_state_e       rel_state_q;
  logic                 rel_timeout_load_q;
  logic [TIMEOUT_W-1:0] rel_timeout_q;
  logic [15:0]          rel_interval_q;
  pnf_seq_evt_e         rel_kind_q;
  pnf_status_e          rel_status_q;

  // bus
  logic [CTX_W-1:0] owner_q;
  logic             owner_valid_q;
  logic [7:0]       outstanding_q;
  logic [1:0]       drain_q;

  pnf_entry_table_t entries;
  logic             bank;
  pnf_mi_t          mi_in;
  logic [CE_W-1:0]  ce;

  assign bank = op_q.epoch[0];
  assign entries = cfg_entries[bank];
  assign mi_in = pnf_mi_t'(cfg_seq_mi_data);
  assign ce = ctx_q[CTX_W-1:2];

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
      if (cyc_push) begin
        cyc_wr_q <= ~cyc_wr_q;
      end
      if (cyc_pop) begin
        cyc_rd_q <= ~cyc_rd_q;
      end
      cyc_count_q <= cyc_count_q + 2'(cyc_push) - 2'(cyc_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (cyc_push) begin
      cyc_mem_q[cyc_wr_q] <= cyc_in;
    end
  end

  // issue decisions
  logic        at_word_start;
  logic        at_slot_start;
  logic        budget_out;
  logic        data_stop;
  logic        beat_ok;
  logic        beat_fire;
  logic        word_end;
  logic        slot_end;
  pnf_slot_pick_t next_pick;
  pnf_slot_pick_t first_pick;
  logic        drained;
  logic        stat_take;
  logic [7:0]  stat_byte;
  logic        susp_seen;
  pnf_status_e op_status;
  pnf_entry_e  status_entry;
  logic [15:0] wait_interval;

  assign at_word_start = (iss_beat_q == '0);
  assign at_slot_start = at_word_start && (iss_pos_q.word == '0);
  assign budget_out = at_word_start && chunk_word_q
                      && ((14'(elapsed_q) + 14'(word_clocks_q)) > 14'(CHUNK_CLOCKS));
  assign data_stop = ctx_exec_abort || (budget_out && ctx_exec_other_req);
  assign beat_ok = din_q ? dp_exec_beat_valid : (!at_slot_start || dp_exec_dm_space);
  assign beat_fire = (state_q == X_DATA) && !data_stop && beat_ok && cyc_space;
  assign word_end = (iss_beat_q == BEAT_IDX_W'(BEATS_PER_WORD - 1));
  assign slot_end = word_end && (iss_pos_q.word == WORD_IDX_W'(WORDS_PER_SLOT - 1));
  assign next_pick = next_slot_after(mask_q, iss_pos_q.slot);
  assign drained = (outstanding_q == '0) && dp_exec_idle;

  assign stat_take = phy_seq_rdata_valid
                     && ((state_q == X_STAT_WAIT) || (state_q == X_RESULT_WAIT));
  assign stat_byte = phy_seq_rdata[7:0];
  assign exec_dp_rdata_valid = phy_seq_rdata_valid && !stat_take;

  // status of a finished program or erase
  assign status_entry = (op_q.entry == EP_SUSPEND) ? ctx_exec_mate_entry : op_q.entry;
  assign susp_seen = dyn_q.status_valid && dyn_q.nand_status[cfg_profile[bank].susp_bit];

  always_comb begin
    op_status = ST_SUCCESS;
    if (dyn_q.status_valid && ((status_entry == EP_PROGRAM) || (status_entry == EP_ERASE)
                               || (status_entry == EP_MP_FIRST) || (status_entry == EP_MP_SECOND))) begin
      if (!dyn_q.nand_status[SR_WP_N]) begin
        op_status = ST_WRITE_PROTECTED;
      end else if (dyn_q.nand_status[SR_FAIL]) begin
        op_status = (status_entry == EP_ERASE) ? ST_ERASE_FAIL : ST_PROGRAM_FAIL;
      end
    end
  end

  // a lun waiting for its suspend polls at least every 32 clocks
  always_comb begin
    wait_interval = cfg_profile[bank].poll_interval;
    if ((op_q.entry == EP_SUSPEND) && (cfg_profile[bank].poll_interval > SUSPEND_POLL_MAX)) begin
      wait_interval = SUSPEND_POLL_MAX;
    end
  end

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
        cyc_in.data = 32'(cmd_q);
      end
      X_ADDR: begin
        cyc_push = cyc_space && !ctx_exec_abort;
        cyc_in.ctype = CYC_ADDR;
        cyc_in.data = 32'(addr_q[7:0]);
      end
      X_GAP: begin
        cyc_push = cyc_space && !ctx_exec_abort && (gap_q != '0);
        cyc_in.ctype = CYC_IDLE;
        cyc_in.idle_count = gap_q;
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
        cyc_in.data = param_q;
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

  // main sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= X_IDLE;
      after_cmd_q <= X_IDLE;
      after_addr_q <= X_IDLE;
      after_gap_q <= X_IDLE;
      ctx_q <= '0;
      poll_q <= 1'b0;
      short_q <= 1'b0;
      op_q <= '0;
      dyn_q <= '0;
      mi_q <= '0;
      cmd_q <= '0;
      addr_q <= '0;
      addr_left_q <= '0;
      gap_q <= '0;
      param_q <= '0;
      resel_q <= 1'b0;
      ret_pc_q <= '0;
      din_q <= 1'b0;
      mask_q <= '0;
      iss_pos_q <= '0;
      iss_beat_q <= '0;
      elapsed_q <= '0;
      word_clocks_q <= '0;
      chunk_word_q <= 1'b0;
      skip_stop_q <= 1'b0;
      rel_state_q <= CTX_FREE;
      rel_timeout_load_q <= 1'b0;
      rel_timeout_q <= '0;
      rel_interval_q <= '0;
      rel_kind_q <= EVT_DONE;
      rel_status_q <= ST_SUCCESS;
      drain_q <= '0;
    end else begin
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end

      case (state_q)
        X_IDLE, X_RELEASE: begin
          state_q <= X_IDLE;
          if (arb_exec_valid) begin
            ctx_q <= arb_exec_ctx;
            poll_q <= arb_exec_poll;
            state_q <= X_LOAD;
          end
        end

        X_LOAD: begin
          op_q <= ctx_exec_op;
          dyn_q <= ctx_exec_dyn;
          short_q <= !ctx_exec_dyn.long_req;
          resel_q <= 1'b0;
          rel_timeout_load_q <= 1'b0;
          if (ctx_exec_abort) begin
            state_q <= X_ABORT;
          end else if (poll_q) begin
            cmd_q <= NAND_LUN_STATUS;
            addr_q <= 40'(ctx_exec_op.row);
            addr_left_q <= 3'd3;
            after_cmd_q <= X_ADDR;
            after_addr_q <= X_GAP;
            gap_q <= cfg_profile[ctx_exec_op.epoch[0]].t_whr;
            after_gap_q <= X_STAT;
            state_q <= X_CMD;
          end else begin
            state_q <= X_FETCH;
          end
        end

        X_FETCH: begin
          state_q <= ctx_exec_abort ? X_ABORT : X_DECODE;
        end

        X_NEXT: begin
          dyn_q.pc <= dyn_q.pc + 1'b1;
          state_q <= ctx_exec_abort ? X_ABORT : X_DECODE;
        end

        X_DECODE: begin
          mi_q <= mi_in;
          case (mi_in.op)
            MI_END: begin
              if (resel_q) begin
                resel_q <= 1'b0;
                dyn_q.positioned <= 1'b1;
                dyn_q.pc <= ret_pc_q;
                gap_q <= din_q ? cfg_profile[bank].t_adl : cfg_profile[bank].t_ccs;
                after_gap_q <= X_DATA;
                state_q <= X_GAP;
              end else begin
                rel_state_q <= CTX_DONE;
                rel_status_q <= op_status;
                if (op_q.entry == EP_READ_STATUS) begin
                  dyn_q.result <= 32'(dyn_q.nand_status);
                end
                if ((op_q.entry == EP_READ) || (op_q.entry == EP_RETRY_READ)) begin
                  rel_kind_q <= EVT_DOUT_DONE;
                end else if (op_q.entry == EP_SUSPEND) begin
                  rel_kind_q <= susp_seen ? EVT_SUSPENDED : EVT_NOT_SUSPENDED;
                end else if (op_q.entry == EP_RESUME) begin
                  rel_kind_q <= EVT_RESUMED;
                end else begin
                  rel_kind_q <= EVT_DONE;
                end
                // the parked op must not see r/b# before the resumed array is busy
                if (op_q.entry == EP_RESUME) begin
                  gap_q <= cfg_profile[bank].t_wb;
                  after_gap_q <= X_DRAIN;
                  drain_q <= '0;
                  state_q <= X_GAP;
                end else begin
                  state_q <= X_RELEASE;
                end
              end
            end

            MI_CMD: begin
              cmd_q <= mi_in.arg[7:0];
              after_cmd_q <= X_NEXT;
              state_q <= X_CMD;
            end

            MI_ADDR: begin
              after_addr_q <= X_NEXT;
              state_q <= X_ADDR;
              case (pnf_addr_mode_e'(mi_in.arg[9:8]))
                ADDR_FULL: begin
                  addr_q <= {op_q.row, column_of(dyn_q.pos)};
                  addr_left_q <= 3'd5;
                  dyn_q.positioned <= 1'b1;
                end
                ADDR_ROW: begin
                  addr_q <= 40'(op_q.row);
                  addr_left_q <= 3'd3;
                end
                ADDR_LITERAL: begin
                  addr_q <= 40'(mi_in.arg[7:0]);
                  addr_left_q <= 3'd1;
                end
                default: begin
                  addr_q <= 40'(column_of(dyn_q.pos));
                  addr_left_q <= 3'd2;
                  dyn_q.positioned <= 1'b1;
                end
              endcase
            end

            MI_DIN, MI_DOUT: begin
              if ((mi_in.op == MI_DOUT) && (mi_in.arg[9:8] == DOUT_RESULT)) begin
                gap_q <= cfg_profile[bank].t_whr;
                after_gap_q <= X_RESULT;
                state_q <= X_GAP;
              end else if (short_q && ctx_exec_other_req) begin
                // let the waiting short segments go before the first chunk
                dyn_q.long_req <= 1'b1;
                rel_state_q <= CTX_RUN;
                state_q <= X_RELEASE;
              end else begin
                state_q <= X_DATA_START;
              end
            end

            MI_WAIT_READY: begin
              rel_state_q <= CTX_WAIT_RDY;
              rel_timeout_load_q <= 1'b1;
              rel_timeout_q <= cfg_profile[bank].timeout[mi_in.arg[2:0]];
              rel_interval_q <= wait_interval;
              dyn_q.pc <= dyn_q.pc + 1'b1;
              gap_q <= cfg_profile[bank].t_wb;
              after_gap_q <= X_DRAIN;
              drain_q <= '0;
              state_q <= X_GAP;
            end

            MI_STATUS_POLL: begin
              cmd_q <= mi_in.arg[0] ? NAND_LUN_STATUS : NAND_STATUS;
              addr_q <= 40'(op_q.row);
              addr_left_q <= 3'd3;
              after_cmd_q <= mi_in.arg[0] ? X_ADDR : X_GAP;
              after_addr_q <= X_GAP;
              gap_q <= cfg_profile[bank].t_whr;
              after_gap_q <= X_STAT;
              state_q <= X_CMD;
            end

            MI_FEATURE_WRITE: begin
              cmd_q <= mi_in.arg[7:0];
              param_q <= (feat_source == FPARAM_OPERAND) ? op_q.feat_param : '0;
              if (mi_in.arg[18]) begin
                addr_q <= {24'd0, (feat_source == FPARAM_OPERAND) ? op_q.feat_addr : mi_in.arg[15:8],
                           7'd0, ctx_q[1]};
                addr_left_q <= 3'd2;
              end else begin
                addr_q <= 40'((feat_source == FPARAM_OPERAND) ? op_q.feat_addr : mi_in.arg[15:8]);
                addr_left_q <= 3'd1;
              end
              after_cmd_q <= X_ADDR;
              after_addr_q <= X_GAP;
              gap_q <= cfg_profile[bank].t_adl;
              after_gap_q <= X_PARAM;
              state_q <= seq_cfg_retry_req ? X_RETRY : X_CMD;
            end

            MI_DELAY: begin
              if (mi_in.arg[15:0] == '0) begin
                state_q <= X_NEXT;
              end else begin
                rel_state_q <= CTX_DELAY;
                rel_interval_q <= mi_in.arg[15:0];
                dyn_q.pc <= dyn_q.pc + 1'b1;
                state_q <= X_RELEASE;
              end
            end

            default: begin
              rel_state_q <= CTX_DONE;
              rel_kind_q <= EVT_DONE;
              rel_status_q <= ST_INVALID;
              state_q <= X_RELEASE;
            end
          endcase
        end

        X_RETRY: begin
          param_q <= cfg_seq_retry_data;
          state_q <= X_CMD;
        end

        X_CMD: begin
          if (ctx_exec_abort) begin
            state_q <= X_ABORT;
          end else if (cyc_space) begin
            state_q <= after_cmd_q;
          end
        end

        X_ADDR: begin
          if (ctx_exec_abort) begin
            state_q <= X_ABORT;
          end else if (cyc_space) begin
            addr_q <= addr_q >> 8;
            addr_left_q <= addr_left_q - 3'd1;
            if (addr_left_q == 3'd1) begin
              state_q <= after_addr_q;
            end
          end
        end

        X_GAP: begin
          if (ctx_exec_abort) begin
            state_q <= X_ABORT;
          end else if (cyc_space || (gap_q == '0)) begin
            state_q <= after_gap_q;
          end
        end

        X_STAT: begin
          if (cyc_space) begin
            dyn_q.positioned <= 1'b0;
            state_q <= X_STAT_WAIT;
          end
        end

        X_STAT_WAIT: begin
          if (stat_take) begin
            if (poll_q) begin
              poll_q <= 1'b0;
              if (stat_byte[SR_RDY]) begin
                state_q <= X_FETCH;
              end else begin
                rel_state_q <= CTX_WAIT_RDY;
                rel_timeout_load_q <= 1'b0;
                rel_interval_q <= wait_interval;
                state_q <= X_RELEASE;
              end
            end else begin
              if (mi_q.arg[2]) begin
                dyn_q.nand_status <= stat_byte;
                dyn_q.status_valid <= 1'b1;
              end
              if (mi_q.arg[1] && !stat_byte[SR_RDY]) begin
                rel_state_q <= CTX_POLL_WAIT;
                rel_timeout_load_q <= !dyn_q.poll_loop;
                rel_timeout_q <= cfg_profile[bank].timeout[TO_STATUS];
                rel_interval_q <= cfg_profile[bank].poll_interval;
                dyn_q.poll_loop <= 1'b1;
                state_q <= X_RELEASE;
              end else begin
                dyn_q.poll_loop <= 1'b0;
                state_q <= X_NEXT;
              end
            end
          end
        end

        X_RESULT: begin
          if (cyc_space) begin
            state_q <= X_RESULT_WAIT;
          end
        end

        X_RESULT_WAIT: begin
          if (stat_take) begin
            dyn_q.result <= phy_seq_rdata;
            state_q <= X_NEXT;
          end
        end

        X_PARAM: begin
          if (cyc_space) begin
            state_q <= X_NEXT;
          end
        end

        X_DATA_START: begin
          din_q <= (mi_q.op == MI_DIN);
          mask_q <= ((mi_q.op == MI_DOUT) && (mi_q.arg[9:8] == DOUT_FAILED)) ? op_q.slot_mask : '1;
          word_clocks_q <= 13'(beat_clocks(cfg_profile[bank].cyc[(mi_q.op == MI_DIN) ? CYC_DIN : CYC_DOUT])) << 3;
          if (!first_pick.found) begin
            dyn_q.pos <= '0;
            state_q <= X_NEXT;
          end else begin
            if (first_pick.slot != dyn_q.pos.slot) begin
              dyn_q.pos <= '{slot: first_pick.slot, word: '0};
              dyn_q.positioned <= 1'b0;
            end
            state_q <= X_DATA_SETUP;
          end
        end

        X_DATA_SETUP: begin
          elapsed_q <= '0;
          chunk_word_q <= 1'b0;
          skip_stop_q <= 1'b0;
          iss_pos_q <= dyn_q.pos;
          iss_beat_q <= '0;
          if (!dyn_q.positioned) begin
            resel_q <= 1'b1;
            ret_pc_q <= dyn_q.pc;
            dyn_q.pc <= entries[din_q ? EP_RESEL_DIN : EP_RESEL_DOUT].pc;
            state_q <= X_FETCH;
          end else begin
            gap_q <= din_q ? cfg_profile[bank].t_adl : cfg_profile[bank].t_rr;
            after_gap_q <= X_DATA;
            state_q <= X_GAP;
          end
        end

        X_DATA: begin
          if (data_stop) begin
            state_q <= X_DATA_STOP;
          end else begin
            if (budget_out) begin
              elapsed_q <= '0;
            end
            if (beat_fire) begin
              iss_beat_q <= iss_beat_q + 1'b1;
              if (word_end) begin
                chunk_word_q <= 1'b1;
                if (slot_end) begin
                  iss_pos_q <= '{slot: next_pick.slot, word: '0};
                  if (!next_pick.found) begin
                    state_q <= X_DATA_END;
                  end else if (next_pick.slot != (iss_pos_q.slot + 1'b1)) begin
                    skip_stop_q <= 1'b1;
                    state_q <= X_DATA_STOP;
                  end
                end else begin
                  iss_pos_q.word <= iss_pos_q.word + 1'b1;
                end
              end
            end
          end
        end

        X_DATA_STOP: begin
          if (drained) begin
            if (ctx_exec_abort) begin
              state_q <= X_ABORT;
            end else begin
              dyn_q.pos <= iss_pos_q;
              dyn_q.scram <= dp_exec_scram;
              dyn_q.long_req <= 1'b1;
              if (skip_stop_q) begin
                dyn_q.positioned <= 1'b0;
              end
              rel_state_q <= CTX_RUN;
              state_q <= X_RELEASE;
            end
          end
        end

        X_DATA_END: begin
          if (drained) begin
            dyn_q.pos <= '0;
            dyn_q.long_req <= 1'b0;
            short_q <= 1'b0;
            state_q <= X_NEXT;
          end
        end

        // the phy must be seen idle on three clocks in a row before r/b# is trusted
        X_DRAIN: begin
          if ((cyc_count_q == '0) && phy_seq_idle && drained) begin
            drain_q <= drain_q + 2'd1;
            if (drain_q == 2'd2) begin
              state_q <= X_RELEASE;
            end
          end else begin
            drain_q <= '0;
          end
        end

        X_ABORT: begin
          if (drained && (outstanding_q == '0)) begin
            rel_state_q <= CTX_DONE;
            rel_kind_q <= EVT_RESET_ABORT;
            rel_status_q <= ST_ABORTED_BY_RESET;
            state_q <= X_RELEASE;
          end
        end

        default: begin
          state_q <= X_IDLE;
        end
      endcase
    end
  end

  assign first_pick = first_slot_from(
      ((mi_q.op == MI_DOUT) && (mi_q.arg[9:8] == DOUT_FAILED)) ? op_q.slot_mask : '1, dyn_q.pos.slot);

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

  // bus owner
  assign exec_idle = (state_q == X_IDLE) || (state_q == X_RELEASE);
  assign exec_owner_clear = exec_idle && arb_exec_valid && owner_valid_q && (owner_q != arb_exec_ctx);
  assign exec_owner_clear_ctx = owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
      owner_valid_q <= 1'b0;
    end else if (exec_idle && arb_exec_valid) begin
      owner_q <= arb_exec_ctx;
      owner_valid_q <= 1'b1;
    end
  end

  // write back
  always_comb begin
    exec_wb = '0;
    exec_wb.state = rel_state_q;
    exec_wb.dyn = dyn_q;
    exec_wb.timeout_load = rel_timeout_load_q;
    exec_wb.timeout_value = rel_timeout_q;
    exec_wb.interval = rel_interval_q;
    exec_wb.evt_kind = rel_kind_q;
    exec_wb.evt_status = rel_status_q;
  end

  assign exec_wb_valid = (state_q == X_RELEASE);
  assign exec_ctx = ctx_q;
  assign exec_ready_seen = (state_q == X_STAT_WAIT) && stat_take && poll_q && stat_byte[SR_RDY];

  // data path control
  assign exec_dp_start = (state_q == X_DATA_SETUP);
  assign exec_dp_din = din_q;
  assign exec_dp_restore = (dyn_q.pos.word != '0);
  assign exec_dp_pos = dyn_q.pos;
  assign exec_dp_mask = mask_q;
  assign exec_dp_scram = dyn_q.scram;
  assign exec_dp_tag = op_q.tag;
  assign exec_dp_buf_id = op_q.buf_id;
  assign exec_dp_row = op_q.row;
  assign exec_dp_scramble = op_q.scramble;
  assign exec_dp_stop = (state_q == X_DATA_STOP) || (state_q == X_DATA_END) || (state_q == X_ABORT);
  assign exec_dp_beat_take = beat_fire && din_q;

endmodule
