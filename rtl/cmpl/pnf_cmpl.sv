module pnf_cmpl
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input  logic clk,
  input  logic rst_n,

  input  logic      fe_cmpl_valid,
  output logic      cmpl_fe_ready,
  input  pnf_done_t fe_cmpl_done,

  input  logic      sched_cmpl_valid,
  output logic      cmpl_sched_ready,
  input  pnf_done_t sched_cmpl_done,

  input  logic         [NUM_CH-1:0] seq_cmpl_evt_valid,
  output logic         [NUM_CH-1:0] cmpl_seq_evt_ready,
  input  pnf_seq_evt_t [NUM_CH-1:0] seq_cmpl_evt,

  input  logic      dmover_cmpl_valid,
  output logic      cmpl_dmover_ready,
  input  pnf_done_t dmover_cmpl_done,

  output logic          cmpl_fe_rec_valid,
  input  logic          fe_cmpl_rec_ready,
  output pnf_cmpl_rec_t cmpl_fe_rec,

  output logic [NUM_LUNS-1:0][15:0] cmpl_cfg_err_count,
  output logic [NUM_LUNS-1:0][15:0] cmpl_cfg_soft_count
);

  localparam int unsigned SRC_FE = 0;
  localparam int unsigned SRC_SCHED = 1;
  localparam int unsigned SRC_DMOVER = 2;
  localparam int unsigned SRC_SEQ = 3;
  localparam int unsigned NUM_SRC = SRC_SEQ + NUM_CH;
  localparam int unsigned SRC_W = $clog2(NUM_SRC);
  localparam int unsigned COUNT_W = TAG_W + 1;

  typedef struct packed {
    logic [3:0]  status;
    logic [7:0]  retry_steps;
    logic [7:0]  max_corrected;
    logic [15:0] fail_map;
    logic [31:0] info;
  } pnf_record_t;

  localparam int unsigned RECORD_BITS = $bits(pnf_record_t);

  // source holding registers
  logic                    running_q;
  logic      [NUM_SRC-1:0] src_valid;
  pnf_done_t [NUM_SRC-1:0] src_done;
  logic      [NUM_SRC-1:0] src_ready;
  logic      [NUM_SRC-1:0] src_keep;
  logic      [NUM_SRC-1:0] hold_valid_q;
  pnf_done_t [NUM_SRC-1:0] hold_q;

  // arbiter
  logic [NUM_SRC-1:0] grant;
  logic [SRC_W-1:0]   grant_index;
  logic               grant_any;
  logic [SRC_W-1:0]   rr_next_q;
  pnf_done_t          granted;

  // tag order queue
  logic [TAG_W-1:0]   order_q [NUM_TAGS];
  logic [TAG_W-1:0]   order_wr_ptr_q;
  logic [TAG_W-1:0]   order_rd_ptr_q;
  logic [COUNT_W-1:0] order_count_q;
  logic               order_pop;

  // record ram and output buffer
  logic [RECORD_BITS-1:0] record_rdata;
  logic                   rd_pending_q;
  logic [TAG_W-1:0]       rd_tag_q;
  pnf_cmpl_rec_t          out_q [2];
  logic                   out_head_q;
  logic [1:0]             out_count_q;
  logic                   out_pop;
  logic                   out_push;

  // error counters
  logic                  err_inc_q;
  logic [GLUN_W-1:0]     err_glun_q;
  logic [NUM_LUNS-1:0][15:0] err_count_q;
  logic                  soft_inc_q;
  logic [NUM_LUNS-1:0][15:0] soft_count_q;

  // sources as done records
  always_comb begin
    src_valid[SRC_FE] = fe_cmpl_valid;
    src_done[SRC_FE] = fe_cmpl_done;
    src_keep[SRC_FE] = 1'b1;
    src_valid[SRC_SCHED] = sched_cmpl_valid;
    src_done[SRC_SCHED] = sched_cmpl_done;
    src_keep[SRC_SCHED] = 1'b1;
    src_valid[SRC_DMOVER] = dmover_cmpl_valid;
    src_done[SRC_DMOVER] = dmover_cmpl_done;
    src_keep[SRC_DMOVER] = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      src_valid[SRC_SEQ + ch] = seq_cmpl_evt_valid[ch];
      src_done[SRC_SEQ + ch] = '{
        tag: seq_cmpl_evt[ch].tag,
        status: seq_cmpl_evt[ch].status,
        lun_valid: 1'b1,
        glun: {CH_W'(ch), seq_cmpl_evt[ch].lun},
        retry_steps: '0,
        max_corrected: '0,
        fail_map: '0,
        info: seq_cmpl_evt[ch].result
      };
      src_keep[SRC_SEQ + ch] = posts_completion(seq_cmpl_evt[ch].kind, seq_cmpl_evt[ch].entry);
    end
  end

  function automatic logic posts_completion(input pnf_seq_evt_e kind, input pnf_entry_e entry);
    logic terminal;
    logic entry_match;
    terminal = (kind == EVT_DONE) || (kind == EVT_TIMEOUT) || (kind == EVT_RESET_ABORT);
    entry_match = (entry == EP_PROGRAM) || (entry == EP_ERASE) || (entry == EP_READ_ID) ||
                  (entry == EP_READ_STATUS) || (entry == EP_RESET) || (entry == EP_FEATURE);
    return terminal && entry_match;
  endfunction

  // a held record leaves when granted, so ready comes from flops only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign src_ready = {NUM_SRC{running_q}} & (~hold_valid_q | grant);
  assign cmpl_fe_ready = src_ready[SRC_FE];
  assign cmpl_sched_ready = src_ready[SRC_SCHED];
  assign cmpl_dmover_ready = src_ready[SRC_DMOVER];
  assign cmpl_seq_evt_ready = src_ready[SRC_SEQ +: NUM_CH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      hold_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          hold_valid_q[s] <= src_keep[s];
          hold_q[s] <= src_done[s];
        end else if (grant[s]) begin
          hold_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  // round robin over held records
  always_comb begin
    grant = '0;
    grant_index = '0;
    grant_any = 1'b0;
    for (int k = 0; k < NUM_SRC; k++) begin
      int s;
      s = int'(rr_next_q) + k;
      if (s >= NUM_SRC) begin
        s = s - NUM_SRC;
      end
      if (!grant_any && hold_valid_q[s]) begin
        grant_any = 1'b1;
        grant_index = SRC_W'(s);
      end
    end
    if (grant_any) begin
      grant[grant_index] = 1'b1;
    end
    granted = hold_q[grant_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next_q <= '0;
    end else if (grant_any) begin
      rr_next_q <= (grant_index == SRC_W'(NUM_SRC - 1)) ? '0 : grant_index + SRC_W'(1);
    end
  end

  // tag order queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_ptr_q <= '0;
      order_rd_ptr_q <= '0;
      order_count_q <= '0;
    end else begin
      if (grant_any) begin
        order_wr_ptr_q <= order_wr_ptr_q + TAG_W'(1);
      end
      if (order_pop) begin
        order_rd_ptr_q <= order_rd_ptr_q + TAG_W'(1);
      end
      if (grant_any && !order_pop) begin
        order_count_q <= order_count_q + COUNT_W'(1);
      end else if (!grant_any && order_pop) begin
        order_count_q <= order_count_q - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      order_q[order_wr_ptr_q] <= granted.tag;
    end
  end

  // record ram, one record per tag
  pnf_ram_1r1w #(
    .DEPTH(NUM_TAGS),
    .WIDTH(RECORD_BITS)
  ) u_record_ram (
    .clk      (clk),
    .ram_we   (grant_any),
    .ram_waddr(granted.tag),
    .ram_wdata({granted.status[3:0], granted.retry_steps, granted.max_corrected,
                granted.fail_map, granted.info}),
    .ram_re   (order_pop),
    .ram_raddr(order_q[order_rd_ptr_q]),
    .ram_rdata(record_rdata)
  );

  // output buffer of two, counting the read in flight
  assign out_pop = cmpl_fe_rec_valid && fe_cmpl_rec_ready;
  assign out_push = rd_pending_q;
  assign order_pop = (order_count_q != '0) &&
                     ((3'(out_count_q) + 3'(rd_pending_q) - 3'(out_pop)) < 3'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      rd_tag_q <= '0;
      out_head_q <= 1'b0;
      out_count_q <= '0;
      out_q[0] <= '0;
      out_q[1] <= '0;
    end else begin
      rd_pending_q <= order_pop;
      if (order_pop) begin
        rd_tag_q <= order_q[order_rd_ptr_q];
      end
      if (out_push) begin
        out_q[out_head_q ^ out_count_q[0]] <= '{
          tag: rd_tag_q,
          status: record_rdata[RECORD_BITS-1 -: 4],
          retry_steps: record_rdata[63:56],
          max_corrected: record_rdata[55:48],
          fail_map: record_rdata[47:32],
          info: record_rdata[31:0]
        };
      end
      if (out_pop) begin
        out_head_q <= !out_head_q;
      end
      out_count_q <= out_count_q + 2'(out_push) - 2'(out_pop);
    end
  end

  assign cmpl_fe_rec_valid = (out_count_q != '0);
  assign cmpl_fe_rec = out_q[out_head_q];

  // error counters, one clock behind the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_inc_q <= 1'b0;
      err_glun_q <= '0;
      err_count_q <= '0;
    end else begin
      err_inc_q <= grant_any && granted.lun_valid &&
                   ((granted.status == ST_PROGRAM_FAIL) || (granted.status == ST_ERASE_FAIL) ||
                    (granted.status == ST_TIMEOUT) || (granted.status == ST_UNCORRECTABLE));
      err_glun_q <= granted.glun;
      if (err_inc_q && (err_count_q[err_glun_q] != '1)) begin
        err_count_q[err_glun_q] <= err_count_q[err_glun_q] + 16'd1;
      end
    end
  end

  assign cmpl_cfg_err_count = err_count_q;

  // soft recoveries, counted from the data mover because only its records are reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_inc_q <= 1'b0;
      soft_count_q <= '0;
    end else begin
      soft_inc_q <= grant_any && (grant_index == SRC_W'(SRC_DMOVER)) && granted.lun_valid
                    && (granted.status == ST_SUCCESS) && granted.info[INFO_SOFT_BIT];
      if (soft_inc_q && (soft_count_q[err_glun_q] != '1)) begin
        soft_count_q[err_glun_q] <= soft_count_q[err_glun_q] + 16'd1;
      end
    end
  end

  assign cmpl_cfg_soft_count = soft_count_q;

endmodule
