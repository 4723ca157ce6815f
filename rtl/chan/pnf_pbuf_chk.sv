module pnf_pbuf_chk
  import pnf_pkg::*;
(
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic          seq_pbuf_valid,
  input logic          pbuf_seq_ready,
  input pnf_pbuf_req_t seq_pbuf_req,
  input logic          pbuf_seq_rvalid,

  input logic          dec_pbuf_valid,
  input logic          pbuf_dec_ready,
  input pnf_pbuf_req_t dec_pbuf_req,
  input logic          pbuf_dec_rvalid,

  input logic          enc_pbuf_valid,
  input logic          pbuf_enc_ready,
  input pnf_pbuf_req_t enc_pbuf_req,
  input logic          pbuf_enc_rvalid,

  input logic          dmover_pbuf_valid,
  input logic          pbuf_dmover_ready,
  input pnf_pbuf_req_t dmover_pbuf_req,
  input logic          pbuf_dmover_rvalid
);

  localparam int unsigned NUM_PORTS = 4;

  logic          [NUM_PORTS-1:0] valid;
  logic          [NUM_PORTS-1:0] ready;
  logic          [NUM_PORTS-1:0] rvalid;
  pnf_pbuf_req_t [NUM_PORTS-1:0] req;
  logic          [NUM_PORTS-1:0] read_fire;
  logic          [1:0]           buf_fires [BUFS_PER_CH];

  assign valid = {dmover_pbuf_valid, enc_pbuf_valid, dec_pbuf_valid, seq_pbuf_valid};
  assign ready = {pbuf_dmover_ready, pbuf_enc_ready, pbuf_dec_ready, pbuf_seq_ready};
  assign rvalid = {pbuf_dmover_rvalid, pbuf_enc_rvalid, pbuf_dec_rvalid, pbuf_seq_rvalid};
  assign req = {dmover_pbuf_req, enc_pbuf_req, dec_pbuf_req, seq_pbuf_req};

  always_comb begin
    for (int b = 0; b < BUFS_PER_CH; b++) begin
      buf_fires[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (valid[p] && ready[p] && (req[p].buf_id == 1'(b))) begin
          buf_fires[b] = buf_fires[b] + 2'd1;
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_fire[p] = valid[p] && ready[p] && !req[p].we;
    end
  end

  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // nand side never stalled once open
  a_seq_never_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) open_q && seq_pbuf_valid |-> pbuf_seq_ready);
  a_closed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q |-> ready == '0);

  // one access per buffer per clock
  a_one_access_buf0 :
  assert property (@(posedge clk) disable iff (!rst_n) buf_fires[0] <= 2'd1);
  a_one_access_buf1 :
  assert property (@(posedge clk) disable iff (!rst_n) buf_fires[1] <= 2'd1);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // fixed read latency, and no stray read data
    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_fire[p] |-> ##PBUF_RD_LATENCY rvalid[p]);
    a_no_stray_rvalid :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[p] |-> $past(
      read_fire[p], PBUF_RD_LATENCY
    ));

    // request held until accepted
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid[p] && !ready[p] |=> valid[p] && $stable(
      req[p]
    ));

    a_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid[p] |-> req[p].addr < BUF_ADDR_W'(BUF_WORDS));
  end

endmodule

bind pnf_pbuf pnf_pbuf_chk u_pbuf_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .seq_pbuf_valid    (seq_pbuf_valid),
  .pbuf_seq_ready    (pbuf_seq_ready),
  .seq_pbuf_req      (seq_pbuf_req),
  .pbuf_seq_rvalid   (pbuf_seq_rvalid),
  .dec_pbuf_valid    (dec_pbuf_valid),
  .pbuf_dec_ready    (pbuf_dec_ready),
  .dec_pbuf_req      (dec_pbuf_req),
  .pbuf_dec_rvalid   (pbuf_dec_rvalid),
  .enc_pbuf_valid    (enc_pbuf_valid),
  .pbuf_enc_ready    (pbuf_enc_ready),
  .enc_pbuf_req      (enc_pbuf_req),
  .pbuf_enc_rvalid   (pbuf_enc_rvalid),
  .dmover_pbuf_valid (dmover_pbuf_valid),
  .pbuf_dmover_ready (pbuf_dmover_ready),
  .dmover_pbuf_req   (dmover_pbuf_req),
  .pbuf_dmover_rvalid(pbuf_dmover_rvalid)
);
