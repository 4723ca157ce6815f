module pnf_stream_owed_chk
  import pnf_pkg::*;
#(
  parameter  int unsigned NUM_CH = STREAM_NUM_CH,
  localparam int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH,
  localparam int unsigned FREE_WAIT_MAX = 600
) (
  input logic clk,
  input logic rst_n,

  input logic                         assign_fire,
  input pnf_buf_assign_t              assign_data,
  input logic                         staged_fire,
  input pnf_buf_event_t               staged_data,
  input logic [NUM_CH-1:0]            dispatch_fire,
  input pnf_seq_op_t [NUM_CH-1:0]     dispatch_op,
  input logic                         done_fire,
  input pnf_done_t                    done_data,
  input logic [NUM_CH-1:0]            cfg_ch_abort,
  input logic [NUM_CH-1:0]            cfg_ch_offline
);

  localparam int unsigned BUF_IDX_W = $clog2(NUM_BUFS);
  localparam int unsigned CH_IDX_W = $clog2(NUM_CH);

  // one record per page buffer that holds a program
  logic [NUM_BUFS-1:0]            held_q;
  logic [NUM_BUFS-1:0][TAG_W-1:0] tag_q;
  logic [NUM_BUFS-1:0]            staged_q;
  logic [NUM_BUFS-1:0]            swept_q;
  logic [NUM_BUFS-1:0]            started_q;
  logic [NUM_BUFS-1:0][9:0]       wait_q;

  logic [BUF_IDX_W-1:0] assign_index;
  logic [BUF_IDX_W-1:0] staged_index;

  assign assign_index = BUF_IDX_W'({assign_data.ch[CH_IDX_W-1:0], assign_data.buf_id});
  assign staged_index = BUF_IDX_W'({staged_data.ch[CH_IDX_W-1:0], staged_data.buf_id});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      tag_q <= '0;
      staged_q <= '0;
      swept_q <= '0;
      started_q <= '0;
      wait_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (held_q[b] && (cfg_ch_abort[b/BUFS_PER_CH] || cfg_ch_offline[b/BUFS_PER_CH])) begin
          swept_q[b] <= 1'b1;
        end
        if (held_q[b] && dispatch_fire[b/BUFS_PER_CH] &&
            ((dispatch_op[b/BUFS_PER_CH].tag == tag_q[b]) ||
             (dispatch_op[b/BUFS_PER_CH].pair_valid &&
              (dispatch_op[b/BUFS_PER_CH].pair_tag == tag_q[b])))) begin
          started_q[b] <= 1'b1;
        end
        if (held_q[b] && staged_q[b] && swept_q[b] && !started_q[b]) begin
          wait_q[b] <= wait_q[b] + 10'd1;
        end
        if (held_q[b] && done_fire && (done_data.tag == tag_q[b])) begin
          held_q[b] <= 1'b0;
        end
      end

      if (staged_fire) begin
        staged_q[staged_index] <= 1'b1;
      end

      if (assign_fire && assign_data.is_program) begin
        held_q[assign_index] <= 1'b1;
        tag_q[assign_index] <= assign_data.tag;
        staged_q[assign_index] <= 1'b0;
        swept_q[assign_index] <= 1'b0;
        started_q[assign_index] <= 1'b0;
        wait_q[assign_index] <= '0;
      end
    end
  end

  // a swept program whose page has arrived is completed and its buffer freed
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    a_swept_program_freed :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[b]) < FREE_WAIT_MAX);
  end

endmodule

bind pnf_stream_top pnf_stream_owed_chk #(
  .NUM_CH(NUM_CH)
) u_owed_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .assign_fire   (u_core.sched_dmover_assign_valid && u_core.dmover_sched_assign_ready),
  .assign_data   (u_core.sched_dmover_assign),
  .staged_fire   (u_core.dmover_sched_staged_valid && u_core.sched_dmover_staged_ready),
  .staged_data   (u_core.dmover_sched_staged),
  .dispatch_fire (u_core.sched_seq_valid & u_core.seq_sched_ready),
  .dispatch_op   (u_core.sched_seq_op),
  .done_fire     (u_core.sched_cmpl_valid && u_core.cmpl_sched_ready),
  .done_data     (u_core.sched_cmpl_done),
  .cfg_ch_abort  (u_core.cfg_ch_abort),
  .cfg_ch_offline(u_core.cfg_ch_offline)
);
