module pnf_bch_dec_bm
  import pnf_pkg::*;
  import pnf_bch_gf_pkg::*;
  import pnf_bch_dec_tables_pkg::*;
#(
  parameter int unsigned T_LIMIT = T_MAX,
  localparam int unsigned LOCATOR_LEN = T_LIMIT + 1
) (
  input  logic clk,
  input  logic rst_n,

  input  logic              syn_bm_valid,
  output logic              bm_syn_ready,
  input  pnf_ecc_job_t      syn_bm_job,
  input  gf_t [T_LIMIT-1:0] syn_bm_odd,

  output logic                            bm_chien_valid,
  input  logic                            chien_bm_ready,
  output pnf_ecc_job_t                    bm_chien_job,
  output gf_t [LOCATOR_LEN-1:0]           bm_chien_locator,
  output logic [BCH_LEN_W-1:0]            bm_chien_len
);

  localparam int unsigned SYN_COUNT = 2 * T_LIMIT;
  localparam int unsigned FEED_LEN = SYN_COUNT - 1;
  localparam int unsigned WINDOW_LEN = LOCATOR_LEN;
  localparam int unsigned AUX_LEN = T_LIMIT;
  localparam int unsigned ITER_W = 7;

  typedef enum logic [1:0] {
    BM_IDLE,
    BM_UPDATE,
    BM_DELTA,
    BM_DONE
  } bm_state_e;

  function automatic int two_power(input int value);
    int power;
    power = 0;
    for (int b = 0; b < 8; b++) begin
      if (((value >> b) & 1) != 0) begin
        return power;
      end
      power++;
    end
    return power;
  endfunction

  bm_state_e state_q;
  logic      load;

  pnf_ecc_job_t               job_q;
  logic [ITER_W-1:0]          t_q;
  logic [ITER_W-1:0]          iter_q;
  logic [BCH_LEN_W-1:0]       len_q;
  gf_t                        gamma_q;
  gf_t                        delta_q;
  gf_t [LOCATOR_LEN-1:0]      lambda_q;
  gf_t [AUX_LEN-1:0]          aux_q;
  gf_t [WINDOW_LEN-1:0]       window_q;
  gf_t [FEED_LEN-1:0]         feed_q;

  logic                       lengthen;

  // S_2 to S_144 for the feed, the even ones as squares of odd ones, S_(o * 2^a) = S_o^(2^a)
  function automatic gf_t [FEED_LEN-1:0] syndrome_feed(input gf_t [T_LIMIT-1:0] odd);
    gf_t [FEED_LEN-1:0] feed;
    gf_t                base;
    gf_t                value;
    int                 power;
    for (int e = 2; e <= SYN_COUNT; e++) begin
      power = two_power(e);
      base = odd[((e >> power) - 1) / 2];
      for (int o = 0; o < GF_M; o++) begin
        value[o] = ^(base & FROB_MASK[power][o]);
      end
      feed[e-2] = value;
    end
    return feed;
  endfunction

  assign load = syn_bm_valid && bm_syn_ready;
  assign bm_syn_ready = (state_q == BM_IDLE) || ((state_q == BM_DONE) && chien_bm_ready);
  assign lengthen = (delta_q != '0) && (len_q <= BCH_LEN_W'(iter_q));

  // inversionless update, lambda = gamma * lambda + delta * x * aux
  // Coefficients above degree T_LIMIT are dropped. They are zero whenever the final length is at
  // most t, and a longer locator fails anyway.
  function automatic gf_t [LOCATOR_LEN-1:0] lambda_update(input gf_t gamma, input gf_t delta,
                                                          input gf_t [LOCATOR_LEN-1:0] lambda,
                                                          input gf_t [AUX_LEN-1:0] aux);
    gf_t [LOCATOR_LEN-1:0] next;
    for (int i = 0; i < LOCATOR_LEN; i++) begin
      next[i] = gf_mul(gamma, lambda[i]);
      if (i > 0) begin
        next[i] = next[i] ^ gf_mul(delta, aux[i-1]);
      end
    end
    return next;
  endfunction

  function automatic gf_t discrepancy(input gf_t [LOCATOR_LEN-1:0] lambda,
                                      input gf_t [WINDOW_LEN-1:0] window);
    gf_t sum;
    sum = '0;
    for (int i = 0; i < LOCATOR_LEN; i++) begin
      sum = sum ^ gf_mul(lambda[i], window[i]);
    end
    return sum;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BM_IDLE;
      iter_q <= '0;
    end else begin
      unique case (state_q)
        BM_IDLE: begin
          if (load) begin
            state_q <= BM_UPDATE;
            iter_q <= '0;
          end
        end
        BM_UPDATE: begin
          iter_q <= iter_q + 1'b1;
          state_q <= (iter_q == t_q - 1'b1) ? BM_DONE : BM_DELTA;
        end
        BM_DELTA: begin
          state_q <= BM_UPDATE;
        end
        BM_DONE: begin
          if (load) begin
            state_q <= BM_UPDATE;
            iter_q <= '0;
          end else if (chien_bm_ready) begin
            state_q <= BM_IDLE;
          end
        end
        default: begin
          state_q <= BM_IDLE;
        end
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    if (load) begin
      job_q <= syn_bm_job;
      t_q <= {syn_bm_job.t_level[3:0], 3'b000};
      len_q <= '0;
      gamma_q <= gf_t'(1);
      delta_q <= syn_bm_odd[0];
      lambda_q <= {{(LOCATOR_LEN - 1){gf_t'(0)}}, gf_t'(1)};
      aux_q <= {{(AUX_LEN - 1){gf_t'(0)}}, gf_t'(1)};
      window_q <= {{(WINDOW_LEN - 1){gf_t'(0)}}, syn_bm_odd[0]};
      feed_q <= syndrome_feed(syn_bm_odd);
    end else if (state_q == BM_UPDATE) begin
      lambda_q <= lambda_update(gamma_q, delta_q, lambda_q, aux_q);
      if (lengthen) begin
        aux_q <= {lambda_q[AUX_LEN-2:0], gf_t'(0)};
        gamma_q <= delta_q;
        len_q <= {iter_q, 1'b1} - len_q;
      end else begin
        aux_q <= {aux_q[AUX_LEN-3:0], gf_t'(0), gf_t'(0)};
      end
      window_q <= {window_q[WINDOW_LEN-3:0], feed_q[0], feed_q[1]};
      feed_q <= {gf_t'(0), gf_t'(0), feed_q[FEED_LEN-1:2]};
    end else if (state_q == BM_DELTA) begin
      delta_q <= discrepancy(lambda_q, window_q);
    end
  end

  assign bm_chien_valid = (state_q == BM_DONE);
  assign bm_chien_job = job_q;
  assign bm_chien_locator = lambda_q;
  assign bm_chien_len = len_q;

endmodule
