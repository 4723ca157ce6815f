module pnf_ldpc_dec_pool
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC,
  parameter int unsigned FIRST_DEPTH = 4,
  parameter int unsigned RECOVERY_DEPTH = 16,
  parameter int unsigned COMBINE_DEPTH = SLOTS_PER_PAGE,
  parameter int unsigned PASS_LIMIT = 16
) (
  input logic clk,
  input logic rst_n,

  input  logic             dmover_ldpc_job_valid,
  output logic             ldpc_dmover_job_ready,
  input  pnf_ldpc_job_t    dmover_ldpc_job,
  output logic             ldpc_dmover_result_valid,
  input  logic             dmover_ldpc_result_ready,
  output pnf_ldpc_result_t ldpc_dmover_result,

  output logic          [NUM_CH-1:0]                ldpc_pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_ldpc_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                ldpc_pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_ldpc_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_ldpc_rdata,

  output logic             ldpc_soft_comb_valid,
  input  logic             soft_ldpc_comb_ready,
  output pnf_ldpc_job_t    ldpc_soft_comb,
  input  logic             soft_ldpc_comb_done_valid,
  output logic             ldpc_soft_comb_done_ready,
  input  pnf_ldpc_result_t soft_ldpc_comb_done,

  input  logic                 soft_ldpc_pbuf_valid,
  output logic                 ldpc_soft_pbuf_ready,
  input  logic [CH_W-1:0]      soft_ldpc_pbuf_ch,
  input  pnf_pbuf_req_t        soft_ldpc_pbuf_req,
  output logic                 ldpc_soft_pbuf_rvalid,
  output logic [WORD_BITS-1:0] ldpc_soft_pbuf_rdata,

  input  logic          soft_ldpc_job_valid,
  output logic          ldpc_soft_job_ready,
  input  pnf_ldpc_job_t soft_ldpc_job,

  output logic [NUM_DECODERS-1:0]             ldpc_soft_load_valid,
  input  logic [NUM_DECODERS-1:0]             soft_ldpc_load_ready,
  output logic [NUM_DECODERS-1:0][SLOT_W-1:0] ldpc_soft_load_slot,
  input  logic [NUM_DECODERS-1:0]             soft_ldpc_word_valid,
  input  logic [WORD_BITS-1:0]                soft_ldpc_word
);

  localparam int unsigned DEC_W = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1;
  localparam int unsigned PASS_W = $clog2(PASS_LIMIT + 1) + 1;
  // the soft store is one more client of the page-buffer ports and of the result stream
  localparam int unsigned NUM_CLIENTS = NUM_DECODERS + 1;
  localparam int unsigned CLIENT_W = $clog2(NUM_CLIENTS);
  localparam int unsigned SOFT_CLIENT = NUM_DECODERS;

  typedef struct packed {
    logic [PASS_W-1:0] stamp;
    pnf_ldpc_job_t     job;
  } recovery_entry_t;

  logic run_q;

  // job queues, one per class
  logic            job_is_first;
  logic            job_is_combine;
  logic            combine_push_ready;
  logic            dmover_recovery_valid;
  logic            dmover_recovery_ready;
  logic            soft_recovery_pick;
  logic            soft_recovery_fire;
  logic            soft_turn_q;
  logic            first_push_ready;
  logic            first_valid;
  logic            first_pop;
  pnf_ldpc_job_t   first_head;
  logic            recovery_push_ready;
  logic            recovery_valid;
  logic            recovery_pop;
  recovery_entry_t recovery_push;
  recovery_entry_t recovery_head;

  // passes of the oldest recovery job
  logic [PASS_W-1:0] pass_count_q;
  logic [PASS_W-1:0] recovery_passes;
  logic              recovery_due;
  logic              pick_recovery;

  // dispatch
  logic                    dispatch_valid;
  pnf_ldpc_job_t           dispatch_job;
  logic                    dispatch_fire;
  logic [NUM_DECODERS-1:0] dec_job_ready;
  logic [NUM_DECODERS-1:0] dec_job_valid;
  logic [NUM_DECODERS-1:0] dispatch_pick;
  logic [DEC_W-1:0]        dispatch_index;
  logic [DEC_W-1:0]        dispatch_next_q;

  // page-buffer clients, the decoders and the soft store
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

  // results of the decoders and of the combine jobs
  logic             [NUM_CLIENTS-1:0] dec_result_valid;
  logic             [NUM_CLIENTS-1:0] dec_result_ready;
  pnf_ldpc_result_t [NUM_CLIENTS-1:0] dec_result;
  logic             [NUM_CLIENTS-1:0] result_grant;
  logic             [CLIENT_W-1:0]    result_grant_index;
  logic             [CLIENT_W-1:0]    result_next_q;
  logic                                result_load;
  logic                                result_valid_q;
  pnf_ldpc_result_t                    result_q;

  // rotating pick: the first request at or above start, else the lowest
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

  function automatic logic [DEC_W-1:0] index_of(input logic [NUM_DECODERS-1:0] onehot);
    logic [DEC_W-1:0] index;
    index = '0;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      if (onehot[d]) begin
        index = DEC_W'(d);
      end
    end
    return index;
  endfunction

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

  function automatic logic [CLIENT_W-1:0] client_index(input logic [NUM_CLIENTS-1:0] onehot);
    logic [CLIENT_W-1:0] index;
    index = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (onehot[c]) begin
        index = CLIENT_W'(c);
      end
    end
    return index;
  endfunction

  // ports open one clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // intake by class
  assign job_is_first = (dmover_ldpc_job.kind == LDPC_FIRST);
  assign job_is_combine = (dmover_ldpc_job.kind == LDPC_COMBINE);
  // Ready stays high while no job is offered, so that it never follows the kind field of an
  // idle payload, which is unknown after reset.
  assign ldpc_dmover_job_ready = run_q && (!dmover_ldpc_job_valid
                                           || (job_is_first ? first_push_ready
                                               : job_is_combine ? combine_push_ready
                                               : dmover_recovery_ready));

  // combine jobs never reach a decoder
  pnf_dmover_fifo #(
    .WIDTH($bits(pnf_ldpc_job_t)),
    .DEPTH(COMBINE_DEPTH)
  ) u_combine_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(dmover_ldpc_job_valid && run_q && job_is_combine),
    .push_ready(combine_push_ready),
    .push_data (dmover_ldpc_job),
    .pop_valid (ldpc_soft_comb_valid),
    .pop_ready (soft_ldpc_comb_ready),
    .pop_data  (ldpc_soft_comb)
  );

  // The recovery queue takes retry jobs from the data mover and soft jobs from the soft store.
  // When both wait, they take turns.
  assign dmover_recovery_valid = dmover_ldpc_job_valid && !job_is_first && !job_is_combine;
  assign soft_recovery_pick = soft_ldpc_job_valid && (!dmover_recovery_valid || soft_turn_q);
  assign dmover_recovery_ready = recovery_push_ready && !soft_recovery_pick;
  assign ldpc_soft_job_ready = run_q && recovery_push_ready
                               && (!dmover_recovery_valid || soft_turn_q);
  assign soft_recovery_fire = soft_ldpc_job_valid && ldpc_soft_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_turn_q <= 1'b0;
    end else if (soft_recovery_fire) begin
      soft_turn_q <= 1'b0;
    end else if (dmover_recovery_valid && ldpc_dmover_job_ready) begin
      soft_turn_q <= 1'b1;
    end
  end

  pnf_dmover_fifo #(
    .WIDTH($bits(pnf_ldpc_job_t)),
    .DEPTH(FIRST_DEPTH)
  ) u_first_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(dmover_ldpc_job_valid && run_q && job_is_first),
    .push_ready(first_push_ready),
    .push_data (dmover_ldpc_job),
    .pop_valid (first_valid),
    .pop_ready (first_pop),
    .pop_data  (first_head)
  );

  // A recovery job is stamped with the count of first-pass dispatches, so the passes of the
  // oldest one are a difference and no per-entry counter is kept.
  assign recovery_push = '{
      stamp: pass_count_q + PASS_W'(dispatch_fire && !pick_recovery),
      job: soft_recovery_pick ? soft_ldpc_job : dmover_ldpc_job
    };

  pnf_dmover_fifo #(
    .WIDTH($bits(recovery_entry_t)),
    .DEPTH(RECOVERY_DEPTH)
  ) u_recovery_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(run_q && (dmover_recovery_valid || soft_ldpc_job_valid)),
    .push_ready(recovery_push_ready),
    .push_data (recovery_push),
    .pop_valid (recovery_valid),
    .pop_ready (recovery_pop),
    .pop_data  (recovery_head)
  );

  // class order
  assign recovery_passes = pass_count_q - recovery_head.stamp;
  assign recovery_due = recovery_valid && (recovery_passes >= PASS_W'(PASS_LIMIT));
  assign pick_recovery = recovery_valid && (!first_valid || recovery_due);
  assign dispatch_valid = run_q && (first_valid || recovery_valid);
  assign dispatch_job = pick_recovery ? recovery_head.job : first_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count_q <= '0;
    end else if (dispatch_fire && !pick_recovery) begin
      pass_count_q <= pass_count_q + PASS_W'(1);
    end
  end

  // decoder choice, rotating over the ready ones
  assign dispatch_pick = pick_decoder(dec_job_ready, dispatch_next_q);
  assign dispatch_index = index_of(dispatch_pick);
  assign dispatch_fire = dispatch_valid && (dec_job_ready != '0);
  assign dec_job_valid = dispatch_valid ? dispatch_pick : '0;
  assign first_pop = dispatch_fire && !pick_recovery;
  assign recovery_pop = dispatch_fire && pick_recovery;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_next_q <= '0;
    end else if (dispatch_fire) begin
      dispatch_next_q <= dispatch_index + 1'b1;
    end
  end

  // decoders
  for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_dec
    pnf_ldpc_dec u_dec (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_dec_job_valid   (dec_job_valid[d]),
      .dec_pool_job_ready   (dec_job_ready[d]),
      .pool_dec_job         (dispatch_job),
      .dec_pbuf_valid       (client_valid[d]),
      .pbuf_dec_ready       (client_ready[d]),
      .dec_pbuf_ch          (client_ch[d]),
      .dec_pbuf_req         (client_req[d]),
      .pbuf_dec_rvalid      (client_rvalid[d]),
      .pbuf_dec_rdata       (client_rdata[d]),
      .dec_soft_load_valid  (ldpc_soft_load_valid[d]),
      .soft_dec_load_ready  (soft_ldpc_load_ready[d]),
      .dec_soft_load_slot   (ldpc_soft_load_slot[d]),
      .soft_dec_word_valid  (soft_ldpc_word_valid[d]),
      .soft_dec_word        (soft_ldpc_word),
      .dec_pool_result_valid(dec_result_valid[d]),
      .pool_dec_result_ready(dec_result_ready[d]),
      .dec_pool_result      (dec_result[d])
    );
  end

  // the soft store's client
  assign client_valid[SOFT_CLIENT] = soft_ldpc_pbuf_valid;
  assign client_ch[SOFT_CLIENT] = soft_ldpc_pbuf_ch;
  assign client_req[SOFT_CLIENT] = soft_ldpc_pbuf_req;
  assign ldpc_soft_pbuf_ready = client_ready[SOFT_CLIENT];
  assign ldpc_soft_pbuf_rvalid = client_rvalid[SOFT_CLIENT];
  assign ldpc_soft_pbuf_rdata = client_rdata[SOFT_CLIENT];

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
      port_grant_index[ch] = client_index(port_grant[ch]);
      ldpc_pbuf_valid[ch] = port_request[ch] != '0;
      ldpc_pbuf_req[ch] = client_req[port_grant_index[ch]];
    end
  end

  assign port_fire = ldpc_pbuf_valid & pbuf_ldpc_ready;

  always_comb begin
    client_ready = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (pbuf_ldpc_ready[ch]) begin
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
        port_hold_q[ch] <= ldpc_pbuf_valid[ch] && !pbuf_ldpc_ready[ch];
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
        track_valid_q[ch][0] <= port_fire[ch] && !ldpc_pbuf_req[ch].we;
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
      if (track_valid_q[ch][PBUF_RD_LATENCY-1] && pbuf_ldpc_rvalid[ch]) begin
        client_rvalid[track_client_q[ch][PBUF_RD_LATENCY-1]] = 1'b1;
        client_rdata[track_client_q[ch][PBUF_RD_LATENCY-1]] = pbuf_ldpc_rdata[ch];
      end
    end
  end

  // results, out of job order across decoders and combine jobs
  assign dec_result_valid[SOFT_CLIENT] = soft_ldpc_comb_done_valid;
  assign dec_result[SOFT_CLIENT] = soft_ldpc_comb_done;
  assign ldpc_soft_comb_done_ready = dec_result_ready[SOFT_CLIENT];

  assign result_load = !result_valid_q || dmover_ldpc_result_ready;
  assign result_grant = pick_client(dec_result_valid, result_next_q);
  assign result_grant_index = client_index(result_grant);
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

  assign ldpc_dmover_result_valid = result_valid_q;
  assign ldpc_dmover_result = result_q;

endmodule
