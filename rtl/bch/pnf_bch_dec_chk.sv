module pnf_bch_dec_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC
) (
  input logic clk,
  input logic rst_n,

  input logic            dmover_dec_job_valid,
  input logic            dec_dmover_job_ready,
  input pnf_ecc_job_t    dmover_dec_job,
  input logic            dec_dmover_result_valid,
  input logic            dmover_dec_result_ready,
  input pnf_dec_result_t dec_dmover_result,

  input logic          [NUM_CH-1:0] dec_pbuf_valid,
  input logic          [NUM_CH-1:0] pbuf_dec_ready,
  input pnf_pbuf_req_t [NUM_CH-1:0] dec_pbuf_req,
  input logic          [NUM_CH-1:0] pbuf_dec_rvalid,

  input logic [NUM_CH-1:0][PBUF_RD_LATENCY-1:0] track_valid_q,
  input logic [NUM_DECODERS-1:0]                dec_job_valid
);

  // ports stay shut in reset
  /* verilator lint_off SYNCASYNCNET */
  // this check samples the reset on the clock on purpose
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !dec_dmover_job_ready && !dec_dmover_result_valid && (dec_pbuf_valid == '0));
  /* verilator lint_on SYNCASYNCNET */

  // job input
  a_job_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_dec_job_valid |-> (dmover_dec_job.t_level >= 1) && (dmover_dec_job.t_level <= T_LEVEL_W'(T_LEVEL_MAX)));
  a_job_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_dec_job_valid |-> (int'(dmover_dec_job.ch) < NUM_CH));
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_dec_job_valid && !dec_dmover_job_ready |=> dmover_dec_job_valid && $stable(
    dmover_dec_job
  ));
  a_job_one_decoder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dec_job_valid));
  a_job_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_job_valid != '0) == (dmover_dec_job_valid && dec_dmover_job_ready));

  // results
  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_dmover_result_valid && !dmover_dec_result_ready |=> dec_dmover_result_valid && $stable(
    dec_dmover_result
  ));
  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_dmover_result_valid |-> (dec_dmover_result.fail ? (dec_dmover_result.corrected == '0)
                                                        : (dec_dmover_result.corrected <= NERR_W'(T_MAX))));

  // page-buffer ports
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_port
    a_port_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_pbuf_valid[ch] && !pbuf_dec_ready[ch] |=> dec_pbuf_valid[ch] && $stable(
      dec_pbuf_req[ch]
    ));
    a_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_pbuf_valid[ch] |-> (dec_pbuf_req[ch].addr < BUF_ADDR_W'(BUF_WORDS)));
    a_port_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_dec_rvalid[ch] == track_valid_q[ch][PBUF_RD_LATENCY-1]);
  end

endmodule

bind pnf_bch_dec_pool pnf_bch_dec_chk #(
  .NUM_CH       (NUM_CH),
  .NUM_DECODERS (NUM_DECODERS)
) u_pnf_bch_dec_chk (.*);
