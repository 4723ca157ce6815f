module tb_stream_top;

  import pnf_pkg::*;

  localparam int unsigned NUM_CH = STREAM_NUM_CH;
  localparam int unsigned NUM_CE = STREAM_NUM_CE;
  localparam int unsigned CLOCK_HALF = 5;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned watchdog_limit;

  // configuration slave
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0]             s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [31:0]            s_axil_wdata;
  logic [3:0]             s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0]             s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [31:0]            s_axil_rdata;
  logic [1:0]             s_axil_rresp;

  // streams
  logic                                   s_cmd_tvalid;
  logic                                   s_cmd_tready;
  logic [$bits(pnf_desc_t)-1:0]           s_cmd_tdata;
  logic                                   s_wdata_tvalid;
  logic                                   s_wdata_tready;
  logic [WORD_BITS-1:0]                   s_wdata_tdata;
  logic                                   s_wdata_tlast;
  logic                                   m_rdata_tvalid;
  logic                                   m_rdata_tready;
  logic [WORD_BITS-1:0]                   m_rdata_tdata;
  logic [TAG_W+SLOT_W:0]                  m_rdata_tuser;
  logic                                   m_rdata_tlast;
  logic                                   m_cmpl_tvalid;
  logic                                   m_cmpl_tready;
  logic [$bits(pnf_cqe_t)-1:0]            m_cmpl_tdata;

  logic irq;

  // phy
  logic          [NUM_CH-1:0][NUM_CE-1:0]  phy_ce_n;
  logic          [NUM_CH-1:0]              phy_cle;
  logic          [NUM_CH-1:0]              phy_ale;
  logic          [NUM_CH-1:0]              phy_we_n;
  logic          [NUM_CH-1:0]              phy_re_n;
  logic          [NUM_CH-1:0]              phy_wp_n;
  logic          [NUM_CH-1:0]              phy_dq_oe;
  logic          [NUM_CH-1:0][DQ_W-1:0]    phy_dq_out;
  logic          [NUM_CH-1:0]              phy_dq_out_valid;
  logic          [NUM_CH-1:0][DQ_W-1:0]    phy_dq_in;
  logic          [NUM_CH-1:0]              phy_dq_in_valid;
  logic          [NUM_CH-1:0][NUM_CE-1:0]  phy_rb_n;
  logic          [NUM_CH-1:0][EPOCH_W-1:0] phy_epoch;
  pnf_cyc_type_e [NUM_CH-1:0]              phy_cyc_type;
  logic          [NUM_CH-1:0][1:0]         phy_phase;
  logic          [NUM_CH-1:0]              phy_phase_start;

  // clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  initial begin
    cycle = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 2_000_000;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog_limit) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      u_test.watchdog_expired();
    end
  end

  pnf_stream_top #(
    .NUM_CH (NUM_CH),
    .NUM_CE (NUM_CE)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awprot    (s_axil_awprot),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arprot    (s_axil_arprot),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .s_cmd_tvalid     (s_cmd_tvalid),
    .s_cmd_tready     (s_cmd_tready),
    .s_cmd_tdata      (s_cmd_tdata),
    .s_wdata_tvalid   (s_wdata_tvalid),
    .s_wdata_tready   (s_wdata_tready),
    .s_wdata_tdata    (s_wdata_tdata),
    .s_wdata_tlast    (s_wdata_tlast),
    .m_rdata_tvalid   (m_rdata_tvalid),
    .m_rdata_tready   (m_rdata_tready),
    .m_rdata_tdata    (m_rdata_tdata),
    .m_rdata_tuser    (m_rdata_tuser),
    .m_rdata_tlast    (m_rdata_tlast),
    .m_cmpl_tvalid    (m_cmpl_tvalid),
    .m_cmpl_tready    (m_cmpl_tready),
    .m_cmpl_tdata     (m_cmpl_tdata),
    .irq              (irq),
    .phy_ce_n         (phy_ce_n),
    .phy_cle          (phy_cle),
    .phy_ale          (phy_ale),
    .phy_we_n         (phy_we_n),
    .phy_re_n         (phy_re_n),
    .phy_wp_n         (phy_wp_n),
    .phy_dq_oe        (phy_dq_oe),
    .phy_dq_out       (phy_dq_out),
    .phy_dq_out_valid (phy_dq_out_valid),
    .phy_dq_in        (phy_dq_in),
    .phy_dq_in_valid  (phy_dq_in_valid),
    .phy_rb_n         (phy_rb_n),
    .phy_epoch        (phy_epoch),
    .phy_cyc_type     (phy_cyc_type),
    .phy_phase        (phy_phase),
    .phy_phase_start  (phy_phase_start)
  );

  pnf_axil_master #(
    .ADDR_W (AXIL_ADDR_W)
  ) u_axil (
    .clk     (clk),
    .rst_n   (rst_n),
    .awvalid (s_axil_awvalid),
    .awready (s_axil_awready),
    .awaddr  (s_axil_awaddr),
    .awprot  (s_axil_awprot),
    .wvalid  (s_axil_wvalid),
    .wready  (s_axil_wready),
    .wdata   (s_axil_wdata),
    .wstrb   (s_axil_wstrb),
    .bvalid  (s_axil_bvalid),
    .bready  (s_axil_bready),
    .bresp   (s_axil_bresp),
    .arvalid (s_axil_arvalid),
    .arready (s_axil_arready),
    .araddr  (s_axil_araddr),
    .arprot  (s_axil_arprot),
    .rvalid  (s_axil_rvalid),
    .rready  (s_axil_rready),
    .rdata   (s_axil_rdata),
    .rresp   (s_axil_rresp)
  );

  // phy and nand models
  pnf_nand_model_pkg::pnf_nand_target targets [NUM_CH][NUM_CE];
  pnf_nand_model_pkg::pnf_nand_times phy_times [NUM_CH];
  int unsigned model_errors [NUM_CH];
  int unsigned busy_errors [NUM_CH];
  int unsigned epoch_errors [NUM_CH];
  longint unsigned data_beats [NUM_CH];
  longint unsigned rr_checks [NUM_CH];
  longint unsigned wb_checks [NUM_CH];
  longint          rr_closest [NUM_CH];
  longint          wb_closest [NUM_CH];
  bit models_ready = 1'b0;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    pnf_phy_model #(
      .NUM_CE  (NUM_CE),
      .CHANNEL (ch)
    ) u_phy (
      .clk              (clk),
      .rst_n            (rst_n),
      .phy_ce_n         (phy_ce_n[ch]),
      .phy_cle          (phy_cle[ch]),
      .phy_ale          (phy_ale[ch]),
      .phy_we_n         (phy_we_n[ch]),
      .phy_re_n         (phy_re_n[ch]),
      .phy_wp_n         (phy_wp_n[ch]),
      .phy_dq_oe        (phy_dq_oe[ch]),
      .phy_dq_out       (phy_dq_out[ch]),
      .phy_dq_out_valid (phy_dq_out_valid[ch]),
      .phy_dq_in        (phy_dq_in[ch]),
      .phy_dq_in_valid  (phy_dq_in_valid[ch]),
      .phy_rb_n         (phy_rb_n[ch]),
      .phy_epoch        (phy_epoch[ch]),
      .phy_cyc_type     (phy_cyc_type[ch]),
      .phy_phase        (phy_phase[ch]),
      .phy_phase_start  (phy_phase_start[ch])
    );

    // handles for the tests, taken once the model has built them
    initial begin
      #1;
      phy_times[ch] = u_phy.times;
      for (int ce = 0; ce < NUM_CE; ce++) targets[ch][ce] = u_phy.target[ce];
    end

    // model counters
    always @(posedge clk) begin
      int unsigned busy;
      int unsigned epoch;
      busy = 0;
      epoch = u_phy.epoch_errors;
      for (int ce = 0; ce < NUM_CE; ce++) begin
        busy += u_phy.target[ce].busy_errors;
        epoch += u_phy.target[ce].epoch_errors;
      end
      model_errors[ch] <= u_phy.total_errors();
      busy_errors[ch] <= busy;
      epoch_errors[ch] <= epoch;
      data_beats[ch] <= u_phy.din_beats + u_phy.dout_beats;
      rr_checks[ch] <= u_phy.rr_checked;
      wb_checks[ch] <= u_phy.wb_checked;
      rr_closest[ch] <= u_phy.rr_closest;
      wb_closest[ch] <= u_phy.wb_closest;
    end
  end

  initial begin
    #2;
    models_ready = 1'b1;
  end

  pnf_stream_test u_test ();

endmodule
