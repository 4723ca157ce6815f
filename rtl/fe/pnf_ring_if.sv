module pnf_ring_if
  import pnf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic          cfg_init_done,
  input  pnf_ring_cfg_t cfg_ring,
  input  logic          cfg_sq_doorbell_valid,
  input  logic [15:0]   cfg_sq_doorbell_tail,
  input  logic          cfg_cq_doorbell_valid,
  input  logic [15:0]   cfg_cq_doorbell_head,
  output logic [15:0]   ring_cfg_sq_head,
  output logic [15:0]   ring_cfg_cq_tail,

  output logic      ring_fe_desc_valid,
  input  logic      fe_ring_desc_ready,
  output pnf_desc_t ring_fe_desc,
  input  logic      fe_ring_cqe_valid,
  output logic      ring_fe_cqe_ready,
  input  pnf_cqe_t  fe_ring_cqe,
  output logic             ring_fe_free_valid,
  output logic [TAG_W-1:0] ring_fe_free_tag,

  output logic            ring_hmem_ar_valid,
  input  logic            hmem_ring_ar_ready,
  output pnf_hmem_req_t   ring_hmem_ar,
  input  logic            hmem_ring_r_valid,
  output logic            ring_hmem_r_ready,
  input  pnf_hmem_rdata_t hmem_ring_r,
  output logic            ring_hmem_aw_valid,
  input  logic            hmem_ring_aw_ready,
  output pnf_hmem_req_t   ring_hmem_aw,
  output logic            ring_hmem_w_valid,
  input  logic            hmem_ring_w_ready,
  output pnf_hmem_wdata_t ring_hmem_w,
  input  logic            hmem_ring_b_valid,
  output logic            ring_hmem_b_ready,
  input  pnf_hmem_wresp_t hmem_ring_b
);

  // pointers are 15 bits, bit 15 of the head and tail outputs flags an error
  localparam int unsigned PTR_W = 15;
  localparam int unsigned BUF_DEPTH = 4;
  localparam int unsigned BUF_PTR_W = 2;
  localparam int unsigned DESC_BYTES_LOG2 = 6;
  localparam int unsigned CQE_BYTES_LOG2 = 4;
  localparam int unsigned CQE_BITS = $bits(pnf_cqe_t);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned CQ_BURST_MAX = 8;
  localparam int unsigned CQ_BURSTS = 4;
  localparam int unsigned CQ_BURST_PTR_W = 2;
  localparam int unsigned CQ_COUNT_W = 4;
  localparam int unsigned CQ_ENTRY_DEPTH = 16;
  localparam int unsigned CQ_ENTRY_PTR_W = 4;
  localparam int unsigned CQ_TAG_DEPTH = 64;
  localparam int unsigned CQ_TAG_PTR_W = 6;
  localparam int unsigned PAGE_ENTRIES = 4096 >> CQE_BYTES_LOG2;

  // submission ring
  logic [PTR_W-1:0]     sq_head_q;
  logic [PTR_W-1:0]     sq_tail_q;
  logic [PTR_W-1:0]     sq_fetch_q;
  logic                 sq_error_q;
  logic                 fetch_busy_q;
  logic                 ar_valid_q;
  pnf_hmem_req_t        ar_q;
  logic                 fetch_allowed;
  logic [PTR_W:0]       ring_count;
  logic [6:0]           page_count;
  logic [2:0]           space_count;
  logic [2:0]           fetch_count;
  logic [PTR_W:0]       fetch_next;
  logic [5:0]           page_entry;
  logic                 beat_high_q;
  logic [WORD_BITS-1:0] beat_low_q;
  logic                 beat_accept;
  logic                 beat_error;
  logic                 desc_push;

  // descriptor buffer
  pnf_desc_t          buf_q [BUF_DEPTH];
  logic [BUF_PTR_W-1:0] buf_wr_ptr_q;
  logic [BUF_PTR_W-1:0] buf_rd_ptr_q;
  logic [BUF_PTR_W:0]   buf_count_q;
  logic                 desc_pop;
  logic [PTR_W:0]       sq_head_next;

  // completion ring
  logic [PTR_W-1:0]   cq_head_q;
  logic [PTR_W-1:0]   cq_fill_q;
  logic               cq_phase_q;
  logic [PTR_W-1:0]   cq_issue_q;
  logic [PTR_W-1:0]   cq_tail_q;
  logic               cq_error_q;
  logic [PTR_W:0]     cq_fill_next;
  logic               cq_fill_wrap;
  logic               cq_full;
  logic               cqe_take;
  pnf_cqe_t           cqe_fill;

  // entries waiting for their data beat
  pnf_cqe_t                  entry_q        [CQ_ENTRY_DEPTH];
  logic [CQ_ENTRY_PTR_W-1:0] entry_wr_ptr_q;
  logic [CQ_ENTRY_PTR_W-1:0] entry_rd_ptr_q;
  logic [CQ_ENTRY_PTR_W:0]   entry_count_q;
  logic [1:0]                entry_pop;
  pnf_cqe_t                  entry_first;
  pnf_cqe_t                  entry_second;

  // tags waiting for their write response
  logic [TAG_W-1:0]        tag_q        [CQ_TAG_DEPTH];
  logic [CQ_TAG_PTR_W-1:0] tag_wr_ptr_q;
  logic [CQ_TAG_PTR_W-1:0] tag_rd_ptr_q;

  // burst sizing
  logic [PTR_W:0]          ring_left;
  logic [7:0]              page_entry_index;
  logic [8:0]              page_left;
  logic [CQ_COUNT_W-1:0]   burst_count;
  logic [PTR_W:0]          issue_next;
  logic [HADDR_W-1:0]      issue_addr;
  logic                    issue_high;
  logic [CQ_COUNT_W-1:0]   burst_beats;
  logic                    burst_issue;

  // write beats
  logic                  aw_valid_q;
  pnf_hmem_req_t         aw_q;
  logic                  w_valid_q;
  pnf_hmem_wdata_t       w_q;
  logic [CQ_COUNT_W-1:0] w_left_q;
  logic                  w_high_q;
  logic                  w_load;

  // bursts in flight
  logic [CQ_COUNT_W-1:0]     burst_left_q       [CQ_BURSTS];
  logic [CQ_BURSTS-1:0]      burst_done_q;
  logic [CQ_BURSTS-1:0]      burst_error_q;
  logic [CQ_BURST_PTR_W-1:0] burst_issue_ptr_q;
  logic [CQ_BURST_PTR_W-1:0] burst_retire_ptr_q;
  logic [CQ_BURST_PTR_W:0]   burst_used_q;
  logic                      b_accept;
  logic [CQ_BURST_PTR_W-1:0] b_burst;
  logic                      retire;
  logic                      retire_last;

  // doorbells
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_tail_q <= '0;
      cq_head_q <= '0;
    end else begin
      if (cfg_sq_doorbell_valid) begin
        sq_tail_q <= cfg_sq_doorbell_tail[PTR_W-1:0];
      end
      if (cfg_cq_doorbell_valid) begin
        cq_head_q <= cfg_cq_doorbell_head[PTR_W-1:0];
      end
    end
  end

  // burst size limited by the tail, the ring end, the 4 KiB page and the buffer
  always_comb begin
    if (sq_tail_q >= sq_fetch_q) begin
      ring_count = {1'b0, sq_tail_q} - {1'b0, sq_fetch_q};
    end else begin
      ring_count = cfg_ring.sq_size[PTR_W:0] - {1'b0, sq_fetch_q};
    end
    page_entry = cfg_ring.sq_base[11:DESC_BYTES_LOG2] + sq_fetch_q[5:0];
    page_count = 7'd64 - {1'b0, page_entry};
    space_count = 3'(BUF_DEPTH) - 3'(buf_count_q);

    fetch_count = space_count;
    if (ring_count < (PTR_W + 1)'(fetch_count)) begin
      fetch_count = 3'(ring_count);
    end
    if (page_count < 7'(fetch_count)) begin
      fetch_count = 3'(page_count);
    end
    fetch_next = {1'b0, sq_fetch_q} + (PTR_W + 1)'(fetch_count);
    fetch_allowed = cfg_init_done && !sq_error_q && !fetch_busy_q &&
                    (cfg_ring.sq_size != '0) && (fetch_count != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_fetch_q <= '0;
      fetch_busy_q <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else begin
      if (fetch_allowed) begin
        fetch_busy_q <= 1'b1;
        ar_valid_q <= 1'b1;
        ar_q <= '{
          addr: cfg_ring.sq_base + HADDR_W'({sq_fetch_q, DESC_BYTES_LOG2'(0)}),
          len: AXI_LEN_W'({fetch_count, 1'b0}) - AXI_LEN_W'(1),
          id: '0
        };
        sq_fetch_q <= (fetch_next == cfg_ring.sq_size[PTR_W:0]) ? '0 : fetch_next[PTR_W-1:0];
      end else if (ring_hmem_ar_valid && hmem_ring_ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (beat_accept && hmem_ring_r.last) begin
        fetch_busy_q <= 1'b0;
      end
    end
  end

  assign ring_hmem_ar_valid = ar_valid_q;
  assign ring_hmem_ar = ar_q;

  // descriptor beats, dword 0 in the first beat
  assign ring_hmem_r_ready = fetch_busy_q;
  assign beat_accept = hmem_ring_r_valid && ring_hmem_r_ready;
  assign beat_error = hmem_ring_r.resp != RESP_OKAY;
  assign desc_push = beat_accept && beat_high_q && !beat_error && !sq_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_high_q <= 1'b0;
      sq_error_q <= 1'b0;
    end else if (beat_accept) begin
      beat_high_q <= !beat_high_q && !hmem_ring_r.last;
      if (beat_error) begin
        sq_error_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept && !beat_high_q) begin
      beat_low_q <= hmem_ring_r.data;
    end
  end

  // descriptor buffer
  assign desc_pop = ring_fe_desc_valid && fe_ring_desc_ready;
  assign sq_head_next = {1'b0, sq_head_q} + (PTR_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q <= '0;
      sq_head_q <= '0;
    end else begin
      if (desc_push) begin
        buf_wr_ptr_q <= buf_wr_ptr_q + BUF_PTR_W'(1);
      end
      if (desc_pop) begin
        buf_rd_ptr_q <= buf_rd_ptr_q + BUF_PTR_W'(1);
        sq_head_q <= (sq_head_next == cfg_ring.sq_size[PTR_W:0]) ? '0 : sq_head_next[PTR_W-1:0];
      end
      buf_count_q <= buf_count_q + (BUF_PTR_W + 1)'(desc_push) - (BUF_PTR_W + 1)'(desc_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      buf_q[buf_wr_ptr_q] <= {hmem_ring_r.data, beat_low_q};
    end
  end

  assign ring_fe_desc_valid = (buf_count_q != '0);
  assign ring_fe_desc = buf_q[buf_rd_ptr_q];
  assign ring_cfg_sq_head = {sq_error_q, sq_head_q};

  // completion entries taken in ring order, each given its slot and phase
  assign cq_fill_next = {1'b0, cq_fill_q} + (PTR_W + 1)'(1);
  assign cq_fill_wrap = (cq_fill_next == cfg_ring.cq_size[PTR_W:0]);
  assign cq_full = cq_fill_wrap ? (cq_head_q == '0) : (cq_fill_next[PTR_W-1:0] == cq_head_q);
  assign ring_fe_cqe_ready = cfg_init_done && !cq_error_q && (cfg_ring.cq_size != '0) && !cq_full &&
                             (entry_count_q != (CQ_ENTRY_PTR_W + 1)'(CQ_ENTRY_DEPTH));
  assign cqe_take = fe_ring_cqe_valid && ring_fe_cqe_ready;

  always_comb begin
    cqe_fill = fe_ring_cqe;
    cqe_fill.phase = cq_phase_q;
    cqe_fill.sq_head = {1'b0, sq_head_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_fill_q <= '0;
      cq_phase_q <= 1'b1;
      entry_wr_ptr_q <= '0;
      tag_wr_ptr_q <= '0;
    end else if (cqe_take) begin
      cq_fill_q <= cq_fill_wrap ? '0 : cq_fill_next[PTR_W-1:0];
      if (cq_fill_wrap) begin
        cq_phase_q <= !cq_phase_q;
      end
      entry_wr_ptr_q <= entry_wr_ptr_q + CQ_ENTRY_PTR_W'(1);
      tag_wr_ptr_q <= tag_wr_ptr_q + CQ_TAG_PTR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_take) begin
      entry_q[entry_wr_ptr_q] <= cqe_fill;
      tag_q[tag_wr_ptr_q] <= fe_ring_cqe.tag;
    end
  end

  // burst size limited by the entries waiting, the ring end and the 4 KiB page
  always_comb begin
    ring_left = cfg_ring.cq_size[PTR_W:0] - {1'b0, cq_issue_q};
    page_entry_index = cfg_ring.cq_base[11:CQE_BYTES_LOG2] + cq_issue_q[7:0];
    page_left = 9'(PAGE_ENTRIES) - {1'b0, page_entry_index};
    issue_addr = cfg_ring.cq_base + HADDR_W'({cq_issue_q, CQE_BYTES_LOG2'(0)});
    issue_high = issue_addr[CQE_BYTES_LOG2];

    burst_count = CQ_COUNT_W'(CQ_BURST_MAX);
    if (entry_count_q < (CQ_ENTRY_PTR_W + 1)'(CQ_BURST_MAX)) begin
      burst_count = CQ_COUNT_W'(entry_count_q);
    end
    if (ring_left < (PTR_W + 1)'(burst_count)) begin
      burst_count = CQ_COUNT_W'(ring_left);
    end
    if (page_left < 9'(burst_count)) begin
      burst_count = CQ_COUNT_W'(page_left);
    end
    burst_beats = (burst_count + CQ_COUNT_W'(issue_high) + CQ_COUNT_W'(1)) >> 1;
    issue_next = {1'b0, cq_issue_q} + (PTR_W + 1)'(burst_count);

    burst_issue = cfg_init_done && !cq_error_q && (entry_count_q != '0) && !aw_valid_q &&
                  !w_valid_q && (w_left_q == '0) &&
                  (burst_used_q != (CQ_BURST_PTR_W + 1)'(CQ_BURSTS));
  end

  // data beats, two entries to a beat, the first one alone when it starts in the upper half
  always_comb begin
    entry_first = entry_q[entry_rd_ptr_q];
    entry_second = entry_q[entry_rd_ptr_q+CQ_ENTRY_PTR_W'(1)];
    w_load = (w_left_q != '0) && (!w_valid_q || hmem_ring_w_ready);
    if (w_high_q || (w_left_q == CQ_COUNT_W'(1))) begin
      entry_pop = w_load ? 2'd1 : 2'd0;
    end else begin
      entry_pop = w_load ? 2'd2 : 2'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_issue_q <= '0;
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
      w_left_q <= '0;
      w_high_q <= 1'b0;
      entry_rd_ptr_q <= '0;
      entry_count_q <= '0;
    end else begin
      if (burst_issue) begin
        cq_issue_q <= (issue_next == cfg_ring.cq_size[PTR_W:0]) ? '0 : issue_next[PTR_W-1:0];
        aw_valid_q <= 1'b1;
        aw_q <= '{
          addr: {issue_addr[HADDR_W-1:5], 5'd0},
          len: AXI_LEN_W'(burst_beats) - AXI_LEN_W'(1),
          id: HMEM_ID_W'(burst_issue_ptr_q)
        };
        w_left_q <= burst_count;
        w_high_q <= issue_high;
      end else if (ring_hmem_aw_valid && hmem_ring_aw_ready) begin
        aw_valid_q <= 1'b0;
      end

      if (w_load) begin
        w_valid_q <= 1'b1;
        w_left_q <= w_left_q - CQ_COUNT_W'(entry_pop);
        w_high_q <= 1'b0;
        w_q.last <= (w_left_q == CQ_COUNT_W'(entry_pop));
        if (w_high_q) begin
          w_q.data <= {entry_first, CQE_BITS'(0)};
          w_q.strb <= {{(WORD_BYTES / 2) {1'b1}}, {(WORD_BYTES / 2) {1'b0}}};
        end else if (entry_pop == 2'd2) begin
          w_q.data <= {entry_second, entry_first};
          w_q.strb <= '1;
        end else begin
          w_q.data <= {CQE_BITS'(0), entry_first};
          w_q.strb <= {{(WORD_BYTES / 2) {1'b0}}, {(WORD_BYTES / 2) {1'b1}}};
        end
      end else if (ring_hmem_w_valid && hmem_ring_w_ready) begin
        w_valid_q <= 1'b0;
      end

      entry_rd_ptr_q <= entry_rd_ptr_q + CQ_ENTRY_PTR_W'(entry_pop);
      entry_count_q <= entry_count_q + (CQ_ENTRY_PTR_W + 1)'(cqe_take) -
                       (CQ_ENTRY_PTR_W + 1)'(entry_pop);
    end
  end

  assign ring_hmem_aw_valid = aw_valid_q;
  assign ring_hmem_aw = aw_q;
  assign ring_hmem_w_valid = w_valid_q;
  assign ring_hmem_w = w_q;

  // write responses, one id per burst in flight, returned in any order
  assign ring_hmem_b_ready = (burst_used_q != '0);
  assign b_accept = hmem_ring_b_valid && ring_hmem_b_ready;
  assign b_burst = hmem_ring_b.id[CQ_BURST_PTR_W-1:0];

  // The tail and the tag returns follow ring order, one entry per clock, and
  // stop for good at the first burst whose response is an error.
  assign retire = (burst_used_q != '0) && burst_done_q[burst_retire_ptr_q] &&
                  !burst_error_q[burst_retire_ptr_q];
  assign retire_last = (burst_left_q[burst_retire_ptr_q] == CQ_COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CQ_BURSTS; i++) begin
        burst_left_q[i] <= '0;
      end
      burst_done_q <= '0;
      burst_error_q <= '0;
      burst_issue_ptr_q <= '0;
      burst_retire_ptr_q <= '0;
      burst_used_q <= '0;
      cq_error_q <= 1'b0;
    end else begin
      if (burst_issue) begin
        burst_left_q[burst_issue_ptr_q] <= burst_count;
        burst_issue_ptr_q <= burst_issue_ptr_q + CQ_BURST_PTR_W'(1);
      end
      if (b_accept) begin
        burst_done_q[b_burst] <= 1'b1;
        if (hmem_ring_b.resp != RESP_OKAY) begin
          burst_error_q[b_burst] <= 1'b1;
          cq_error_q <= 1'b1;
        end
      end
      if (retire) begin
        burst_left_q[burst_retire_ptr_q] <= burst_left_q[burst_retire_ptr_q] - CQ_COUNT_W'(1);
        if (retire_last) begin
          burst_done_q[burst_retire_ptr_q] <= 1'b0;
          burst_retire_ptr_q <= burst_retire_ptr_q + CQ_BURST_PTR_W'(1);
        end
      end
      burst_used_q <= burst_used_q + (CQ_BURST_PTR_W + 1)'(burst_issue) -
                      (CQ_BURST_PTR_W + 1)'(retire && retire_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_tail_q <= '0;
      tag_rd_ptr_q <= '0;
    end else if (retire) begin
      cq_tail_q <= ({1'b0, cq_tail_q} + (PTR_W + 1)'(1) == cfg_ring.cq_size[PTR_W:0]) ? '0 :
          cq_tail_q + PTR_W'(1);
      tag_rd_ptr_q <= tag_rd_ptr_q + CQ_TAG_PTR_W'(1);
    end
  end

  assign ring_fe_free_valid = retire;
  assign ring_fe_free_tag = tag_q[tag_rd_ptr_q];
  assign ring_cfg_cq_tail = {cq_error_q, cq_tail_q};

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{cfg_sq_doorbell_tail[15], cfg_cq_doorbell_head[15], hmem_ring_r.id,
                           hmem_ring_b.id[HMEM_ID_W-1:CQ_BURST_PTR_W],
                           cfg_ring.sq_base[5:0], cfg_ring.cq_base[3:0],
                           issue_addr[3:0]};

endmodule
