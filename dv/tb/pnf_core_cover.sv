module pnf_core_cover
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input logic clk,
  input logic rst_n,

  input logic s_axil_awvalid,
  input logic s_axil_arvalid,

  input logic             fe_sched_valid,
  input logic             sched_fe_ready,
  input pnf_sched_entry_t fe_sched_entry,
  input logic             fe_dmover_desc_rvalid,
  input pnf_desc_t        fe_dmover_desc,
  input logic             cmpl_fe_rec_valid,
  input logic             fe_cmpl_rec_ready,
  input pnf_cmpl_rec_t    cmpl_fe_rec,
  input logic [8:0]       fe_cfg_tags_free,

  input logic          [NUM_CH-1:0]              cfg_ch_offline,
  input logic          [NUM_CH-1:0]              cfg_ch_abort,
  input logic          [NUM_CH-1:0][EPOCH_W-1:0] cfg_ch_epoch,
  input pnf_cyc_type_e [NUM_CH-1:0]              phy_cyc_type,

  input logic         [NUM_CH-1:0] sched_seq_valid,
  input logic         [NUM_CH-1:0] seq_sched_ready,
  input pnf_seq_op_t  [NUM_CH-1:0] sched_seq_op,
  input logic         [NUM_CH-1:0] seq_evt_valid,
  input logic         [NUM_CH-1:0] seq_evt_ready,
  input pnf_seq_evt_t [NUM_CH-1:0] seq_evt,

  input logic            [NUM_CH-1:0] seq_dmover_evt_valid,
  input logic            [NUM_CH-1:0] dmover_seq_evt_ready,
  input pnf_seq_dm_evt_t [NUM_CH-1:0] seq_dmover_evt,

  input logic            rrm_sched_retry_valid,
  input logic            sched_rrm_retry_ready,
  input pnf_retry_req_t  rrm_sched_retry,
  input logic            dec_dmover_result_valid,
  input logic            dmover_dec_result_ready,
  input pnf_dec_result_t dec_dmover_result
);

  logic             intake;
  pnf_opclass_e     intake_class;
  logic [T_LEVEL_W-1:0] intake_level;
  logic             data_command;
  logic [7:0]       sg_count;
  logic             completion;
  pnf_status_e      status;
  logic [7:0]       retry_steps;
  logic             tags_in_flight;
  logic             decode;

  assign intake = fe_sched_valid && sched_fe_ready;
  assign intake_class = fe_sched_entry.opclass;
  assign intake_level = fe_sched_entry.t_level;
  assign data_command = fe_dmover_desc_rvalid
                      && ((fe_dmover_desc.opcode == OPC_READ) || (fe_dmover_desc.opcode == OPC_PROGRAM));
  assign sg_count = fe_dmover_desc.sg_count;
  assign completion = cmpl_fe_rec_valid && fe_cmpl_rec_ready;
  assign status = pnf_status_e'(cmpl_fe_rec.status);
  assign retry_steps = cmpl_fe_rec.retry_steps;
  assign tags_in_flight = fe_cfg_tags_free != 9'(NUM_TAGS);
  assign decode = dec_dmover_result_valid && dmover_dec_result_ready;

  // opcodes at intake
  cover_read: cover property (@(posedge clk) intake && intake_class == CLS_READ);
  cover_program: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM);
  cover_erase: cover property (@(posedge clk) intake && intake_class == CLS_ERASE);
  cover_read_id: cover property (@(posedge clk) intake && intake_class == CLS_READ_ID);
  cover_read_status: cover property (@(posedge clk) intake && intake_class == CLS_STATUS);
  cover_reset_lun: cover property (@(posedge clk) intake && intake_class == CLS_RESET);
  cover_set_feature: cover property (@(posedge clk) intake && intake_class == CLS_FEATURE);

  // correction strength of reads and programs
  cover_read_t1: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 1);
  cover_read_t2: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 2);
  cover_read_t3: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 3);
  cover_read_t4: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 4);
  cover_read_t5: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 5);
  cover_read_t6: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 6);
  cover_read_t7: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 7);
  cover_read_t8: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 8);
  cover_read_t9: cover property (@(posedge clk) intake && intake_class == CLS_READ && intake_level == 9);
  cover_program_t1: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 1);
  cover_program_t2: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 2);
  cover_program_t3: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 3);
  cover_program_t4: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 4);
  cover_program_t5: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 5);
  cover_program_t6: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 6);
  cover_program_t7: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 7);
  cover_program_t8: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 8);
  cover_program_t9: cover property (@(posedge clk) intake && intake_class == CLS_PROGRAM && intake_level == 9);

  // buffers and flags
  cover_direct_buffer: cover property (@(posedge clk) data_command && !fe_dmover_desc.flags[FLAG_SG]);
  cover_sg_1: cover property (@(posedge clk) data_command && fe_dmover_desc.flags[FLAG_SG] && sg_count == 1);
  cover_sg_2_to_31: cover property (@(posedge clk)
    data_command && fe_dmover_desc.flags[FLAG_SG] && sg_count >= 2 && sg_count <= 31);
  cover_sg_32: cover property (@(posedge clk) data_command && fe_dmover_desc.flags[FLAG_SG] && sg_count == 32);
  cover_scramble_on: cover property (@(posedge clk)
    intake && intake_class == CLS_PROGRAM && fe_sched_entry.scramble);
  cover_scramble_off: cover property (@(posedge clk)
    intake && intake_class == CLS_PROGRAM && !fe_sched_entry.scramble);

  // completion statuses
  cover_status_success: cover property (@(posedge clk) completion && status == ST_SUCCESS);
  cover_status_program_fail: cover property (@(posedge clk) completion && status == ST_PROGRAM_FAIL);
  cover_status_erase_fail: cover property (@(posedge clk) completion && status == ST_ERASE_FAIL);
  cover_status_timeout: cover property (@(posedge clk) completion && status == ST_TIMEOUT);
  cover_status_uncorrectable: cover property (@(posedge clk) completion && status == ST_UNCORRECTABLE);
  cover_status_write_protected: cover property (@(posedge clk) completion && status == ST_WRITE_PROTECTED);
  cover_status_invalid: cover property (@(posedge clk) completion && status == ST_INVALID);
  cover_status_aborted: cover property (@(posedge clk) completion && status == ST_ABORTED);
  cover_status_offline: cover property (@(posedge clk) completion && status == ST_OFFLINE);
  cover_status_aborted_by_reset: cover property (@(posedge clk) completion && status == ST_ABORTED_BY_RESET);
  cover_status_host_error: cover property (@(posedge clk) completion && status == ST_HOST_ERROR);

  // retry steps of read completions
  cover_retry_steps_0: cover property (@(posedge clk) completion && status == ST_SUCCESS && retry_steps == 0);
  cover_retry_steps_1: cover property (@(posedge clk) completion && retry_steps == 1);
  cover_retry_steps_2: cover property (@(posedge clk) completion && retry_steps == 2);
  cover_retry_steps_3: cover property (@(posedge clk) completion && retry_steps == 3);
  cover_retry_steps_5: cover property (@(posedge clk) completion && retry_steps == 5);
  cover_retry_steps_6: cover property (@(posedge clk) completion && retry_steps == 6);
  cover_retry_steps_7: cover property (@(posedge clk) completion && retry_steps == 7);
  cover_retry_restore: cover property (@(posedge clk)
    rrm_sched_retry_valid && sched_rrm_retry_ready && rrm_sched_retry.restore);

  // decoder outcomes
  cover_decode_corrected: cover property (@(posedge clk)
    decode && !dec_dmover_result.fail && dec_dmover_result.corrected != 0);
  cover_decode_failed: cover property (@(posedge clk) decode && dec_dmover_result.fail);

  // reset in traffic and the first clock after it
  cover_reset_in_traffic: cover property (@(posedge clk) rst_n && tags_in_flight ##1 !rst_n);
  cover_first_clock_access: cover property (@(posedge clk)
    !rst_n ##1 rst_n && (s_axil_awvalid || s_axil_arvalid));

  // reads with a slot landed and no data-out end yet
  logic [NUM_TAGS-1:0] landed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (sched_seq_valid[c] && seq_sched_ready[c]) begin
          landed_q[sched_seq_op[c].tag] <= 1'b0;
        end
        if (seq_evt_valid[c] && seq_evt_ready[c] && (seq_evt[c].kind == EVT_DOUT_DONE)) begin
          landed_q[seq_evt[c].tag] <= 1'b0;
        end
        if (seq_dmover_evt_valid[c] && dmover_seq_evt_ready[c] && (seq_dmover_evt[c].kind == DM_SLOT_LANDED)) begin
          landed_q[seq_dmover_evt[c].tag] <= 1'b1;
        end
      end
    end
  end

  // per channel, merged over the channels
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : gen_ch
    logic                    dispatch;
    logic                    event_taken;
    logic                    commit;
    logic [RETRY_STEP_W-1:0] retry_step_q;
    logic                    retry_seen_q;
    logic [EPOCH_W-1:0]      epoch_q;
    logic                    offline_q;

    assign dispatch = sched_seq_valid[ch] && seq_sched_ready[ch];
    assign event_taken = seq_evt_valid[ch] && seq_evt_ready[ch];
    assign commit = cfg_ch_epoch[ch] != epoch_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q <= '0;
        offline_q <= 1'b0;
      end else begin
        epoch_q <= cfg_ch_epoch[ch];
        offline_q <= cfg_ch_offline[ch];
      end
    end

    // last retry read sent on the channel
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        retry_step_q <= '0;
        retry_seen_q <= 1'b0;
      end else if (dispatch && (sched_seq_op[ch].entry == EP_RETRY_READ)) begin
        retry_step_q <= sched_seq_op[ch].retry_step;
        retry_seen_q <= 1'b1;
      end else if (dispatch && (sched_seq_op[ch].entry == EP_READ)) begin
        retry_seen_q <= 1'b0;
      end
    end

    cover_commit_under_traffic: cover property (@(posedge clk) commit && tags_in_flight);
    cover_commit_in_data_out: cover property (@(posedge clk) commit && phy_cyc_type[ch] == CYC_DOUT);
    cover_commit_in_retry_step_5: cover property (@(posedge clk) commit && retry_seen_q && retry_step_q == 5);
    cover_offline: cover property (@(posedge clk) cfg_ch_offline[ch] && !offline_q && tags_in_flight);
    cover_abort: cover property (@(posedge clk) cfg_ch_abort[ch] && tags_in_flight);

    cover_busy_timeout: cover property (@(posedge clk) event_taken && seq_evt[ch].kind == EVT_TIMEOUT);
    cover_reset_abort: cover property (@(posedge clk) event_taken && seq_evt[ch].kind == EVT_RESET_ABORT);
    cover_reset_in_data_out: cover property (@(posedge clk)
      event_taken && seq_evt[ch].kind == EVT_RESET_ABORT
      && (seq_evt[ch].entry inside {EP_READ, EP_RETRY_READ}) && landed_q[seq_evt[ch].tag]);
    cover_suspended: cover property (@(posedge clk) event_taken && seq_evt[ch].kind == EVT_SUSPENDED);
    cover_not_suspended: cover property (@(posedge clk) event_taken && seq_evt[ch].kind == EVT_NOT_SUSPENDED);
    cover_resumed: cover property (@(posedge clk) event_taken && seq_evt[ch].kind == EVT_RESUMED);

    cover_lun_reset_dispatch: cover property (@(posedge clk) dispatch && sched_seq_op[ch].entry == EP_LUN_RESET);
    cover_pair_read: cover property (@(posedge clk)
      dispatch && sched_seq_op[ch].pair_valid && sched_seq_op[ch].entry == EP_READ);
    cover_pair_program: cover property (@(posedge clk)
      dispatch && sched_seq_op[ch].pair_valid && sched_seq_op[ch].entry == EP_PROGRAM);
    cover_pair_erase: cover property (@(posedge clk)
      dispatch && sched_seq_op[ch].pair_valid && sched_seq_op[ch].entry == EP_ERASE);
  end

endmodule

bind pnf_core pnf_core_cover #(
  .NUM_CH(NUM_CH)
) u_cover (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .s_axil_awvalid         (s_axil_awvalid),
  .s_axil_arvalid         (s_axil_arvalid),
  .fe_sched_valid         (fe_sched_valid),
  .sched_fe_ready         (sched_fe_ready),
  .fe_sched_entry         (fe_sched_entry),
  .fe_dmover_desc_rvalid  (fe_dmover_desc_rvalid),
  .fe_dmover_desc         (fe_dmover_desc),
  .cmpl_fe_rec_valid      (cmpl_fe_rec_valid),
  .fe_cmpl_rec_ready      (fe_cmpl_rec_ready),
  .cmpl_fe_rec            (cmpl_fe_rec),
  .fe_cfg_tags_free       (fe_cfg_tags_free),
  .cfg_ch_offline         (cfg_ch_offline),
  .cfg_ch_abort           (cfg_ch_abort),
  .cfg_ch_epoch           (cfg_ch_epoch),
  .phy_cyc_type           (phy_cyc_type),
  .sched_seq_valid        (sched_seq_valid),
  .seq_sched_ready        (seq_sched_ready),
  .sched_seq_op           (sched_seq_op),
  .seq_evt_valid          (seq_evt_valid),
  .seq_evt_ready          (seq_evt_ready),
  .seq_evt                (seq_evt),
  .seq_dmover_evt_valid   (seq_dmover_evt_valid),
  .dmover_seq_evt_ready   (dmover_seq_evt_ready),
  .seq_dmover_evt         (seq_dmover_evt),
  .rrm_sched_retry_valid  (rrm_sched_retry_valid),
  .sched_rrm_retry_ready  (sched_rrm_retry_ready),
  .rrm_sched_retry        (rrm_sched_retry),
  .dec_dmover_result_valid(dec_dmover_result_valid),
  .dmover_dec_result_ready(dmover_dec_result_ready),
  .dec_dmover_result      (dec_dmover_result)
);
