module pnf_rrm
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input  logic clk,
  input  logic rst_n,

  input  logic             dmover_rrm_page_valid,
  output logic             rrm_dmover_page_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // the corrected count goes to the completion through the data mover
  input  pnf_page_result_t dmover_rrm_page,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic             rrm_dmover_final_valid,
  input  logic             dmover_rrm_final_ready,
  output pnf_read_final_t  rrm_dmover_final,

  output logic            rrm_sched_retry_valid,
  input  logic            sched_rrm_retry_ready,
  output pnf_retry_req_t  rrm_sched_retry,
  output logic            rrm_sched_final_valid,
  input  logic            sched_rrm_final_ready,
  output pnf_read_final_t rrm_sched_final,

  output logic              rrm_soft_dec_valid,
  input  logic              soft_rrm_dec_ready,
  output pnf_soft_dec_cmd_t rrm_soft_dec,

  input  logic          [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len,
  input  pnf_ldpc_cfg_t [NUM_CH-1:0][1:0]                   cfg_ch_ldpc
);
  localparam int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH;
  localparam int unsigned INDEX_W = $clog2(NUM_BUFS);

  typedef enum logic [2:0] {
    CTX_IDLE,
    CTX_RETRY,
    CTX_RETRY_SENT,
    CTX_DECODE,
    CTX_FINAL
  } ctx_state_e;

  logic open_q;

  ctx_state_e      [NUM_BUFS-1:0] ctx_state_q;
  logic            [NUM_BUFS-1:0] ctx_then_final_q;
  pnf_retry_req_t  [NUM_BUFS-1:0] ctx_retry_q;
  pnf_read_final_t [NUM_BUFS-1:0] ctx_final_q;

  // soft loop of each context
  logic [NUM_BUFS-1:0]                  ctx_soft_q;
  logic [NUM_BUFS-1:0]                  ctx_decode_q;
  logic [NUM_BUFS-1:0]                  ctx_bank_q;
  logic [NUM_BUFS-1:0][SOFT_LEN_W-1:0]  ctx_soft_step_q;

  logic [INDEX_W-1:0]      page_index;
  logic                    page_fire;
  logic [RETRY_STEP_W-1:0] table_len;
  logic                    page_clean;
  logic                    page_retry;
  logic                    page_restore;
  logic [SOFT_LEN_W-1:0]   page_soft_len;
  logic                    page_in_loop;
  logic                    page_enter_soft;
  logic                    page_soft_next;
  logic                    page_soft_decode;
  logic                    page_soft_end;
  logic                    page_request;
  logic                    page_request_soft;
  logic [RETRY_STEP_W-1:0] page_request_step;
  logic [SLOTS_PER_PAGE-1:0] page_request_mask;

  logic              [NUM_BUFS-1:0] decode_offer_valid;
  logic              [NUM_BUFS-1:0] decode_offer_ready;
  pnf_soft_dec_cmd_t [NUM_BUFS-1:0] decode_offer;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_W-1:0]  decode_index;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_BUFS-1:0] retry_offer_valid;
  logic [NUM_BUFS-1:0] retry_offer_ready;
  logic [INDEX_W-1:0]  retry_index;
  logic                retry_taken;

  logic [NUM_BUFS-1:0] final_offer_valid;
  logic [NUM_BUFS-1:0] final_offer_ready;
  logic                final_grant;
  logic [INDEX_W-1:0]  final_grant_index;
  logic                final_load_enable;
  pnf_read_final_t     final_q;

  // decision on a page result
  // A read that ran retry steps restores the default offset before its final
  // record, so the die is left at entry 0 when the LUN is released.
  assign page_index = INDEX_W'({dmover_rrm_page.ch, dmover_rrm_page.buf_id});
  assign rrm_dmover_page_ready = open_q && (!dmover_rrm_page_valid || (ctx_state_q[page_index] == CTX_IDLE));
  assign page_fire = dmover_rrm_page_valid && rrm_dmover_page_ready;
  assign table_len = cfg_ch_retry_len[dmover_rrm_page.ch][dmover_rrm_page.epoch[0]];
  assign page_soft_len = cfg_ch_ldpc[dmover_rrm_page.ch][dmover_rrm_page.epoch[0]].soft_len;
  assign page_clean = (dmover_rrm_page.fail_map == '0);

  // A soft pass always comes after at least one other pass, so a page at step 0 is the
  // first pass of a new read. This clears a loop left behind by a read aborted inside it.
  assign page_in_loop = ctx_soft_q[page_index] && (dmover_rrm_page.retry_step != '0);

  // retry loop
  assign page_retry = !page_in_loop && !page_clean && (dmover_rrm_page.retry_step < table_len);
  assign page_enter_soft = !page_in_loop && !page_clean && !page_retry && dmover_rrm_page.ldpc
                           && (page_soft_len != '0);

  // soft loop
  assign page_soft_next = page_in_loop && !ctx_decode_q[page_index]
                          && (ctx_soft_step_q[page_index] < page_soft_len);
  assign page_soft_decode = page_in_loop && !ctx_decode_q[page_index] && !page_soft_next;
  assign page_soft_end = page_in_loop && ctx_decode_q[page_index];

  assign page_restore = page_soft_end
                        || (!page_in_loop && !page_retry && !page_enter_soft && (dmover_rrm_page.retry_step != '0));
  assign page_request = page_retry || page_enter_soft || page_soft_next;
  assign page_request_soft = page_enter_soft || page_soft_next;

  always_comb begin
    page_request_step = '0;
    page_request_mask = dmover_rrm_page.fail_map;
    if (page_retry) begin
      page_request_step = dmover_rrm_page.retry_step + 1'b1;
    end
    if (page_soft_next) begin
      page_request_step = RETRY_STEP_W'(ctx_soft_step_q[page_index]) + 1'b1;
      page_request_mask = ctx_retry_q[page_index].slot_mask;
    end
    if (!page_request) begin
      page_request_mask = '0;
    end
  end

  // the page port opens in the clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q <= '{default: CTX_IDLE};
      ctx_then_final_q <= '0;
      ctx_retry_q <= '0;
      ctx_final_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (retry_offer_valid[b] && retry_offer_ready[b]) begin
          ctx_state_q[b] <= CTX_RETRY_SENT;
        end
        if (retry_taken && (retry_index == INDEX_W'(b))) begin
          ctx_state_q[b] <= ctx_then_final_q[b] ? CTX_FINAL : CTX_IDLE;
        end
        if (decode_offer_valid[b] && decode_offer_ready[b]) begin
          ctx_state_q[b] <= CTX_IDLE;
        end
        if (final_offer_valid[b] && final_offer_ready[b]) begin
          ctx_state_q[b] <= CTX_IDLE;
        end
      end
      if (page_fire) begin
        if (page_request || page_restore) begin
          ctx_state_q[page_index] <= CTX_RETRY;
        end else if (page_soft_decode) begin
          ctx_state_q[page_index] <= CTX_DECODE;
        end else begin
          ctx_state_q[page_index] <= CTX_FINAL;
        end
        ctx_then_final_q[page_index] <= !page_request;

        // the decode command takes its slots from the loop's request
        if (!page_soft_decode) begin
          ctx_retry_q[page_index] <= '{
            tag: dmover_rrm_page.tag,
            ch: dmover_rrm_page.ch,
            lun: dmover_rrm_page.lun,
            retry_step: page_request_step,
            slot_mask: page_request_mask,
            restore: !page_request,
            soft_step: page_request_soft
          };
        end

        // the retry steps of a soft loop are those that ran before it
        ctx_final_q[page_index].ch <= dmover_rrm_page.ch;
        ctx_final_q[page_index].buf_id <= dmover_rrm_page.buf_id;
        ctx_final_q[page_index].tag <= dmover_rrm_page.tag;
        ctx_final_q[page_index].fail_map <= dmover_rrm_page.fail_map;
        ctx_final_q[page_index].soft_done <= page_soft_end;
        if (!page_in_loop) begin
          ctx_final_q[page_index].retry_steps <= (RETRY_STEP_W + 1)'(dmover_rrm_page.retry_step);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_soft_q <= '0;
      ctx_decode_q <= '0;
      ctx_bank_q <= '0;
      ctx_soft_step_q <= '0;
    end else if (page_fire) begin
      ctx_soft_q[page_index] <= page_request_soft || page_soft_decode;
      ctx_decode_q[page_index] <= page_soft_decode;
      if (page_enter_soft) begin
        ctx_bank_q[page_index] <= dmover_rrm_page.epoch[0];
        ctx_soft_step_q[page_index] <= '0;
      end
      if (page_soft_next) begin
        ctx_soft_step_q[page_index] <= ctx_soft_step_q[page_index] + 1'b1;
      end
    end
  end

  // retry and restore requests
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      retry_offer_valid[b] = (ctx_state_q[b] == CTX_RETRY);
      final_offer_valid[b] = (ctx_state_q[b] == CTX_FINAL);
    end
  end

  pnf_dmover_merge #(
    .N    (NUM_BUFS),
    .WIDTH($bits(pnf_retry_req_t))
  ) u_retry_merge (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (retry_offer_valid),
    .in_ready (retry_offer_ready),
    .in_data  (ctx_retry_q),
    .out_valid(rrm_sched_retry_valid),
    .out_ready(sched_rrm_retry_ready),
    .out_data (rrm_sched_retry),
    .out_index(retry_index)
  );

  assign retry_taken = rrm_sched_retry_valid && sched_rrm_retry_ready;

  // soft decode commands
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      decode_offer_valid[b] = (ctx_state_q[b] == CTX_DECODE);
      decode_offer[b] = '{
        ch: CH_W'(b >> 1),
        buf_id: 1'(b),
        slot_mask: ctx_retry_q[b].slot_mask,
        soft_mag: cfg_ch_ldpc[b>>1][ctx_bank_q[b]].soft_mag,
        iter_limit: cfg_ch_ldpc[b>>1][ctx_bank_q[b]].soft_iter_limit
      };
    end
  end

  pnf_dmover_merge #(
    .N    (NUM_BUFS),
    .WIDTH($bits(pnf_soft_dec_cmd_t))
  ) u_decode_merge (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (decode_offer_valid),
    .in_ready (decode_offer_ready),
    .in_data  (decode_offer),
    .out_valid(rrm_soft_dec_valid),
    .out_ready(soft_rrm_dec_ready),
    .out_data (rrm_soft_dec),
    .out_index(decode_index)
  );

  // final records go to the scheduler and the data mover, each at its own pace
  assign final_load_enable = (!rrm_sched_final_valid || sched_rrm_final_ready)
                             && (!rrm_dmover_final_valid || dmover_rrm_final_ready);

  pnf_dmover_arb #(
    .N(NUM_BUFS)
  ) u_final_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (final_offer_valid),
    .req_enable ({NUM_BUFS{final_load_enable}}),
    .req_ready  (final_offer_ready),
    .grant_valid(final_grant),
    .grant_index(final_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrm_sched_final_valid <= 1'b0;
      rrm_dmover_final_valid <= 1'b0;
      final_q <= '0;
    end else begin
      if (sched_rrm_final_ready) begin
        rrm_sched_final_valid <= 1'b0;
      end
      if (dmover_rrm_final_ready) begin
        rrm_dmover_final_valid <= 1'b0;
      end
      if (final_grant) begin
        rrm_sched_final_valid <= 1'b1;
        rrm_dmover_final_valid <= 1'b1;
        final_q <= ctx_final_q[final_grant_index];
      end
    end
  end

  assign rrm_sched_final = final_q;
  assign rrm_dmover_final = final_q;

endmodule
