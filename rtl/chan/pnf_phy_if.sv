module pnf_phy_if
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  input  pnf_profile_t [1:0] cfg_profile,
  input  logic               cfg_wp,

  // bus cycles from the sequencer
  input  logic              seq_phy_valid,
  output logic              phy_seq_ready,
  input  pnf_bus_cyc_t      seq_phy_cyc,
  output logic              phy_seq_rdata_valid,
  output logic [DQ_W-1:0]   phy_seq_rdata,
  output logic [NUM_CE-1:0] phy_seq_rb_n,
  output logic              phy_seq_idle,

  // phy
  output logic [NUM_CE-1:0]  phy_ce_n,
  output logic               phy_cle,
  output logic               phy_ale,
  output logic               phy_we_n,
  output logic               phy_re_n,
  output logic               phy_wp_n,
  output logic               phy_dq_oe,
  output logic [DQ_W-1:0]    phy_dq_out,
  output logic               phy_dq_out_valid,
  input  logic [DQ_W-1:0]    phy_dq_in,
  input  logic               phy_dq_in_valid,
  input  logic [NUM_CE-1:0]  phy_rb_n,
  output logic [EPOCH_W-1:0] phy_epoch,
  output pnf_cyc_type_e      phy_cyc_type,
  output logic [1:0]         phy_phase,
  output logic               phy_phase_start
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned COUNT_W = 16;

  // only the chip enable asserted
  localparam logic [VEC_W-1:0] IDLE_VEC = VEC_W'((1 << VEC_CE) | (1 << VEC_WE_N) | (1 << VEC_RE_N));

  typedef struct packed {
    pnf_cyc_type_e      ctype;
    logic [CE_W-1:0]    ce;
    logic [EPOCH_W-1:0] epoch;
    logic [DQ_W-1:0]    data;
    logic [COUNT_W-1:0] first_count;
    logic [PHASE_W-1:0] last_phase;
    pnf_cyc_timing_t    timing;
  } pnf_phy_entry_t;

  logic intake_open_q;

  pnf_phy_entry_t intake_entry;
  logic           intake_fire;

  pnf_phy_entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic                             queue_wr_ptr_q;
  logic                             queue_rd_ptr_q;
  logic [1:0]                       queue_count_q;
  logic                             queue_pop;

  // first_count is used as the entry leaves the queue, not afterwards
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_phy_entry_t     run_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               run_valid_q;
  logic [PHASE_W-1:0] run_phase_q;
  logic [COUNT_W-1:0] run_left_q;
  logic               run_first_q;
  logic               run_last_clock;
  logic [VEC_W-1:0]   run_vec;
  logic [7:0]         next_phase_count;
  logic [DQ_W-1:0]    run_dq;

  logic [NUM_CE-1:0] ce_select;

  logic out_active_q;

  // intake opens one clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open_q <= 1'b0;
    end else begin
      intake_open_q <= 1'b1;
    end
  end

  assign phy_seq_ready = intake_open_q && (queue_count_q != 2'(QUEUE_DEPTH));
  assign intake_fire = seq_phy_valid && phy_seq_ready;

  // phase table lookup at intake
  // The phases are copied into the queue entry, so the runner never indexes
  // the profile and a cycle keeps the bank it was accepted with.
  pnf_cyc_timing_t [NUM_CYC_TYPES-1:0] intake_cyc;
  pnf_cyc_timing_t    intake_timing;
  logic [COUNT_W-1:0] intake_count;

  assign intake_cyc = cfg_profile[seq_phy_cyc.epoch[0]].cyc;

  always_comb begin
    intake_timing = '0;
    unique case (seq_phy_cyc.ctype)
      CYC_CMD: intake_timing = intake_cyc[CYC_CMD];
      CYC_ADDR: intake_timing = intake_cyc[CYC_ADDR];
      CYC_DIN: intake_timing = intake_cyc[CYC_DIN];
      CYC_DOUT: intake_timing = intake_cyc[CYC_DOUT];
      CYC_STAT: intake_timing = intake_cyc[CYC_STAT];
      default: intake_timing[0].vec = IDLE_VEC;
    endcase
  end

  // a cycle never takes zero clocks
  assign intake_count = (seq_phy_cyc.ctype == CYC_IDLE) ? seq_phy_cyc.idle_count
                                                        : COUNT_W'(intake_timing[0].count);

  always_comb begin
    intake_entry.ctype = seq_phy_cyc.ctype;
    intake_entry.ce = seq_phy_cyc.ce;
    intake_entry.epoch = seq_phy_cyc.epoch;
    intake_entry.data = seq_phy_cyc.data;
    intake_entry.timing = intake_timing;
    intake_entry.first_count = (intake_count == '0) ? COUNT_W'(1) : intake_count;
    intake_entry.last_phase = '0;
    for (int p = 1; p < NUM_PHASES; p++) begin
      if (intake_entry.last_phase == PHASE_W'(p - 1) && intake_timing[p].count != 8'd0) begin
        intake_entry.last_phase = PHASE_W'(p);
      end
    end
  end

  // cycle queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= 1'b0;
      queue_rd_ptr_q <= 1'b0;
      queue_count_q <= '0;
    end else begin
      if (intake_fire) begin
        queue_wr_ptr_q <= !queue_wr_ptr_q;
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= !queue_rd_ptr_q;
      end
      queue_count_q <= queue_count_q + 2'(intake_fire) - 2'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (intake_fire) begin
      queue_q[queue_wr_ptr_q] <= intake_entry;
    end
  end

  // phase runner
  assign run_vec = run_q.timing[run_phase_q].vec;
  assign next_phase_count = run_q.timing[run_phase_q+PHASE_W'(1)].count;
  assign run_last_clock = (run_left_q == COUNT_W'(1)) && (run_phase_q == run_q.last_phase);
  assign queue_pop = (queue_count_q != '0) && (!run_valid_q || run_last_clock);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_phase_q <= '0;
      run_left_q <= '0;
      run_first_q <= 1'b0;
    end else begin
      if (run_valid_q) begin
        run_left_q <= run_left_q - COUNT_W'(1);
        run_first_q <= 1'b0;
      end
      if (run_valid_q && (run_left_q == COUNT_W'(1)) && !run_last_clock) begin
        run_phase_q <= run_phase_q + PHASE_W'(1);
        run_left_q <= COUNT_W'(next_phase_count);
        run_first_q <= 1'b1;
      end
      if (run_valid_q && run_last_clock) begin
        run_valid_q <= 1'b0;
      end
      if (queue_pop) begin
        run_valid_q <= 1'b1;
        run_phase_q <= '0;
        run_left_q <= queue_q[queue_rd_ptr_q].first_count;
        run_first_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      run_q <= queue_q[queue_rd_ptr_q];
    end
  end

  always_comb begin
    ce_select = '0;
    for (int c = 0; c < NUM_CE; c++) begin
      ce_select[c] = (run_q.ce == CE_W'(c));
    end
  end

  always_comb begin
    unique case (run_q.ctype)
      CYC_CMD, CYC_ADDR: run_dq = DQ_W'(run_q.data[7:0]);
      CYC_DIN: run_dq = run_q.data;
      default: run_dq = '0;
    endcase
  end

  // pin register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      phy_ce_n <= '1;
      phy_cle <= 1'b0;
      phy_ale <= 1'b0;
      phy_we_n <= 1'b1;
      phy_re_n <= 1'b1;
      phy_dq_oe <= 1'b0;
      phy_dq_out <= '0;
      phy_dq_out_valid <= 1'b0;
      phy_epoch <= '0;
      phy_cyc_type <= CYC_IDLE;
      phy_phase <= '0;
      phy_phase_start <= 1'b0;
      phy_wp_n <= 1'b0;
    end else begin
      out_active_q <= run_valid_q;
      phy_wp_n <= !cfg_wp;
      phy_ce_n <= (run_valid_q && run_vec[VEC_CE]) ? ~ce_select : '1;
      phy_cle <= run_valid_q && run_vec[VEC_CLE];
      phy_ale <= run_valid_q && run_vec[VEC_ALE];
      phy_we_n <= !run_valid_q || run_vec[VEC_WE_N];
      phy_re_n <= !run_valid_q || run_vec[VEC_RE_N];
      phy_dq_oe <= run_valid_q && run_vec[VEC_DQ_OE];
      phy_dq_out <= run_valid_q ? run_dq : '0;
      phy_dq_out_valid <= run_valid_q && (run_q.ctype == CYC_DIN) && run_first_q && (run_phase_q == '0);
      phy_cyc_type <= run_valid_q ? run_q.ctype : CYC_IDLE;
      phy_phase <= run_valid_q ? run_phase_q : '0;
      phy_phase_start <= run_valid_q && run_first_q;
      if (run_valid_q) begin
        phy_epoch <= run_q.epoch;
      end
    end
  end

  assign phy_seq_idle = (queue_count_q == '0) && !run_valid_q && !out_active_q;

  // returning words and ready/busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_seq_rdata_valid <= 1'b0;
      phy_seq_rb_n <= '0;
    end else begin
      phy_seq_rdata_valid <= phy_dq_in_valid;
      phy_seq_rb_n <= phy_rb_n;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_dq_in_valid) begin
      phy_seq_rdata <= phy_dq_in;
    end
  end

endmodule
