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

  input  logic [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len
);
  localparam int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH;
  localparam int unsigned INDEX_W = $clog2(NUM_BUFS);

  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_RETRY,
    CTX_RETRY_SENT,
    CTX_FINAL
  } ctx_state_e;

  logic open_q;

  ctx_state_e      [NUM_BUFS-1:0] ctx_state_q;
  logic            [NUM_BUFS-1:0] ctx_then_final_q;
  pnf_retry_req_t  [NUM_BUFS-1:0] ctx_retry_q;
  pnf_read_final_t [NUM_BUFS-1:0] ctx_final_q;

  logic [INDEX_W-1:0]      page_index;
  logic                    page_fire;
  logic [RETRY_STEP_W-1:0] table_len;
  logic                    page_clean;
  logic                    page_retry;
  logic                    page_restore;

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
  assign page_clean = (dmover_rrm_page.fail_map == '0);
  assign page_retry = !page_clean && (dmover_rrm_page.retry_step < table_len);
  assign page_restore = !page_retry && (dmover_rrm_page.retry_step != '0);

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
        if (final_offer_valid[b] && final_offer_ready[b]) begin
          ctx_state_q[b] <= CTX_IDLE;
        end
      end
      if (page_fire) begin
        ctx_state_q[page_index] <= (page_retry || page_restore) ? CTX_RETRY : CTX_FINAL;
        ctx_then_final_q[page_index] <= !page_retry;
        ctx_retry_q[page_index] <= '{
          tag: dmover_rrm_page.tag,
          ch: dmover_rrm_page.ch,
          lun: dmover_rrm_page.lun,
          retry_step: page_retry ? dmover_rrm_page.retry_step + 1'b1 : '0,
          slot_mask: page_retry ? dmover_rrm_page.fail_map : '0,
          restore: !page_retry,
          soft_step: 1'b0
        };
        ctx_final_q[page_index] <= '{
          ch: dmover_rrm_page.ch,
          buf_id: dmover_rrm_page.buf_id,
          tag: dmover_rrm_page.tag,
          retry_steps: (RETRY_STEP_W + 1)'(dmover_rrm_page.retry_step),
          fail_map: dmover_rrm_page.fail_map,
          soft_done: 1'b0
        };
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
