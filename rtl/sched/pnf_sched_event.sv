module pnf_sched_event
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH,
  localparam int unsigned LUN_IDX_W = $clog2(NUM_LUNS)
) (
  input  logic clk,
  input  logic rst_n,

  // sources
  input  logic            [NUM_CH-1:0] seq_sched_evt_valid,
  output logic            [NUM_CH-1:0] sched_seq_evt_ready,
  input  pnf_seq_evt_t    [NUM_CH-1:0] seq_sched_evt,
  input  logic            rrm_sched_final_valid,
  output logic            sched_rrm_final_ready,
  input  pnf_read_final_t rrm_sched_final,
  input  logic            rrm_sched_retry_valid,
  output logic            sched_rrm_retry_ready,
  input  pnf_retry_req_t  rrm_sched_retry,
  input  logic            dmover_sched_staged_valid,
  output logic            sched_dmover_staged_ready,
  input  pnf_buf_event_t  dmover_sched_staged,
  input  logic            dmover_sched_release_valid,
  output logic            sched_dmover_release_ready,
  input  pnf_buf_event_t  dmover_sched_release,

  // table view for the LUN of a final record
  input  logic [NUM_TAGS-1:0][GLUN_W-1:0] entry_lun,

  // a staged notice may need the completion register
  input  logic cmpl_busy,

  output logic pending,
  output logic staged_entering,

  // event stage register
  output logic                 ev_seq_q,
  output logic                 ev_final_q,
  output logic                 ev_staged_q,
  output logic [CH_W-1:0]      ev_ch_q,
  output logic [LUN_IDX_W-1:0] ev_lun_q,
  output pnf_seq_evt_t         ev_q,
  output logic [TAG_W-1:0]     ev_final_tag_q,
  output logic                 ev_staged_error_q,
  output logic                 ev_staged_buf_q,

  // one-clock strobes
  output logic           retry_valid_q,
  output pnf_retry_req_t retry_q,
  output logic           release_valid_q,
  output pnf_buf_event_t release_q
);

  localparam int unsigned NUM_SRC = NUM_CH + 2;
  localparam int unsigned SRC_W = $clog2(NUM_SRC);
  localparam int unsigned SRC_FINAL = NUM_CH;
  localparam int unsigned SRC_STAGED = NUM_CH + 1;
  localparam int unsigned CH_SHIFT = $clog2(LUNS_PER_CH);
  localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  logic            running_q;
  logic            [NUM_CH-1:0] evt_valid_q;
  pnf_seq_evt_t    [NUM_CH-1:0] evt_q;
  logic            final_valid_q;
  logic            staged_valid_q;

  // step counts and fail maps belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_read_final_t final_q;
  pnf_buf_event_t  staged_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign sched_seq_evt_ready = running_q ? ~evt_valid_q : '0;
  assign sched_rrm_final_ready = running_q & ~final_valid_q;
  assign sched_rrm_retry_ready = running_q & ~retry_valid_q;
  assign sched_dmover_staged_ready = running_q & ~staged_valid_q;
  assign sched_dmover_release_ready = running_q & ~release_valid_q;

  // input registers and the event stage are both counted, so intake waits for a retire in flight
  assign pending = ~running_q | (|evt_valid_q) | final_valid_q | staged_valid_q
                 | ev_seq_q | ev_final_q | ev_staged_q;

  // one source a clock into the event stage
  logic [NUM_SRC-1:0] source_request;
  logic               source_valid;
  logic [SRC_W-1:0]   source_index;
  logic               take_seq;
  logic               take_final;
  logic               take_staged;
  logic [CH_IDX_W-1:0] take_ch;

  always_comb begin
    source_request = '0;
    source_request[NUM_CH-1:0] = evt_valid_q;
    source_request[SRC_FINAL] = final_valid_q;
    source_request[SRC_STAGED] = staged_valid_q & ~cmpl_busy;
  end

  pnf_sched_rr #(
    .WIDTH(NUM_SRC)
  ) u_source_rr (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (source_request),
    .advance    (1'b1),
    .grant_valid(source_valid),
    .grant_index(source_index)
  );

  assign take_seq = source_valid && (source_index < SRC_W'(NUM_CH));
  assign take_final = source_valid && (source_index == SRC_W'(SRC_FINAL));
  assign take_staged = source_valid && (source_index == SRC_W'(SRC_STAGED));
  assign take_ch = CH_IDX_W'(source_index);
  assign staged_entering = take_staged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= '0;
      final_valid_q <= 1'b0;
      staged_valid_q <= 1'b0;
      retry_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c]) begin
          evt_valid_q[c] <= 1'b1;
        end else if (take_seq && (source_index == SRC_W'(c))) begin
          evt_valid_q[c] <= 1'b0;
        end
      end
      if (rrm_sched_final_valid && sched_rrm_final_ready) begin
        final_valid_q <= 1'b1;
      end else if (take_final) begin
        final_valid_q <= 1'b0;
      end
      if (dmover_sched_staged_valid && sched_dmover_staged_ready) begin
        staged_valid_q <= 1'b1;
      end else if (take_staged) begin
        staged_valid_q <= 1'b0;
      end
      retry_valid_q <= rrm_sched_retry_valid & sched_rrm_retry_ready;
      release_valid_q <= dmover_sched_release_valid & sched_dmover_release_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c]) begin
        evt_q[c] <= seq_sched_evt[c];
      end
    end
    if (rrm_sched_final_valid && sched_rrm_final_ready) begin
      final_q <= rrm_sched_final;
    end
    if (rrm_sched_retry_valid && sched_rrm_retry_ready) begin
      retry_q <= rrm_sched_retry;
    end
    if (dmover_sched_staged_valid && sched_dmover_staged_ready) begin
      staged_q <= dmover_sched_staged;
    end
    if (dmover_sched_release_valid && sched_dmover_release_ready) begin
      release_q <= dmover_sched_release;
    end
  end

  // event stage register
  logic [LUN_IDX_W-1:0] seq_lun;

  assign seq_lun = LUN_IDX_W'({take_ch, evt_q[take_ch].lun});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_seq_q <= 1'b0;
      ev_final_q <= 1'b0;
      ev_staged_q <= 1'b0;
    end else begin
      ev_seq_q <= take_seq;
      ev_final_q <= take_final;
      ev_staged_q <= take_staged;
    end
  end

  always_ff @(posedge clk) begin
    if (source_valid) begin
      ev_q <= evt_q[take_ch];
      ev_final_tag_q <= final_q.tag;
      ev_staged_error_q <= staged_q.host_error;
      ev_staged_buf_q <= staged_q.buf_id;
      if (take_final) begin
        ev_ch_q <= CH_W'(entry_lun[final_q.tag] >> CH_SHIFT);
        ev_lun_q <= LUN_IDX_W'(entry_lun[final_q.tag]);
      end else if (take_staged) begin
        ev_ch_q <= staged_q.ch;
        ev_lun_q <= seq_lun;
      end else begin
        ev_ch_q <= CH_W'(take_ch);
        ev_lun_q <= seq_lun;
      end
    end
  end

endmodule
