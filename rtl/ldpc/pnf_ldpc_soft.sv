module pnf_ldpc_soft
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC
) (
  input logic clk,
  input logic rst_n,

  input  logic [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req,
  output logic [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant,

  input logic            rrm_final_fire,
  /* verilator lint_off UNUSEDSIGNAL */
  // only the channel and buffer of the two release events are needed
  input pnf_read_final_t rrm_final,
  input logic            dmover_release_fire,
  input pnf_buf_event_t  dmover_release,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic             ldpc_soft_comb_valid,
  output logic             soft_ldpc_comb_ready,
  input  pnf_ldpc_job_t    ldpc_soft_comb,
  output logic             soft_ldpc_comb_done_valid,
  input  logic             ldpc_soft_comb_done_ready,
  output pnf_ldpc_result_t soft_ldpc_comb_done,

  output logic                 soft_ldpc_pbuf_valid,
  input  logic                 ldpc_soft_pbuf_ready,
  output logic [CH_W-1:0]      soft_ldpc_pbuf_ch,
  output pnf_pbuf_req_t        soft_ldpc_pbuf_req,
  input  logic                 ldpc_soft_pbuf_rvalid,
  input  logic [WORD_BITS-1:0] ldpc_soft_pbuf_rdata,

  input  logic              rrm_soft_dec_valid,
  output logic              soft_rrm_dec_ready,
  input  pnf_soft_dec_cmd_t rrm_soft_dec,

  output logic          soft_ldpc_job_valid,
  input  logic          ldpc_soft_job_ready,
  output pnf_ldpc_job_t soft_ldpc_job,

  input  logic [NUM_DECODERS-1:0]             ldpc_soft_load_valid,
  output logic [NUM_DECODERS-1:0]             soft_ldpc_load_ready,
  input  logic [NUM_DECODERS-1:0][SLOT_W-1:0] ldpc_soft_load_slot,
  output logic [NUM_DECODERS-1:0]             soft_ldpc_word_valid,
  output logic [WORD_BITS-1:0]                soft_ldpc_word
);

  localparam int unsigned NUM_CTX = NUM_CH * BUFS_PER_CH;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned STORE_WORDS = SLOTS_PER_PAGE * SOFT_WORDS_PER_SLOT;

  // owner
  logic [NUM_CTX-1:0] grant;
  logic               owner_valid;
  logic [CTX_W-1:0]   owner_index;
  logic [CH_W-1:0]    owner_ch;
  logic               owner_buf;
  logic               final_owner;
  logic               release_owner;
  logic               owner_release;

  // engines and the store port
  logic                   started_q;
  logic                   comb_busy;
  logic                   comb_store_en;
  logic                   comb_store_we;
  logic [SOFT_ADDR_W-1:0] comb_store_addr;
  logic [WORD_BITS-1:0]   comb_store_wdata;
  logic                   load_busy;
  logic                   load_store_en;
  logic [SOFT_ADDR_W-1:0] load_store_addr;
  logic                   store_en;
  logic                   store_we;
  logic [SOFT_ADDR_W-1:0] store_addr;
  logic [WORD_BITS-1:0]   store_rdata;

  // soft decode jobs
  logic [SLOTS_PER_PAGE-1:0] job_mask_q;
  logic [SLOTS_PER_PAGE-1:0] job_first;
  logic [SLOT_W-1:0]         job_slot;
  logic [CH_W-1:0]           job_ch_q;
  logic                      job_buf_q;
  pnf_soft_mag_t             job_mag_q;
  logic [LDPC_ITER_W-1:0]    job_limit_q;
  logic                      command_take;
  logic                      job_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  // store grant
  pnf_ldpc_soft_grant #(
    .NUM_CTX(NUM_CTX)
  ) u_grant (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (sched_soft_req),
    .owner_release(owner_release),
    .grant        (grant)
  );

  assign soft_sched_grant = grant;
  assign owner_valid = (grant != '0);

  always_comb begin
    owner_index = '0;
    for (int i = 0; i < int'(NUM_CTX); i++) begin
      if (grant[i]) begin
        owner_index = owner_index | CTX_W'(i);
      end
    end
  end

  assign owner_ch = CH_W'(owner_index >> 1);
  assign owner_buf = owner_index[0];

  // the first of the final record and the buffer release frees the store
  assign final_owner = rrm_final_fire && (rrm_final.ch == owner_ch) &&
    (rrm_final.buf_id == owner_buf);
  assign release_owner = dmover_release_fire && (dmover_release.ch == owner_ch) &&
    (dmover_release.buf_id == owner_buf);
  assign owner_release = owner_valid && (final_owner || release_owner);

  // combine engine
  pnf_ldpc_soft_comb u_comb (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ldpc_comb_valid     (ldpc_soft_comb_valid),
    .comb_ldpc_ready     (soft_ldpc_comb_ready),
    .ldpc_comb_job       (ldpc_soft_comb),
    .comb_ldpc_done_valid(soft_ldpc_comb_done_valid),
    .ldpc_comb_done_ready(ldpc_soft_comb_done_ready),
    .comb_ldpc_done      (soft_ldpc_comb_done),
    .comb_pbuf_valid     (soft_ldpc_pbuf_valid),
    .pbuf_comb_ready     (ldpc_soft_pbuf_ready),
    .comb_pbuf_ch        (soft_ldpc_pbuf_ch),
    .comb_pbuf_req       (soft_ldpc_pbuf_req),
    .pbuf_comb_rvalid    (ldpc_soft_pbuf_rvalid),
    .pbuf_comb_rdata     (ldpc_soft_pbuf_rdata),
    .load_comb_busy      (load_busy),
    .comb_busy           (comb_busy),
    .comb_store_en       (comb_store_en),
    .comb_store_we       (comb_store_we),
    .comb_store_addr     (comb_store_addr),
    .comb_store_wdata    (comb_store_wdata),
    .store_comb_rdata    (store_rdata)
  );

  // decoder loads
  pnf_ldpc_soft_load #(
    .NUM_DECODERS(NUM_DECODERS)
  ) u_load (
    .clk                (clk),
    .rst_n              (rst_n),
    .dec_load_valid     (ldpc_soft_load_valid),
    .load_dec_ready     (soft_ldpc_load_ready),
    .dec_load_slot      (ldpc_soft_load_slot),
    .load_dec_word_valid(soft_ldpc_word_valid),
    .load_dec_word      (soft_ldpc_word),
    .comb_load_busy     (comb_busy),
    .comb_load_request  (ldpc_soft_comb_valid),
    .load_busy          (load_busy),
    .load_store_en      (load_store_en),
    .load_store_addr    (load_store_addr),
    .store_load_rdata   (store_rdata)
  );

  // store, nine 256 x 256 macros
  assign store_en = comb_store_en || load_store_en;
  assign store_we = comb_store_en && comb_store_we;
  assign store_addr = comb_store_en ? comb_store_addr : load_store_addr;

  pnf_ram_1p #(
    .DEPTH(STORE_WORDS),
    .WIDTH(WORD_BITS)
  ) u_store (
    .clk      (clk),
    .ram_en   (store_en),
    .ram_we   (store_we),
    .ram_addr (store_addr),
    .ram_wdata(comb_store_wdata),
    .ram_rdata(store_rdata)
  );

  // one soft job per failed slot, lowest slot first
  assign soft_rrm_dec_ready = started_q && (job_mask_q == '0);
  assign command_take = rrm_soft_dec_valid && soft_rrm_dec_ready;
  assign job_take = soft_ldpc_job_valid && ldpc_soft_job_ready;
  assign job_first = job_mask_q & (~job_mask_q + 1'b1);

  always_comb begin
    job_slot = '0;
    for (int s = 0; s < int'(SLOTS_PER_PAGE); s++) begin
      if (job_first[s]) begin
        job_slot = job_slot | SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_mask_q <= '0;
      job_ch_q <= '0;
      job_buf_q <= 1'b0;
      job_mag_q <= '0;
      job_limit_q <= '0;
    end else if (command_take) begin
      job_mask_q <= rrm_soft_dec.slot_mask;
      job_ch_q <= rrm_soft_dec.ch;
      job_buf_q <= rrm_soft_dec.buf_id;
      job_mag_q <= rrm_soft_dec.soft_mag;
      job_limit_q <= rrm_soft_dec.iter_limit;
    end else if (job_take) begin
      job_mask_q <= job_mask_q & ~job_first;
    end
  end

  assign soft_ldpc_job_valid = (job_mask_q != '0);

  always_comb begin
    soft_ldpc_job = '0;
    soft_ldpc_job.ch = job_ch_q;
    soft_ldpc_job.buf_id = job_buf_q;
    soft_ldpc_job.slot = job_slot;
    soft_ldpc_job.kind = LDPC_SOFT;
    soft_ldpc_job.iter_limit = job_limit_q;
    soft_ldpc_job.soft_mag = job_mag_q;
  end

endmodule
