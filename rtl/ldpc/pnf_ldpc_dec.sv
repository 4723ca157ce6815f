module pnf_ldpc_dec
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
#(
  parameter int unsigned CIRC_PER_CLK = 7
) (
  input  logic clk,
  input  logic rst_n,

  input  logic                 pool_dec_job_valid,
  output logic                 dec_pool_job_ready,
  input  pnf_ldpc_job_t        pool_dec_job,

  output logic                 dec_pbuf_valid,
  input  logic                 pbuf_dec_ready,
  output logic [CH_W-1:0]      dec_pbuf_ch,
  output pnf_pbuf_req_t        dec_pbuf_req,
  input  logic                 pbuf_dec_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_dec_rdata,

  output logic                 dec_soft_load_valid,
  input  logic                 soft_dec_load_ready,
  output logic [SLOT_W-1:0]    dec_soft_load_slot,
  input  logic                 soft_dec_word_valid,
  input  logic [WORD_BITS-1:0] soft_dec_word,

  output logic                 dec_pool_result_valid,
  input  logic                 pool_dec_result_ready,
  output pnf_ldpc_result_t     dec_pool_result
);

  typedef enum logic [1:0] {
    JOB_FREE    = 2'd0,
    JOB_LOADING = 2'd1,
    JOB_READY   = 2'd2,
    JOB_BUSY    = 2'd3
  } job_state_e;

  // two job places, one loading while the other decodes or writes back
  pnf_ldpc_job_t [1:0] job_q;
  job_state_e    [1:0] state_q;
  logic                load_ptr_q;
  logic                dec_ptr_q;
  logic                load_par_q;
  logic                core_par_q;
  logic                wb_par_q;
  logic                job_take;
  logic                core_start;
  logic                wb_start;
  logic                up_q;
  logic                loading_q;
  logic                done_wait_q;
  logic                done_fail_q;
  logic [LDPC_ITER_W-1:0] done_iterations_q;

  // load path
  logic                      rd_port_valid;
  logic                      port_rd_ready;
  logic [CH_W-1:0]           rd_port_ch;
  pnf_pbuf_req_t             rd_port_req;
  logic                      rd_llr_valid;
  logic [LDPC_LOAD_BITS-1:0] rd_llr_bits;
  logic                      job_soft;
  logic                                       hard_fill_valid;
  logic [LDPC_LOAD_BITS-1:0][LDPC_LLR_W-1:0] hard_fill_llr;
  logic                                       soft_fill_valid;
  logic [LDPC_LOAD_BITS-1:0][LDPC_LLR_W-1:0] soft_fill_llr;
  logic                                       llr_fill_valid;
  logic [LDPC_LOAD_BITS-1:0][LDPC_LLR_W-1:0] llr_fill_llr;
  logic                      fill_ctl_done;
  logic                      fill_store_we;
  logic [LDPC_COL_W-1:0]     fill_store_col;
  pnf_ldpc_llr_col_t         fill_store_wdata;

  // decoder core
  logic                   core_ctl_busy;
  logic                   core_ctl_done;
  logic                   core_ctl_fail;
  logic [LDPC_ITER_W-1:0] core_ctl_iterations;
  logic [CIRC_PER_CLK-1:0]                  core_store_re;
  logic [CIRC_PER_CLK-1:0][LDPC_ADDR_W-1:0] core_store_raddr;
  pnf_ldpc_llr_col_t [CIRC_PER_CLK-1:0]     store_core_rdata;
  logic [CIRC_PER_CLK-1:0]                  core_store_we;
  logic [CIRC_PER_CLK-1:0][LDPC_ADDR_W-1:0] core_store_waddr;
  pnf_ldpc_bit_col_t [CIRC_PER_CLK-1:0]     core_store_wdata;

  // write-back
  logic                  wb_ctl_busy;
  logic                  wb_ctl_release;
  logic                  wb_store_re;
  logic                  wb_store_par;
  logic [LDPC_COL_W-1:0] wb_store_col;
  pnf_ldpc_llr_col_t     store_wb_llr;
  pnf_ldpc_bit_col_t     store_wb_hard;
  logic                  wb_port_valid;
  logic                  port_wb_ready;
  logic [CH_W-1:0]       wb_port_ch;
  pnf_pbuf_req_t         wb_port_req;

  // page-buffer port
  logic                  port_valid_q;
  logic [CH_W-1:0]       port_ch_q;
  pnf_pbuf_req_t         port_req_q;
  logic                  port_load;

  // job places
  assign dec_pool_job_ready = up_q && (state_q[load_ptr_q] == JOB_FREE) && !loading_q;
  assign job_take = pool_dec_job_valid && dec_pool_job_ready;
  assign core_start = !core_ctl_busy && !core_ctl_done && !done_wait_q
                      && (state_q[dec_ptr_q] == JOB_READY);
  assign wb_start = done_wait_q && !wb_ctl_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
      state_q <= {JOB_FREE, JOB_FREE};
      load_ptr_q <= 1'b0;
      dec_ptr_q <= 1'b0;
      load_par_q <= 1'b0;
      core_par_q <= 1'b0;
      wb_par_q <= 1'b0;
      loading_q <= 1'b0;
      done_wait_q <= 1'b0;
      done_fail_q <= 1'b0;
      done_iterations_q <= '0;
    end else begin
      up_q <= 1'b1;
      if (job_take) begin
        state_q[load_ptr_q] <= JOB_LOADING;
        load_par_q <= load_ptr_q;
        load_ptr_q <= !load_ptr_q;
        loading_q <= 1'b1;
      end
      if (fill_ctl_done) begin
        state_q[load_par_q] <= JOB_READY;
        loading_q <= 1'b0;
      end
      if (core_start) begin
        state_q[dec_ptr_q] <= JOB_BUSY;
        core_par_q <= dec_ptr_q;
        dec_ptr_q <= !dec_ptr_q;
      end
      if (core_ctl_done) begin
        done_wait_q <= 1'b1;
        done_fail_q <= core_ctl_fail;
        done_iterations_q <= core_ctl_iterations;
      end else if (wb_start) begin
        done_wait_q <= 1'b0;
        wb_par_q <= core_par_q;
      end
      if (wb_ctl_release) begin
        state_q[wb_par_q] <= JOB_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_q[load_ptr_q] <= pool_dec_job;
    end
  end

  // load path: page-buffer words or soft-store words, channel values, columns
  assign job_soft = (pool_dec_job.kind == LDPC_SOFT);

  pnf_ldpc_dec_rd u_rd (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_rd_start   (job_take && !job_soft),
    .ctl_rd_ch      (pool_dec_job.ch),
    .ctl_rd_buf     (pool_dec_job.buf_id),
    .ctl_rd_slot    (pool_dec_job.slot),
    .rd_port_valid  (rd_port_valid),
    .port_rd_ready  (port_rd_ready),
    .rd_port_ch     (rd_port_ch),
    .rd_port_req    (rd_port_req),
    .pbuf_rd_rvalid (pbuf_dec_rvalid),
    .pbuf_rd_rdata  (pbuf_dec_rdata),
    .rd_llr_valid   (rd_llr_valid),
    .rd_llr_bits    (rd_llr_bits)
  );

  pnf_ldpc_dec_llr u_llr (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_llr_valid   (rd_llr_valid),
    .rd_llr_bits    (rd_llr_bits),
    .ctl_llr_mag    (job_q[load_par_q].hard_mag),
    .llr_fill_valid (hard_fill_valid),
    .llr_fill_llr   (hard_fill_llr)
  );

  pnf_ldpc_dec_soft u_soft (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_soft_start      (job_take && job_soft),
    .ctl_soft_slot       (pool_dec_job.slot),
    .ctl_soft_mag        (job_q[load_par_q].soft_mag),
    .dec_soft_load_valid (dec_soft_load_valid),
    .soft_dec_load_ready (soft_dec_load_ready),
    .dec_soft_load_slot  (dec_soft_load_slot),
    .soft_dec_word_valid (soft_dec_word_valid),
    .soft_dec_word       (soft_dec_word),
    .soft_fill_valid     (soft_fill_valid),
    .soft_fill_llr       (soft_fill_llr)
  );

  // one load runs at a time, so the two sources never overlap
  assign llr_fill_valid = hard_fill_valid || soft_fill_valid;
  assign llr_fill_llr = soft_fill_valid ? soft_fill_llr : hard_fill_llr;

  pnf_ldpc_dec_fill u_fill (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_fill_start   (job_take),
    .fill_ctl_done    (fill_ctl_done),
    .llr_fill_valid   (llr_fill_valid),
    .llr_fill_llr     (llr_fill_llr),
    .fill_store_we    (fill_store_we),
    .fill_store_col   (fill_store_col),
    .fill_store_wdata (fill_store_wdata)
  );

  pnf_ldpc_dec_store #(
    .CIRC_PER_CLK(CIRC_PER_CLK)
  ) u_store (
    .clk              (clk),
    .fill_store_we    (fill_store_we),
    .fill_store_par   (load_par_q),
    .fill_store_col   (fill_store_col),
    .fill_store_wdata (fill_store_wdata),
    .core_store_par   (core_par_q),
    .core_store_re    (core_store_re),
    .core_store_raddr (core_store_raddr),
    .store_core_rdata (store_core_rdata),
    .core_store_we    (core_store_we),
    .core_store_waddr (core_store_waddr),
    .core_store_wdata (core_store_wdata),
    .wb_store_re      (wb_store_re),
    .wb_store_par     (wb_store_par),
    .wb_store_col     (wb_store_col),
    .store_wb_llr     (store_wb_llr),
    .store_wb_hard    (store_wb_hard)
  );

  pnf_ldpc_dec_core #(
    .CIRC_PER_CLK(CIRC_PER_CLK)
  ) u_core (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_core_start      (core_start),
    .ctl_core_limit      (job_q[dec_ptr_q].iter_limit),
    .core_ctl_busy       (core_ctl_busy),
    .core_ctl_done       (core_ctl_done),
    .core_ctl_fail       (core_ctl_fail),
    .core_ctl_iterations (core_ctl_iterations),
    .core_store_re       (core_store_re),
    .core_store_raddr    (core_store_raddr),
    .store_core_rdata    (store_core_rdata),
    .core_store_we       (core_store_we),
    .core_store_waddr    (core_store_waddr),
    .core_store_wdata    (core_store_wdata)
  );

  pnf_ldpc_dec_wb u_wb (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctl_wb_start          (wb_start),
    .ctl_wb_ch             (job_q[core_par_q].ch),
    .ctl_wb_buf            (job_q[core_par_q].buf_id),
    .ctl_wb_slot           (job_q[core_par_q].slot),
    .ctl_wb_kind           (job_q[core_par_q].kind),
    .ctl_wb_soft           (job_q[core_par_q].kind == LDPC_SOFT),
    .ctl_wb_par            (core_par_q),
    .ctl_wb_fail           (done_fail_q),
    .ctl_wb_iterations     (done_iterations_q),
    .wb_ctl_busy           (wb_ctl_busy),
    .wb_ctl_release        (wb_ctl_release),
    .wb_store_re           (wb_store_re),
    .wb_store_par          (wb_store_par),
    .wb_store_col          (wb_store_col),
    .store_wb_llr          (store_wb_llr),
    .store_wb_hard         (store_wb_hard),
    .wb_port_valid         (wb_port_valid),
    .port_wb_ready         (port_wb_ready),
    .port_wb_pending       (port_valid_q && port_req_q.we),
    .wb_port_ch            (wb_port_ch),
    .wb_port_req           (wb_port_req),
    .dec_pool_result_valid (dec_pool_result_valid),
    .pool_dec_result_ready (pool_dec_result_ready),
    .dec_pool_result       (dec_pool_result)
  );

  // page-buffer port, corrections ahead of loads
  assign port_load = !port_valid_q || pbuf_dec_ready;
  assign port_wb_ready = port_load;
  assign port_rd_ready = port_load && !wb_port_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
    end else if (port_load) begin
      port_valid_q <= wb_port_valid || rd_port_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (port_load) begin
      port_ch_q <= wb_port_valid ? wb_port_ch : rd_port_ch;
      port_req_q <= wb_port_valid ? wb_port_req : rd_port_req;
    end
  end

  assign dec_pbuf_valid = port_valid_q;
  assign dec_pbuf_ch = port_ch_q;
  assign dec_pbuf_req = port_req_q;

endmodule
