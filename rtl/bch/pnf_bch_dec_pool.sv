module pnf_bch_dec_pool
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC
) (
  input  logic clk,
  input  logic rst_n,

  input  logic            dmover_dec_job_valid,
  output logic            dec_dmover_job_ready,
  input  pnf_ecc_job_t    dmover_dec_job,
  output logic            dec_dmover_result_valid,
  input  logic            dmover_dec_result_ready,
  output pnf_dec_result_t dec_dmover_result,

  output logic          [NUM_CH-1:0]                dec_pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_dec_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                dec_pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_dec_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dec_rdata
);

  // each decoder has two page-buffer clients, the syndrome reader and the corrector
  localparam int unsigned NUM_CLIENTS = 2 * NUM_DECODERS;
  localparam int unsigned CLIENT_W = $clog2(NUM_CLIENTS);
  localparam int unsigned DEC_W = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1;

  logic run_q;

  // jobs
  logic [NUM_DECODERS-1:0] dec_job_ready;
  logic [NUM_DECODERS-1:0] dec_idle;
  logic [NUM_DECODERS-1:0] dec_job_valid;
  logic [NUM_DECODERS-1:0] job_pick;
  pnf_ecc_job_t            job_checked;

  // page-buffer clients
  logic          [NUM_CLIENTS-1:0]                client_valid;
  logic          [NUM_CLIENTS-1:0]                client_ready;
  pnf_pbuf_req_t [NUM_CLIENTS-1:0]                client_req;
  logic          [NUM_CLIENTS-1:0][CH_W-1:0]      client_ch;
  logic          [NUM_CLIENTS-1:0]                client_rvalid;
  logic          [NUM_CLIENTS-1:0][WORD_BITS-1:0] client_rdata;

  logic [NUM_CH-1:0][NUM_CLIENTS-1:0] port_request;
  logic [NUM_CH-1:0][NUM_CLIENTS-1:0] port_grant;
  logic [NUM_CH-1:0][CLIENT_W-1:0]    port_grant_index;
  logic [NUM_CH-1:0]                  port_fire;
  logic [NUM_CH-1:0]                  port_hold_q;
  logic [NUM_CH-1:0][CLIENT_W-1:0]    port_hold_index_q;
  logic [NUM_CH-1:0][CLIENT_W-1:0]    port_next_q;

  // read returns, tracked per channel for PBUF_RD_LATENCY clocks
  logic [NUM_CH-1:0][PBUF_RD_LATENCY-1:0]               track_valid_q;
  logic [NUM_CH-1:0][PBUF_RD_LATENCY-1:0][CLIENT_W-1:0] track_client_q;

  // results
  logic            [NUM_DECODERS-1:0] dec_result_valid;
  logic            [NUM_DECODERS-1:0] dec_result_ready;
  pnf_dec_result_t [NUM_DECODERS-1:0] dec_result;
  logic            [NUM_DECODERS-1:0] result_grant;
  logic            [DEC_W-1:0]        result_grant_index;
  logic            [DEC_W-1:0]        result_next_q;
  logic                               result_load;
  logic                               result_valid_q;
  pnf_dec_result_t                    result_q;

  // rotating pick: the first request at or above start, else the lowest
  function automatic logic [NUM_CLIENTS-1:0] pick_client(input logic [NUM_CLIENTS-1:0] request,
                                                         input logic [CLIENT_W-1:0] start);
    logic [NUM_CLIENTS-1:0] upper;
    logic [NUM_CLIENTS-1:0] pick;
    pick = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      upper[c] = request[c] && (CLIENT_W'(c) >= start);
    end
    for (int c = NUM_CLIENTS - 1; c >= 0; c--) begin
      if (request[c]) begin
        pick = '0;
        pick[c] = 1'b1;
      end
    end
    for (int c = NUM_CLIENTS - 1; c >= 0; c--) begin
      if (upper[c]) begin
        pick = '0;
        pick[c] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [NUM_DECODERS-1:0] pick_decoder(input logic [NUM_DECODERS-1:0] request,
                                                           input logic [DEC_W-1:0] start);
    logic [NUM_DECODERS-1:0] upper;
    logic [NUM_DECODERS-1:0] pick;
    pick = '0;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      upper[d] = request[d] && (DEC_W'(d) >= start);
    end
    for (int d = NUM_DECODERS - 1; d >= 0; d--) begin
      if (request[d]) begin
        pick = '0;
        pick[d] = 1'b1;
      end
    end
    for (int d = NUM_DECODERS - 1; d >= 0; d--) begin
      if (upper[d]) begin
        pick = '0;
        pick[d] = 1'b1;
      end
    end
    return pick;
  endfunction

  // ports open one clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // job dispatch, an empty decoder first
  always_comb begin
    job_pick = '0;
    for (int d = NUM_DECODERS - 1; d >= 0; d--) begin
      if (dec_job_ready[d]) begin
        job_pick = '0;
        job_pick[d] = 1'b1;
      end
    end
    for (int d = NUM_DECODERS - 1; d >= 0; d--) begin
      if (dec_job_ready[d] && dec_idle[d]) begin
        job_pick = '0;
        job_pick[d] = 1'b1;
      end
    end
  end

  assign dec_dmover_job_ready = run_q && (dec_job_ready != '0);

  // a level of 0 or above 9 runs as level 9, as in the encoder
  always_comb begin
    job_checked = dmover_dec_job;
    if ((dmover_dec_job.t_level == '0) || (dmover_dec_job.t_level > T_LEVEL_W'(T_LEVEL_MAX))) begin
      job_checked.t_level = T_LEVEL_W'(T_LEVEL_MAX);
    end
  end
  assign dec_job_valid = (dmover_dec_job_valid && dec_dmover_job_ready) ? job_pick : '0;

  // decoders
  for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_dec
    pnf_bch_dec u_dec (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pool_dec_job_valid    (dec_job_valid[d]),
      .dec_pool_job_ready    (dec_job_ready[d]),
      .pool_dec_job          (job_checked),
      .dec_pool_idle         (dec_idle[d]),
      .syn_pbuf_valid        (client_valid[2*d]),
      .pbuf_syn_ready        (client_ready[2*d]),
      .syn_pbuf_req          (client_req[2*d]),
      .syn_pbuf_ch           (client_ch[2*d]),
      .pbuf_syn_rvalid       (client_rvalid[2*d]),
      .pbuf_syn_rdata        (client_rdata[2*d]),
      .fix_pbuf_valid        (client_valid[2*d+1]),
      .pbuf_fix_ready        (client_ready[2*d+1]),
      .fix_pbuf_req          (client_req[2*d+1]),
      .fix_pbuf_ch           (client_ch[2*d+1]),
      .pbuf_fix_rvalid       (client_rvalid[2*d+1]),
      .pbuf_fix_rdata        (client_rdata[2*d+1]),
      .dec_pool_result_valid (dec_result_valid[d]),
      .pool_dec_result_ready (dec_result_ready[d]),
      .dec_pool_result       (dec_result[d])
    );
  end

  // channel ports; a grant stays on its client until the port takes the request
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        port_request[ch][c] = client_valid[c] && (client_ch[c] == CH_W'(ch));
      end
      if (port_hold_q[ch]) begin
        port_grant[ch] = '0;
        port_grant[ch][port_hold_index_q[ch]] = 1'b1;
      end else begin
        port_grant[ch] = pick_client(port_request[ch], port_next_q[ch]);
      end
      port_grant_index[ch] = '0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (port_grant[ch][c]) begin
          port_grant_index[ch] = CLIENT_W'(c);
        end
      end
      dec_pbuf_valid[ch] = port_request[ch] != '0;
      dec_pbuf_req[ch] = client_req[port_grant_index[ch]];
    end
  end

  assign port_fire = dec_pbuf_valid & pbuf_dec_ready;

  always_comb begin
    client_ready = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (pbuf_dec_ready[ch]) begin
        client_ready = client_ready | port_grant[ch];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_hold_q <= '0;
      port_hold_index_q <= '0;
      port_next_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        port_hold_q[ch] <= dec_pbuf_valid[ch] && !pbuf_dec_ready[ch];
        port_hold_index_q[ch] <= port_grant_index[ch];
        if (port_fire[ch]) begin
          port_next_q[ch] <= port_grant_index[ch] + 1'b1;
        end
      end
    end
  end

  // read data back to the client that asked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
      track_client_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        track_valid_q[ch][0] <= port_fire[ch] && !dec_pbuf_req[ch].we;
        track_client_q[ch][0] <= port_grant_index[ch];
        for (int s = 1; s < PBUF_RD_LATENCY; s++) begin
          track_valid_q[ch][s] <= track_valid_q[ch][s-1];
          track_client_q[ch][s] <= track_client_q[ch][s-1];
        end
      end
    end
  end

  always_comb begin
    client_rvalid = '0;
    client_rdata = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (track_valid_q[ch][PBUF_RD_LATENCY-1] && pbuf_dec_rvalid[ch]) begin
        client_rvalid[track_client_q[ch][PBUF_RD_LATENCY-1]] = 1'b1;
        client_rdata[track_client_q[ch][PBUF_RD_LATENCY-1]] = pbuf_dec_rdata[ch];
      end
    end
  end

  // results, out of job order across decoders
  assign result_load = !result_valid_q || dmover_dec_result_ready;
  assign result_grant = pick_decoder(dec_result_valid, result_next_q);

  always_comb begin
    result_grant_index = '0;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      if (result_grant[d]) begin
        result_grant_index = DEC_W'(d);
      end
    end
  end

  assign dec_result_ready = result_load ? result_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_next_q <= '0;
    end else if (result_load) begin
      result_valid_q <= dec_result_valid != '0;
      if (dec_result_valid != '0) begin
        result_next_q <= result_grant_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_load && (dec_result_valid != '0)) begin
      result_q <= dec_result[result_grant_index];
    end
  end

  assign dec_dmover_result_valid = result_valid_q;
  assign dec_dmover_result = result_q;

endmodule
