bind pnf_ldpc_dec_pool pnf_ldpc_job_mon #(
  .NUM_CH      (NUM_CH),
  .NUM_DECODERS(NUM_DECODERS)
) u_ldpc_job_mon (
  .clk            (clk),
  .rst_n          (rst_n),
  .job_valid      (dmover_ldpc_job_valid),
  .job_ready      (ldpc_dmover_job_ready),
  .job            (dmover_ldpc_job),
  .result_valid   (ldpc_dmover_result_valid),
  .result_ready   (dmover_ldpc_result_ready),
  .result         (ldpc_dmover_result),
  .pbuf_valid     (ldpc_pbuf_valid),
  .pbuf_ready     (pbuf_ldpc_ready),
  .pbuf_req       (ldpc_pbuf_req),
  .pbuf_rvalid    (pbuf_ldpc_rvalid),
  .pbuf_rdata     (pbuf_ldpc_rdata),
  .soft_job_valid (soft_ldpc_job_valid),
  .soft_job_ready (ldpc_soft_job_ready),
  .soft_job       (soft_ldpc_job),
  .load_valid     (ldpc_soft_load_valid),
  .load_ready     (soft_ldpc_load_ready),
  .load_slot      (ldpc_soft_load_slot),
  .soft_word_valid(soft_ldpc_word_valid),
  .soft_word      (soft_ldpc_word)
);
