module pnf_cfg_chan_cover (
  input logic clk,
  input logic rst_n,

  input logic commit_taken,
  input logic commit_refused,
  input logic copy_refused,
  input logic seq_write,
  input logic retry_write
);

  logic seq_staged_q;
  logic retry_staged_q;

  // table writes to the shadow bank since the last commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_staged_q <= 1'b0;
      retry_staged_q <= 1'b0;
    end else if (commit_taken) begin
      seq_staged_q <= 1'b0;
      retry_staged_q <= 1'b0;
    end else begin
      seq_staged_q <= seq_staged_q || seq_write;
      retry_staged_q <= retry_staged_q || retry_write;
    end
  end

  cover_commit_refused_busy: cover property (@(posedge clk) commit_refused);
  cover_copy_refused_busy: cover property (@(posedge clk) copy_refused);
  cover_commit_sequence_table: cover property (@(posedge clk) commit_taken && seq_staged_q);
  cover_commit_retry_table: cover property (@(posedge clk) commit_taken && retry_staged_q);

endmodule

bind pnf_cfg_chan pnf_cfg_chan_cover u_cover (
  .clk           (clk),
  .rst_n         (rst_n),
  .commit_taken  ((state_q == ST_ACCESS) && commit),
  .commit_refused((state_q == ST_ACCESS) && !req_bank_q && (req_word_q[2:0] == REG_CH_COMMIT)
                  && req_write_q && req_wdata_q[0] && shadow_busy),
  .copy_refused  ((state_q == ST_ACCESS) && !req_bank_q && (req_word_q[2:0] == REG_CH_COPY)
                  && req_write_q && req_wdata_q[0] && shadow_busy),
  .seq_write     (bank_write && (area == BANK_AREA_SEQ)),
  .retry_write   (bank_write && (area == BANK_AREA_RETRY))
);
