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

  typedef enum logic [1:0] {
    CQ_IDLE,
    CQ_WRITE,
    CQ_ACK
  } pnf_cq_state_e;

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
  pnf_cq_state_e   cq_state_q;
  logic [PTR_W-1:0] cq_tail_q;
  logic [PTR_W-1:0] cq_head_q;
  logic             cq_phase_q;
  logic             cq_error_q;
  logic [PTR_W:0]   cq_tail_next;
  logic             cq_wrap;
  logic             cq_full;
  logic             aw_valid_q;
  logic             w_valid_q;
  pnf_hmem_req_t    aw_q;
  pnf_hmem_wdata_t  w_q;
  pnf_cqe_t         cqe_fill;
  logic [HADDR_W-1:0] cqe_addr;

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

  // completion ring
  assign cq_tail_next = {1'b0, cq_tail_q} + (PTR_W + 1)'(1);
  assign cq_wrap = (cq_tail_next == cfg_ring.cq_size[PTR_W:0]);
  assign cq_full = cq_wrap ? (cq_head_q == '0) : (cq_tail_next[PTR_W-1:0] == cq_head_q);
  assign cqe_addr = cfg_ring.cq_base + HADDR_W'({cq_tail_q, CQE_BYTES_LOG2'(0)});

  always_comb begin
    cqe_fill = fe_ring_cqe;
    cqe_fill.phase = cq_phase_q;
    cqe_fill.sq_head = {1'b0, sq_head_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_state_q <= CQ_IDLE;
      cq_tail_q <= '0;
      cq_phase_q <= 1'b1;
      cq_error_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      aw_q <= '0;
      w_q <= '0;
    end else begin
      unique case (cq_state_q)
        CQ_IDLE: begin
          if (cfg_init_done && fe_ring_cqe_valid && !cq_full && !cq_error_q &&
              (cfg_ring.cq_size != '0)) begin
            cq_state_q <= CQ_WRITE;
            aw_valid_q <= 1'b1;
            w_valid_q <= 1'b1;
            aw_q <= '{addr: {cqe_addr[HADDR_W-1:5], 5'd0}, len: '0, id: '0};
            w_q.last <= 1'b1;
            if (cqe_addr[CQE_BYTES_LOG2]) begin
              w_q.data <= {cqe_fill, CQE_BITS'(0)};
              w_q.strb <= {{(WORD_BYTES / 2){1'b1}}, {(WORD_BYTES / 2){1'b0}}};
            end else begin
              w_q.data <= {CQE_BITS'(0), cqe_fill};
              w_q.strb <= {{(WORD_BYTES / 2){1'b0}}, {(WORD_BYTES / 2){1'b1}}};
            end
          end
        end
        CQ_WRITE: begin
          if (ring_hmem_aw_valid && hmem_ring_aw_ready) begin
            aw_valid_q <= 1'b0;
          end
          if (ring_hmem_w_valid && hmem_ring_w_ready) begin
            w_valid_q <= 1'b0;
          end
          if (hmem_ring_b_valid) begin
            if (hmem_ring_b.resp != RESP_OKAY) begin
              cq_error_q <= 1'b1;
              cq_state_q <= CQ_IDLE;
            end else begin
              cq_state_q <= CQ_ACK;
            end
          end
        end
        CQ_ACK: begin
          cq_state_q <= CQ_IDLE;
          cq_tail_q <= cq_wrap ? '0 : cq_tail_next[PTR_W-1:0];
          if (cq_wrap) begin
            cq_phase_q <= !cq_phase_q;
          end
        end
        default: cq_state_q <= CQ_IDLE;
      endcase
    end
  end

  assign ring_hmem_aw_valid = aw_valid_q;
  assign ring_hmem_aw = aw_q;
  assign ring_hmem_w_valid = w_valid_q;
  assign ring_hmem_w = w_q;
  assign ring_hmem_b_ready = (cq_state_q == CQ_WRITE);
  assign ring_fe_cqe_ready = (cq_state_q == CQ_ACK);
  assign ring_cfg_cq_tail = {cq_error_q, cq_tail_q};

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{cfg_sq_doorbell_tail[15], cfg_cq_doorbell_head[15], hmem_ring_r.id,
                           hmem_ring_b.id, cfg_ring.sq_base[5:0], cfg_ring.cq_base[3:0]};

endmodule
