module pnf_dmover_buf
  import pnf_pkg::*;
  import pnf_dmover_pkg::*;
#(
  parameter int unsigned BUF_INDEX = 0
) (
  input logic clk,
  input logic rst_n,

  // assignment and descriptor
  input logic            start,
  /* verilator lint_off UNUSEDSIGNAL */
  // channel and buffer fields select this context and are not stored
  input pnf_buf_assign_t start_assign,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic               desc_load,
  input logic [HADDR_W-1:0] desc_data_ptr,
  input logic [HADDR_W-1:0] desc_meta_ptr,
  input logic               desc_sg,
  input logic [7:0]         desc_sg_count,

  // sequencer, decoder, encoder and recovery
  input logic            landed,
  input logic            abort,
  input pnf_status_e     abort_status,
  input logic            evt_soft,
  input logic                      final_load,
  input logic [SLOTS_PER_PAGE-1:0] final_fail_map,
  input logic [RETRY_STEP_W:0]     final_retry_steps,
  input logic                      final_soft_done,
  input logic                      dec_done,
  input logic                      dec_soft,
  input logic [SLOT_W-1:0]         dec_slot,
  input logic                      dec_fail,
  input logic [NERR_W-1:0]         dec_corrected,
  input logic [LDPC_ITER_W-1:0]    dec_iterations,
  input logic            enc_done,

  // host reads
  input  logic                  rd_word,
  input  logic [SLOT_W-1:0]     rd_word_slot,
  output logic                  slot_complete,
  input  logic                  rd_burst_done,
  input  logic                  rd_error,
  input  logic                  list_beat,
  input  pnf_dmover_list_beat_t list_info,

  // host writes
  input logic wr_burst_done,
  input logic wr_error,

  // scatter-gather entries
  output logic                  ram_req_valid,
  input  logic                  ram_req_ready,
  output logic [SG_ENTRY_W-1:0] ram_req_entry,
  input  logic                  ram_rvalid,
  input  logic [HADDR_W-1:0]    ram_entry_addr,
  input  logic [POS_W-1:0]      ram_entry_words,

  // offers
  output logic                 rd_offer_valid,
  input  logic                 rd_offer_ready,
  output pnf_dmover_rd_offer_t rd_offer,
  output logic                 wr_offer_valid,
  input  logic                 wr_offer_ready,
  output pnf_dmover_wr_offer_t wr_offer,
  output logic                 page_valid,
  input  logic                 page_ready,
  output pnf_page_result_t     page,
  output logic                 done_valid,
  input  logic                 done_ready,
  output pnf_done_t            done,
  input  logic                 done_taken,
  output logic                 release_valid,
  input  logic                 release_ready,
  output pnf_buf_event_t       release_evt,
  output logic                 staged_valid,
  input  logic                 staged_ready,
  output pnf_buf_event_t       staged_evt,

  // context
  output logic [TAG_W-1:0]     buf_tag,
  output logic [T_LEVEL_W-1:0] buf_t_level,
  output logic                 buf_bank,
  output logic                 buf_retry,
  output logic                 accept_landed,
  output logic                 accept_abort,
  output logic                 accept_final
);

  localparam logic [CH_W-1:0] CH = CH_W'(BUF_INDEX >> 1);
  localparam logic BUF_ID = 1'(BUF_INDEX);
  localparam logic [POS_W-1:0] PAGE_END = POS_W'(PAGE_WORDS);
  localparam int unsigned CNT_W = 6;
  localparam logic [RETRY_STEP_W-1:0] MAX_STEP = '1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DESC,
    ST_LIST,
    ST_LOAD,
    ST_ACTIVE,
    ST_STAGED,
    ST_DONE,
    ST_DONE_WAIT,
    ST_RELEASE
  } state_e;

  state_e                    state_q;
  logic [TAG_W-1:0]          tag_q;
  logic                      program_q;
  logic [T_LEVEL_W-1:0]      t_level_q;
  logic [CLUN_W-1:0]         lun_q;
  logic [EPOCH_W-1:0]        epoch_q;
  logic [HADDR_W-1:0]        meta_ptr_q;
  logic [7:0]                sg_count_q;

  // cursor into host memory
  logic [HADDR_W-1:0]        cur_addr_q;
  logic [POS_W-1:0]          cur_left_q;
  logic [SG_ENTRY_W-1:0]     cur_entry_q;
  logic                      cur_wait_q;
  logic                      ram_req_q;
  logic                      ram_inflight_q;
  logic [POS_W-1:0]          pos_q;
  logic [SG_BEAT_W:0]        list_left_q;
  logic [POS_W+4:0]          list_words_q;
  logic                      list_bad_q;
  logic                      host_err_q;
  logic                      meta_done_q;

  // outstanding requests
  logic [CNT_W-1:0]          rd_out_q;
  logic [CNT_W-1:0]          wr_out_q;
  logic [CNT_W-1:0]          dec_out_q;
  logic [CNT_W-1:0]          enc_count_q;
  logic [SLOTS_PER_PAGE-1:0][CNT_W-1:0] slot_words_q;

  // decode results
  logic [SLOTS_PER_PAGE-1:0] good_q;
  logic [SLOTS_PER_PAGE-1:0] fail_q;
  logic [SLOTS_PER_PAGE-1:0] got_q;
  logic [SLOTS_PER_PAGE-1:0] expect_q;
  logic [RETRY_STEP_W:0]     step_q;
  logic                      soft_q;
  logic [RETRY_STEP_W:0]     soft_retry_steps_q;
  logic [RETRY_STEP_W:0]     abort_retry_steps;
  logic [NERR_W-1:0]         max_corr_q;
  logic [LDPC_ITER_W-1:0]    pass_iter_q;
  logic [LDPC_ITER_W-1:0]    last_iter_q;
  logic                      pass_combine_q;
  logic                      final_q;
  logic [SLOTS_PER_PAGE-1:0] final_fail_q;
  logic [RETRY_STEP_W:0]     final_steps_q;
  logic                      final_soft_q;
  logic                      aborted_q;
  pnf_status_e               abort_status_q;

  logic                      in_use;
  logic                      is_read;
  logic                      is_program;
  logic                      ram_busy;
  logic [SLOT_W-1:0]         cur_slot;
  logic                      slot_writable;
  logic                      slot_skip;
  logic [POS_W-1:0]          to_4k;
  logic [POS_W-1:0]          span;
  logic [POS_W-1:0]          entry_limit;
  logic [POS_W-1:0]          burst_words;
  logic                      data_phase;
  logic                      list_phase;
  logic                      advance;
  logic                      skip_advance;
  logic                      rd_grant;
  logic                      wr_grant;
  logic                      rd_data_offer;
  logic                      wr_data_offer;
  logic                      list_complete;
  logic                      drained;
  logic                      read_finished;
  logic                      program_finished;
  logic [SG_ENTRY_W-1:0]     entry_lo;
  logic [SG_ENTRY_W-1:0]     entry_hi;
  logic                      use_lo;
  logic                      use_hi;
  logic [POS_W+4:0]          list_words_next;
  logic                      list_beat_bad;
  pnf_status_e               done_status;

  assign in_use = (state_q != ST_IDLE);
  assign is_program = program_q;
  assign is_read = !program_q;
  assign ram_busy = ram_req_q || ram_inflight_q;
  assign buf_tag = tag_q;
  assign buf_t_level = t_level_q;
  assign buf_bank = epoch_q[0];
  assign buf_retry = (step_q != '0);
  assign abort_retry_steps = soft_q ? soft_retry_steps_q : step_q;

  assign accept_landed = is_read && (state_q != ST_IDLE) && (state_q < ST_DONE) && !aborted_q && !final_q;
  assign accept_abort = accept_landed;
  assign accept_final = accept_landed;

  // burst size
  // A burst ends at the next 4 KiB boundary, at the end of the current
  // scatter-gather entry and at the end of the job span.
  assign list_phase = (state_q == ST_LIST);
  assign cur_slot = pos_q[POS_W-2 -: SLOT_W];
  assign to_4k = POS_W'(BEATS_PER_4K) - POS_W'(cur_addr_q[11:5]);

  always_comb begin
    if (list_phase) begin
      span = POS_W'(list_left_q);
    end else if (is_program) begin
      span = PAGE_END - pos_q;
    end else begin
      span = POS_W'(DATA_WORDS_PER_SLOT) - POS_W'(pos_q[4:0]);
    end
    entry_limit = list_phase ? PAGE_END : cur_left_q;
    burst_words = span;
    if (entry_limit < burst_words) begin
      burst_words = entry_limit;
    end
    if (to_4k < burst_words) begin
      burst_words = to_4k;
    end
  end

  // slot order for host writes
  assign slot_writable = final_q || good_q[cur_slot];
  assign slot_skip = final_q && final_fail_q[cur_slot];

  assign data_phase = (state_q == ST_ACTIVE) && !aborted_q && !list_bad_q && !cur_wait_q
                      && (pos_q != PAGE_END);
  assign rd_data_offer = data_phase && is_program && meta_done_q;
  assign wr_data_offer = data_phase && is_read && slot_writable && !slot_skip;
  assign skip_advance = data_phase && is_read && slot_writable && slot_skip;

  // offers
  always_comb begin
    rd_offer_valid = 1'b0;
    rd_offer = '{addr: cur_addr_q, len: AXI_LEN_W'(burst_words - 1'b1), kind: RD_DATA, pos: pos_q};
    if (list_phase && (list_left_q != '0) && !aborted_q) begin
      rd_offer_valid = 1'b1;
      rd_offer.kind = RD_LIST;
    end else if ((state_q == ST_ACTIVE) && is_program && !list_bad_q && !meta_done_q) begin
      rd_offer_valid = 1'b1;
      rd_offer = '{addr: meta_ptr_q, len: '0, kind: RD_META, pos: '0};
    end else if (rd_data_offer) begin
      rd_offer_valid = 1'b1;
    end
  end

  always_comb begin
    wr_offer_valid = 1'b0;
    wr_offer = '{addr: cur_addr_q, len: AXI_LEN_W'(burst_words - 1'b1), meta: 1'b0, pos: pos_q};
    if (wr_data_offer) begin
      wr_offer_valid = 1'b1;
    end else if ((state_q == ST_ACTIVE) && is_read && final_q && !aborted_q && !list_bad_q
                 && (pos_q == PAGE_END) && !meta_done_q) begin
      wr_offer_valid = 1'b1;
      wr_offer = '{addr: meta_ptr_q, len: '0, meta: 1'b1, pos: '0};
    end
  end

  assign rd_grant = rd_offer_valid && rd_offer_ready;
  assign wr_grant = wr_offer_valid && wr_offer_ready;
  assign advance = (rd_grant && (rd_offer.kind != RD_META)) || (wr_grant && !wr_offer.meta)
                   || skip_advance;

  assign ram_req_valid = ram_req_q;
  assign ram_req_entry = cur_entry_q;

  // list checks, only entries below the count take part
  assign entry_lo = {list_info.index, 1'b0};
  assign entry_hi = {list_info.index, 1'b1};
  assign use_lo = 8'(entry_lo) < sg_count_q;
  assign use_hi = 8'(entry_hi) < sg_count_q;
  assign list_words_next = list_words_q + (use_lo ? (POS_W + 5)'(list_info.words_lo) : '0)
                           + (use_hi ? (POS_W + 5)'(list_info.words_hi) : '0);
  assign list_beat_bad = (use_lo && list_info.bad_lo) || (use_hi && list_info.bad_hi) || rd_error;

  assign list_complete = list_phase && (list_left_q == '0) && (rd_out_q == '0);
  assign drained = (rd_out_q == '0) && (wr_out_q == '0) && (dec_out_q == '0) && !ram_busy;
  assign read_finished = is_read && drained
                         && (aborted_q || (final_q && (pos_q == PAGE_END) && (meta_done_q || list_bad_q)));
  assign program_finished = is_program && drained
                            && (list_bad_q || (meta_done_q && (pos_q == PAGE_END)
                                               && (enc_count_q == CNT_W'(SLOTS_PER_PAGE))));

  // slot words of a program
  assign slot_complete = rd_word && (slot_words_q[rd_word_slot] == CNT_W'(SLOT_WRITES - 1));

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_DESC;
          end
        end
        ST_DESC: begin
          if (desc_load) begin
            if (!desc_sg || aborted_q) begin
              state_q <= ST_ACTIVE;
            end else if ((desc_sg_count == '0) || (32'(desc_sg_count) > SG_MAX)) begin
              state_q <= ST_ACTIVE;
            end else begin
              state_q <= ST_LIST;
            end
          end
        end
        ST_LIST: begin
          if (list_complete) begin
            if (aborted_q || list_bad_q || (list_words_q != (POS_W + 5)'(PAGE_WORDS))) begin
              state_q <= ST_ACTIVE;
            end else begin
              state_q <= ST_LOAD;
            end
          end
        end
        ST_LOAD: begin
          if (ram_rvalid) begin
            state_q <= ST_ACTIVE;
          end
        end
        ST_ACTIVE: begin
          if (read_finished) begin
            state_q <= ST_DONE;
          end else if (program_finished) begin
            state_q <= ST_STAGED;
          end
        end
        ST_STAGED: begin
          if (staged_ready) begin
            state_q <= ST_IDLE;
          end
        end
        ST_DONE: begin
          if (done_ready) begin
            state_q <= ST_DONE_WAIT;
          end
        end
        ST_DONE_WAIT: begin
          if (done_taken) begin
            state_q <= ST_RELEASE;
          end
        end
        ST_RELEASE: begin
          if (release_ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // command context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      program_q <= 1'b0;
      t_level_q <= '0;
      lun_q <= '0;
      epoch_q <= '0;
      meta_ptr_q <= '0;
      sg_count_q <= '0;
    end else begin
      if (start) begin
        tag_q <= start_assign.tag;
        program_q <= start_assign.is_program;
        t_level_q <= start_assign.t_level;
        lun_q <= start_assign.lun;
        epoch_q <= start_assign.epoch;
      end
      if (desc_load) begin
        meta_ptr_q <= desc_meta_ptr;
        sg_count_q <= desc_sg_count;
      end
    end
  end

  // cursor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_addr_q <= '0;
      cur_left_q <= '0;
      cur_entry_q <= '0;
      cur_wait_q <= 1'b0;
      ram_req_q <= 1'b0;
      ram_inflight_q <= 1'b0;
      pos_q <= '0;
      list_left_q <= '0;
      meta_done_q <= 1'b0;
    end else begin
      if (ram_req_valid && ram_req_ready) begin
        ram_req_q <= 1'b0;
        ram_inflight_q <= 1'b1;
      end
      if (ram_rvalid) begin
        ram_inflight_q <= 1'b0;
        cur_wait_q <= 1'b0;
        cur_addr_q <= ram_entry_addr;
        cur_left_q <= ram_entry_words;
        pos_q <= (state_q == ST_LOAD) ? '0 : pos_q;
      end

      if (start) begin
        pos_q <= '0;
        meta_done_q <= 1'b0;
        cur_wait_q <= 1'b0;
        cur_entry_q <= '0;
      end

      if (desc_load) begin
        cur_addr_q <= desc_data_ptr;
        cur_left_q <= PAGE_END;
        list_left_q <= (SG_BEAT_W + 1)'((9'(desc_sg_count) + 9'd1) >> 1);
      end

      if (list_complete) begin
        pos_q <= '0;
      end
      if (list_complete && !(aborted_q || list_bad_q || (list_words_q != (POS_W + 5)'(PAGE_WORDS)))) begin
        ram_req_q <= 1'b1;
        cur_wait_q <= 1'b1;
        cur_entry_q <= '0;
      end

      if (advance) begin
        cur_addr_q <= cur_addr_q + {(HADDR_W - POS_W - 5)'(0), burst_words, 5'd0};
        if (list_phase) begin
          list_left_q <= list_left_q - (SG_BEAT_W + 1)'(burst_words);
          pos_q <= pos_q + burst_words;
        end else begin
          cur_left_q <= cur_left_q - burst_words;
          pos_q <= pos_q + burst_words;
          // next entry once this one is used up
          if ((cur_left_q == burst_words) && ((pos_q + burst_words) != PAGE_END)) begin
            cur_wait_q <= 1'b1;
            ram_req_q <= 1'b1;
            cur_entry_q <= cur_entry_q + 1'b1;
          end
        end
      end

      // a bad list writes nothing, so whole slots are passed over
      if ((state_q == ST_ACTIVE) && is_read && list_bad_q && !aborted_q && slot_writable
          && (pos_q != PAGE_END)) begin
        pos_q <= pos_q + POS_W'(DATA_WORDS_PER_SLOT);
      end

      if ((rd_grant && (rd_offer.kind == RD_META)) || (wr_grant && wr_offer.meta)) begin
        meta_done_q <= 1'b1;
      end
    end
  end

  // list checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_words_q <= '0;
      list_bad_q <= 1'b0;
    end else begin
      if (start) begin
        list_words_q <= '0;
        list_bad_q <= 1'b0;
      end
      if (desc_load && desc_sg && ((desc_sg_count == '0) || (32'(desc_sg_count) > SG_MAX))) begin
        list_bad_q <= 1'b1;
      end
      if (list_beat) begin
        list_words_q <= list_words_next;
        list_bad_q <= list_bad_q || list_beat_bad;
      end
      if (list_complete && (list_words_q != (POS_W + 5)'(PAGE_WORDS))) begin
        list_bad_q <= 1'b1;
      end
    end
  end

  // outstanding counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      dec_out_q <= '0;
      enc_count_q <= '0;
      host_err_q <= 1'b0;
    end else begin
      rd_out_q <= rd_out_q + CNT_W'(rd_grant) - CNT_W'(rd_burst_done);
      wr_out_q <= wr_out_q + CNT_W'(wr_grant) - CNT_W'(wr_burst_done);
      // soft decode jobs come from the soft store, not from landed slots
      dec_out_q <= dec_out_q + CNT_W'(landed) - CNT_W'(dec_done && !dec_soft);
      if (start) begin
        enc_count_q <= '0;
        host_err_q <= 1'b0;
      end else begin
        if (enc_done) begin
          enc_count_q <= enc_count_q + 1'b1;
        end
        if (rd_error || wr_error) begin
          host_err_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_words_q <= '0;
    end else if (start) begin
      slot_words_q <= '0;
    end else if (rd_word) begin
      slot_words_q[rd_word_slot] <= slot_words_q[rd_word_slot] + 1'b1;
    end
  end

  // decode results and recovery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_q <= '0;
      fail_q <= '0;
      got_q <= '0;
      expect_q <= '0;
      step_q <= '0;
      max_corr_q <= '0;
      pass_iter_q <= '0;
      last_iter_q <= '0;
      pass_combine_q <= 1'b0;
      final_q <= 1'b0;
      final_fail_q <= '0;
      final_steps_q <= '0;
      final_soft_q <= 1'b0;
      aborted_q <= 1'b0;
      abort_status_q <= ST_SUCCESS;
      soft_q <= 1'b0;
      soft_retry_steps_q <= '0;
    end else begin
      if (start) begin
        good_q <= '0;
        fail_q <= '0;
        got_q <= '0;
        expect_q <= '1;
        step_q <= '0;
        max_corr_q <= '0;
        pass_iter_q <= '0;
        last_iter_q <= '0;
        pass_combine_q <= 1'b0;
        final_q <= 1'b0;
        final_fail_q <= '0;
        final_steps_q <= '0;
        final_soft_q <= 1'b0;
        aborted_q <= 1'b0;
        soft_q <= 1'b0;
        soft_retry_steps_q <= '0;
      end else begin
        if (dec_done && !aborted_q) begin
          got_q[dec_slot] <= 1'b1;
          good_q[dec_slot] <= !dec_fail;
          fail_q[dec_slot] <= dec_fail;
          if (!dec_fail && (dec_corrected > max_corr_q)) begin
            max_corr_q <= dec_corrected;
          end
          if (dec_iterations > pass_iter_q) begin
            pass_iter_q <= dec_iterations;
          end
        end
        // a pass ends when its page result leaves
        if (page_valid && page_ready) begin
          step_q <= step_q + 1'b1;
          expect_q <= fail_q;
          got_q <= '0;
          pass_iter_q <= '0;
          pass_combine_q <= 1'b0;
          // a soft step only combines its slots, so the decode pass before it keeps its count
          if (!pass_combine_q) begin
            last_iter_q <= pass_iter_q;
          end
        end
        if (landed && evt_soft) begin
          pass_combine_q <= 1'b1;
        end
        if (final_load) begin
          final_q <= 1'b1;
          final_fail_q <= final_fail_map;
          final_steps_q <= final_retry_steps;
          final_soft_q <= final_soft_done;
        end

        // The first soft event comes after the page result of the last retry step, and
        // that page result counted one pass more than there were retry steps.
        if (evt_soft && !soft_q) begin
          soft_q <= 1'b1;
          soft_retry_steps_q <= step_q - 1'b1;
        end
        if (abort) begin
          aborted_q <= 1'b1;
          abort_status_q <= abort_status;
        end
      end
    end
  end

  // page result once every expected slot has a result
  assign page_valid = is_read && in_use && (state_q < ST_DONE)
                      && !aborted_q && !final_q && (expect_q != '0) && (got_q == expect_q);
  assign page = '{
    ch: CH,
    buf_id: BUF_ID,
    tag: tag_q,
    lun: lun_q,
    epoch: epoch_q,
    retry_step: (step_q > (RETRY_STEP_W + 1)'(MAX_STEP)) ? MAX_STEP : RETRY_STEP_W'(step_q),
    fail_map: fail_q,
    max_corrected: max_corr_q,
    ldpc: t_level_q == ECC_LDPC
  };

  // done record
  always_comb begin
    if (aborted_q) begin
      done_status = abort_status_q;
    end else if (host_err_q) begin
      done_status = ST_HOST_ERROR;
    end else if (list_bad_q) begin
      done_status = ST_INVALID;
    end else if (final_fail_q != '0) begin
      done_status = ST_UNCORRECTABLE;
    end else begin
      done_status = ST_SUCCESS;
    end
  end

  assign done_valid = (state_q == ST_DONE);
  assign done = '{
    tag: tag_q,
    status: done_status,
    lun_valid: 1'b1,
    glun: {CH, lun_q},
    retry_steps: aborted_q ? 8'(abort_retry_steps) : 8'(final_steps_q),
    max_corrected: 8'(max_corr_q),
    fail_map: aborted_q ? '0 : final_fail_q,
    info: read_info(t_level_q, last_iter_q, final_soft_q && !aborted_q)
  };

  assign release_valid = (state_q == ST_RELEASE);
  assign release_evt = '{ch: CH, buf_id: BUF_ID, host_error: host_err_q};

  assign staged_valid = (state_q == ST_STAGED);
  assign staged_evt = '{ch: CH, buf_id: BUF_ID, host_error: host_err_q || list_bad_q};

endmodule
