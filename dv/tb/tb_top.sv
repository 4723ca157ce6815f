module tb_top;

  import pnf_pkg::*;

  localparam int unsigned NUM_CH = RING_NUM_CH;
  localparam int unsigned NUM_CE = RING_NUM_CE;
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

  // host memory master
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_ID_W-1:0]   m_axi_awid;
  logic [HADDR_W-1:0]    m_axi_awaddr;
  logic [AXI_LEN_W-1:0]  m_axi_awlen;
  logic [2:0]            m_axi_awsize;
  logic [1:0]            m_axi_awburst;
  logic [3:0]            m_axi_awcache;
  logic [2:0]            m_axi_awprot;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [WORD_BITS-1:0]  m_axi_wdata;
  logic [WORD_BYTES-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [AXI_ID_W-1:0]   m_axi_bid;
  logic [1:0]            m_axi_bresp;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [AXI_ID_W-1:0]   m_axi_arid;
  logic [HADDR_W-1:0]    m_axi_araddr;
  logic [AXI_LEN_W-1:0]  m_axi_arlen;
  logic [2:0]            m_axi_arsize;
  logic [1:0]            m_axi_arburst;
  logic [3:0]            m_axi_arcache;
  logic [2:0]            m_axi_arprot;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [AXI_ID_W-1:0]   m_axi_rid;
  logic [WORD_BITS-1:0]  m_axi_rdata;
  logic [1:0]            m_axi_rresp;
  logic                  m_axi_rlast;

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

  // top inputs as the top sees them, half a clock late while port_skew is set
  logic                           dut_s_axil_awvalid;
  logic [AXIL_ADDR_W-1:0]         dut_s_axil_awaddr;
  logic [2:0]                     dut_s_axil_awprot;
  logic                           dut_s_axil_wvalid;
  logic [31:0]                    dut_s_axil_wdata;
  logic [3:0]                     dut_s_axil_wstrb;
  logic                           dut_s_axil_bready;
  logic                           dut_s_axil_arvalid;
  logic [AXIL_ADDR_W-1:0]         dut_s_axil_araddr;
  logic [2:0]                     dut_s_axil_arprot;
  logic                           dut_s_axil_rready;
  logic                           dut_m_axi_awready;
  logic                           dut_m_axi_wready;
  logic                           dut_m_axi_bvalid;
  logic [AXI_ID_W-1:0]            dut_m_axi_bid;
  logic [1:0]                     dut_m_axi_bresp;
  logic                           dut_m_axi_arready;
  logic                           dut_m_axi_rvalid;
  logic [AXI_ID_W-1:0]            dut_m_axi_rid;
  logic [WORD_BITS-1:0]           dut_m_axi_rdata;
  logic [1:0]                     dut_m_axi_rresp;
  logic                           dut_m_axi_rlast;
  logic [NUM_CH-1:0][DQ_W-1:0]    dut_phy_dq_in;
  logic [NUM_CH-1:0]              dut_phy_dq_in_valid;
  logic [NUM_CH-1:0][NUM_CE-1:0]  dut_phy_rb_n;
  bit                             port_skew = 1'b0;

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

  pnf_ring_top #(
    .NUM_CH (NUM_CH),
    .NUM_CE (NUM_CE)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awvalid   (dut_s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (dut_s_axil_awaddr),
    .s_axil_awprot    (dut_s_axil_awprot),
    .s_axil_wvalid    (dut_s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (dut_s_axil_wdata),
    .s_axil_wstrb     (dut_s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (dut_s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (dut_s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (dut_s_axil_araddr),
    .s_axil_arprot    (dut_s_axil_arprot),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (dut_s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (dut_m_axi_awready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awcache    (m_axi_awcache),
    .m_axi_awprot     (m_axi_awprot),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (dut_m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_bvalid     (dut_m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_bid        (dut_m_axi_bid),
    .m_axi_bresp      (dut_m_axi_bresp),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (dut_m_axi_arready),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_rvalid     (dut_m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rid        (dut_m_axi_rid),
    .m_axi_rdata      (dut_m_axi_rdata),
    .m_axi_rresp      (dut_m_axi_rresp),
    .m_axi_rlast      (dut_m_axi_rlast),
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
    .phy_dq_in        (dut_phy_dq_in),
    .phy_dq_in_valid  (dut_phy_dq_in_valid),
    .phy_rb_n         (dut_phy_rb_n),
    .phy_epoch        (phy_epoch),
    .phy_cyc_type     (phy_cyc_type),
    .phy_phase        (phy_phase),
    .phy_phase_start  (phy_phase_start)
  );

  // model outputs to the top inputs
  pnf_port_skew #(
    .WIDTH($bits({s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid, s_axil_wdata, s_axil_wstrb,
                   s_axil_bready, s_axil_arvalid, s_axil_araddr, s_axil_arprot, s_axil_rready}))
  ) u_skew_axil (
    .clk    (clk),
    .enable (port_skew),
    .model  ({s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid, s_axil_wdata, s_axil_wstrb,
              s_axil_bready, s_axil_arvalid, s_axil_araddr, s_axil_arprot, s_axil_rready}),
    .dut    ({dut_s_axil_awvalid, dut_s_axil_awaddr, dut_s_axil_awprot, dut_s_axil_wvalid, dut_s_axil_wdata,
              dut_s_axil_wstrb, dut_s_axil_bready, dut_s_axil_arvalid, dut_s_axil_araddr, dut_s_axil_arprot,
              dut_s_axil_rready})
  );

  pnf_port_skew #(
    .WIDTH($bits({m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_bid, m_axi_bresp, m_axi_arready,
                   m_axi_rvalid, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
  ) u_skew_axi (
    .clk    (clk),
    .enable (port_skew),
    .model  ({m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_bid, m_axi_bresp, m_axi_arready, m_axi_rvalid,
              m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
    .dut    ({dut_m_axi_awready, dut_m_axi_wready, dut_m_axi_bvalid, dut_m_axi_bid, dut_m_axi_bresp,
              dut_m_axi_arready, dut_m_axi_rvalid, dut_m_axi_rid, dut_m_axi_rdata, dut_m_axi_rresp,
              dut_m_axi_rlast})
  );

  pnf_port_skew #(
    .WIDTH($bits({phy_dq_in, phy_dq_in_valid, phy_rb_n}))
  ) u_skew_phy (
    .clk    (clk),
    .enable (port_skew),
    .model  ({phy_dq_in, phy_dq_in_valid, phy_rb_n}),
    .dut    ({dut_phy_dq_in, dut_phy_dq_in_valid, dut_phy_rb_n})
  );

  // Every top output must change at a rising clock edge. While port_skew is set, a change at any
  // other time is counted, except in reset and in the instant the reset changes.
  realtime last_rise = 0;
  realtime reset_change = 0;
  int unsigned port_timing_errors = 0;
  int unsigned port_timing_moves [string];

  always @(posedge clk) last_rise = $realtime;
  always @(rst_n) reset_change = $realtime;

  function automatic void output_moved(string name);
    realtime now = $realtime;
    if (!port_skew || !rst_n || now == reset_change || now == last_rise || now == last_rise + 2 * CLOCK_HALF) return;
    if (!port_timing_moves.exists(name)) begin
      port_timing_moves[name] = 0;
      $display("FAIL: [%0d] %s changed half a clock after the rising edge, when the inputs did", cycle, name);
    end
    port_timing_moves[name]++;
    port_timing_errors++;
  endfunction

  always @(s_axil_awready) output_moved("s_axil_awready");
  always @(s_axil_wready) output_moved("s_axil_wready");
  always @(s_axil_bvalid) output_moved("s_axil_bvalid");
  always @(s_axil_bresp) output_moved("s_axil_bresp");
  always @(s_axil_arready) output_moved("s_axil_arready");
  always @(s_axil_rvalid) output_moved("s_axil_rvalid");
  always @(s_axil_rdata) output_moved("s_axil_rdata");
  always @(s_axil_rresp) output_moved("s_axil_rresp");
  always @(m_axi_awvalid) output_moved("m_axi_awvalid");
  always @(m_axi_awid) output_moved("m_axi_awid");
  always @(m_axi_awaddr) output_moved("m_axi_awaddr");
  always @(m_axi_awlen) output_moved("m_axi_awlen");
  always @(m_axi_awsize) output_moved("m_axi_awsize");
  always @(m_axi_awburst) output_moved("m_axi_awburst");
  always @(m_axi_awcache) output_moved("m_axi_awcache");
  always @(m_axi_awprot) output_moved("m_axi_awprot");
  always @(m_axi_wvalid) output_moved("m_axi_wvalid");
  always @(m_axi_wdata) output_moved("m_axi_wdata");
  always @(m_axi_wstrb) output_moved("m_axi_wstrb");
  always @(m_axi_wlast) output_moved("m_axi_wlast");
  always @(m_axi_bready) output_moved("m_axi_bready");
  always @(m_axi_arvalid) output_moved("m_axi_arvalid");
  always @(m_axi_arid) output_moved("m_axi_arid");
  always @(m_axi_araddr) output_moved("m_axi_araddr");
  always @(m_axi_arlen) output_moved("m_axi_arlen");
  always @(m_axi_arsize) output_moved("m_axi_arsize");
  always @(m_axi_arburst) output_moved("m_axi_arburst");
  always @(m_axi_arcache) output_moved("m_axi_arcache");
  always @(m_axi_arprot) output_moved("m_axi_arprot");
  always @(m_axi_rready) output_moved("m_axi_rready");
  always @(irq) output_moved("irq");
  always @(phy_ce_n) output_moved("phy_ce_n");
  always @(phy_cle) output_moved("phy_cle");
  always @(phy_ale) output_moved("phy_ale");
  always @(phy_we_n) output_moved("phy_we_n");
  always @(phy_re_n) output_moved("phy_re_n");
  always @(phy_wp_n) output_moved("phy_wp_n");
  always @(phy_dq_oe) output_moved("phy_dq_oe");
  always @(phy_dq_out) output_moved("phy_dq_out");
  always @(phy_dq_out_valid) output_moved("phy_dq_out_valid");
  always @(phy_epoch) output_moved("phy_epoch");
  always @(phy_cyc_type) output_moved("phy_cyc_type");
  always @(phy_phase) output_moved("phy_phase");
  always @(phy_phase_start) output_moved("phy_phase_start");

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

  pnf_axi_mem_model #(
    .ID_W   (AXI_ID_W),
    .ADDR_W (HADDR_W),
    .LEN_W  (AXI_LEN_W)
  ) u_mem (
    .clk     (clk),
    .rst_n   (rst_n),
    .awvalid (m_axi_awvalid),
    .awready (m_axi_awready),
    .awid    (m_axi_awid),
    .awaddr  (m_axi_awaddr),
    .awlen   (m_axi_awlen),
    .awsize  (m_axi_awsize),
    .awburst (m_axi_awburst),
    .wvalid  (m_axi_wvalid),
    .wready  (m_axi_wready),
    .wdata   (m_axi_wdata),
    .wstrb   (m_axi_wstrb),
    .wlast   (m_axi_wlast),
    .bvalid  (m_axi_bvalid),
    .bready  (m_axi_bready),
    .bid     (m_axi_bid),
    .bresp   (m_axi_bresp),
    .arvalid (m_axi_arvalid),
    .arready (m_axi_arready),
    .arid    (m_axi_arid),
    .araddr  (m_axi_araddr),
    .arlen   (m_axi_arlen),
    .arsize  (m_axi_arsize),
    .arburst (m_axi_arburst),
    .rvalid  (m_axi_rvalid),
    .rready  (m_axi_rready),
    .rid     (m_axi_rid),
    .rdata   (m_axi_rdata),
    .rresp   (m_axi_rresp),
    .rlast   (m_axi_rlast)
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

  pnf_top_test u_test ();

endmodule
