module tb_pnf_phy_if;
  import pnf_pkg::*;
  import pnf_seq_default_pkg::*;

  localparam int unsigned NUM_CE = 8;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned INTAKE_TO_PIN = 3;

  typedef struct {
    longint unsigned   accepted;
    logic [NUM_CE-1:0] ce_n;
    logic              cle;
    logic              ale;
    logic              we_n;
    logic              re_n;
    logic              dq_oe;
    logic [DQ_W-1:0]   dq_out;
    logic              dq_out_valid;
    logic [EPOCH_W-1:0] epoch;
    pnf_cyc_type_e     ctype;
    logic [1:0]        phase;
    logic              phase_start;
  } pin_clock_t;

  typedef struct {
    longint unsigned due;
    logic [DQ_W-1:0] data;
  } reply_t;

  logic clk;
  logic rst_n;

  pnf_profile_t [1:0] cfg_profile;
  logic               cfg_wp;
  logic               seq_phy_valid;
  logic               phy_seq_ready;
  pnf_bus_cyc_t       seq_phy_cyc;
  logic               phy_seq_rdata_valid;
  logic [DQ_W-1:0]    phy_seq_rdata;
  logic [NUM_CE-1:0]  phy_seq_rb_n;
  logic               phy_seq_idle;
  logic [NUM_CE-1:0]  phy_ce_n;
  logic               phy_cle;
  logic               phy_ale;
  logic               phy_we_n;
  logic               phy_re_n;
  logic               phy_wp_n;
  logic               phy_dq_oe;
  logic [DQ_W-1:0]    phy_dq_out;
  logic               phy_dq_out_valid;
  logic [DQ_W-1:0]    phy_dq_in;
  logic               phy_dq_in_valid;
  logic [NUM_CE-1:0]  phy_rb_n;
  logic [EPOCH_W-1:0] phy_epoch;
  pnf_cyc_type_e      phy_cyc_type;
  logic [1:0]         phy_phase;
  logic               phy_phase_start;

  pnf_phy_if #(
    .NUM_CE(NUM_CE)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_profile        (cfg_profile),
    .cfg_wp             (cfg_wp),
    .seq_phy_valid      (seq_phy_valid),
    .phy_seq_ready      (phy_seq_ready),
    .seq_phy_cyc        (seq_phy_cyc),
    .phy_seq_rdata_valid(phy_seq_rdata_valid),
    .phy_seq_rdata      (phy_seq_rdata),
    .phy_seq_rb_n       (phy_seq_rb_n),
    .phy_seq_idle       (phy_seq_idle),
    .phy_ce_n           (phy_ce_n),
    .phy_cle            (phy_cle),
    .phy_ale            (phy_ale),
    .phy_we_n           (phy_we_n),
    .phy_re_n           (phy_re_n),
    .phy_wp_n           (phy_wp_n),
    .phy_dq_oe          (phy_dq_oe),
    .phy_dq_out         (phy_dq_out),
    .phy_dq_out_valid   (phy_dq_out_valid),
    .phy_dq_in          (phy_dq_in),
    .phy_dq_in_valid    (phy_dq_in_valid),
    .phy_rb_n           (phy_rb_n),
    .phy_epoch          (phy_epoch),
    .phy_cyc_type       (phy_cyc_type),
    .phy_phase          (phy_phase),
    .phy_phase_start    (phy_phase_start)
  );

  pin_clock_t      expected [$];
  reply_t          replies [$];
  logic [DQ_W-1:0] returned [$];

  longint unsigned cycle;
  int unsigned     passes;
  int unsigned     fails;
  int unsigned     mode;
  int unsigned     cycles_sent;
  int unsigned     din_pins_seen;
  int unsigned     busy_clocks;
  logic            stimulus_on;
  logic            wp_q;
  logic [NUM_CE-1:0] rb_q;
  logic            reply_pending;
  logic            reply_pending_q;
  logic            first_clock;
  longint unsigned last_reply_due;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string what);
    fails++;
    if (fails < 20) begin
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic pnf_cyc_timing_t random_timing();
    pnf_cyc_timing_t timing;
    logic            ended;
    ended = 1'b0;
    timing = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      timing[p].vec = VEC_W'($urandom());
      timing[p].count = 8'($urandom_range(1, 4));
      if (p > 0 && $urandom_range(0, 2) == 0) begin
        ended = 1'b1;
      end
      if (ended || (p == 0 && $urandom_range(0, 15) == 0)) begin
        timing[p].count = 8'd0;
      end
    end
    return timing;
  endfunction

  function automatic pnf_profile_t random_profile();
    pnf_profile_t profile;
    profile = default_profile();
    for (int t = 0; t < NUM_CYC_TYPES; t++) begin
      profile.cyc[t] = random_timing();
    end
    return profile;
  endfunction

  // independent expansion of one cycle into pin clocks
  function automatic void expand(input pnf_bus_cyc_t cyc, input longint unsigned accepted);
    pnf_cyc_timing_t timing;
    pin_clock_t      pins;
    int unsigned     clocks;
    pins.accepted = accepted;
    pins.epoch = cyc.epoch;
    pins.ctype = cyc.ctype;
    if (cyc.ctype == CYC_IDLE) begin
      clocks = (cyc.idle_count == 0) ? 1 : cyc.idle_count;
      for (int i = 0; i < clocks; i++) begin
        pins.ce_n = ~(NUM_CE'(1) << cyc.ce);
        pins.cle = 1'b0;
        pins.ale = 1'b0;
        pins.we_n = 1'b1;
        pins.re_n = 1'b1;
        pins.dq_oe = 1'b0;
        pins.dq_out = '0;
        pins.dq_out_valid = 1'b0;
        pins.phase = 2'd0;
        pins.phase_start = (i == 0);
        expected.push_back(pins);
      end
      return;
    end
    timing = cfg_profile[cyc.epoch[0]].cyc[cyc.ctype];
    for (int p = 0; p < NUM_PHASES; p++) begin
      clocks = timing[p].count;
      if (p == 0 && clocks == 0) begin
        clocks = 1;
      end else if (clocks == 0) begin
        break;
      end
      for (int i = 0; i < clocks; i++) begin
        pins.ce_n = timing[p].vec[VEC_CE] ? ~(NUM_CE'(1) << cyc.ce) : '1;
        pins.cle = timing[p].vec[VEC_CLE];
        pins.ale = timing[p].vec[VEC_ALE];
        pins.we_n = timing[p].vec[VEC_WE_N];
        pins.re_n = timing[p].vec[VEC_RE_N];
        pins.dq_oe = timing[p].vec[VEC_DQ_OE];
        pins.dq_out = (cyc.ctype == CYC_DIN) ? cyc.data
            : (cyc.ctype == CYC_CMD || cyc.ctype == CYC_ADDR) ? DQ_W'(cyc.data[7:0]) : '0;
        pins.dq_out_valid = (cyc.ctype == CYC_DIN) && p == 0 && i == 0;
        pins.phase = 2'(p);
        pins.phase_start = (i == 0);
        expected.push_back(pins);
      end
    end
  endfunction

  function automatic pnf_bus_cyc_t random_cycle();
    pnf_bus_cyc_t cyc;
    cyc.ctype = pnf_cyc_type_e'($urandom_range(0, 5));
    cyc.ce = CE_W'($urandom_range(0, NUM_CE - 1));
    cyc.epoch = EPOCH_W'($urandom());
    cyc.idle_count = 16'($urandom_range(0, 6));
    cyc.data = $urandom();
    if (mode == 1) begin
      cyc.ctype = ($urandom_range(0, 1) == 0) ? CYC_DIN : CYC_DOUT;
      cyc.epoch = 8'd4;
    end
    return cyc;
  endfunction

  // checks on the pins
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      expected.delete();
      replies.delete();
      returned.delete();
      reply_pending = 1'b0;
      reply_pending_q = 1'b0;
      if (phy_seq_ready) begin
        fail("ready in reset");
      end
    end else begin
      logic active;
      active = !(phy_ce_n == '1 && phy_cyc_type == CYC_IDLE && !phy_phase_start);
      if (active) begin
        busy_clocks++;
        if (phy_dq_out_valid) begin
          din_pins_seen++;
        end
        if (expected.size() == 0) begin
          fail("pins active with nothing sent");
        end else begin
          pin_clock_t want;
          want = expected.pop_front();
          if (phy_ce_n !== want.ce_n || phy_cle !== want.cle || phy_ale !== want.ale
              || phy_we_n !== want.we_n || phy_re_n !== want.re_n || phy_dq_oe !== want.dq_oe
              || phy_dq_out !== want.dq_out || phy_dq_out_valid !== want.dq_out_valid
              || phy_epoch !== want.epoch || phy_cyc_type !== want.ctype
              || phy_phase !== want.phase || phy_phase_start !== want.phase_start) begin
            fail($sformatf("pins %s ph %0d start %0d ce_n %b vec %b%b%b%b%b dq %h, want %s ph %0d start %0d ce_n %b vec %b%b%b%b%b dq %h",
                phy_cyc_type.name(), phy_phase, phy_phase_start, phy_ce_n, phy_dq_oe, phy_re_n,
                phy_we_n, phy_ale, phy_cle, phy_dq_out, want.ctype.name(), want.phase,
                want.phase_start, want.ce_n, want.dq_oe, want.re_n, want.we_n, want.ale, want.cle,
                want.dq_out));
          end else begin
            passes++;
          end

          // each data-out or status cycle gets one word back
          if ((want.ctype == CYC_DOUT || want.ctype == CYC_STAT) && want.phase_start
              && want.phase == 2'd0) begin
            reply_t reply;
            reply.due = cycle + $urandom_range(1, 6);
            if (reply.due <= last_reply_due) begin
              reply.due = last_reply_due + 1;
            end
            last_reply_due = reply.due;
            reply.data = $urandom();
            replies.push_back(reply);
          end
        end
      end else if (expected.size() > 0 && expected[0].accepted + INTAKE_TO_PIN <= cycle) begin
        fail("bubble on the bus with a cycle waiting");
      end
      if (phy_seq_idle && (expected.size() > 0 || active)) begin
        fail("idle while cycles remain");
      end
      if (rb_q !== phy_seq_rb_n && !first_clock) begin
        fail("ready/busy not one flop behind");
      end
      if (phy_wp_n !== !wp_q && !first_clock) begin
        fail("write protect pin wrong");
      end

      // words back to the sequencer
      if (reply_pending_q) begin
        if (!phy_seq_rdata_valid || returned.size() == 0 || phy_seq_rdata !== returned[0]) begin
          fail("returned word lost or wrong");
        end else begin
          passes++;
        end
        void'(returned.pop_front());
      end else if (phy_seq_rdata_valid) begin
        fail("returned word not sent");
      end

      // intake
      if (seq_phy_valid && phy_seq_ready) begin
        expand(seq_phy_cyc, cycle);
        cycles_sent++;
      end
    end

    rb_q <= phy_rb_n;
    wp_q <= cfg_wp;
    first_clock <= !rst_n;
    reply_pending_q = reply_pending;
    reply_pending = 1'b0;
    phy_dq_in_valid <= 1'b0;
    if (rst_n && replies.size() > 0 && replies[0].due == cycle) begin
      reply_t reply;
      reply = replies.pop_front();
      phy_dq_in_valid <= 1'b1;
      phy_dq_in <= reply.data;
      returned.push_back(reply.data);
      reply_pending = 1'b1;
    end
    if ($urandom_range(0, 30) == 0) begin
      phy_rb_n <= NUM_CE'($urandom());
    end
    if ($urandom_range(0, 200) == 0) begin
      cfg_wp <= !cfg_wp;
    end

    // stimulus, held until accepted
    if (!seq_phy_valid || phy_seq_ready) begin
      seq_phy_valid <= stimulus_on && (mode == 1 || $urandom_range(0, 3) != 0);
      seq_phy_cyc <= random_cycle();
      if (mode == 0 && $urandom_range(0, 40) == 0) begin
        cfg_profile[$urandom_range(0, 1)] <= random_profile();
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    passes = 0;
    fails = 0;
    mode = 0;
    cycles_sent = 0;
    din_pins_seen = 0;
    busy_clocks = 0;
    stimulus_on = 1'b0;
    reply_pending = 1'b0;
    reply_pending_q = 1'b0;
    first_clock = 1'b1;
    last_reply_due = 0;
    cfg_wp = 1'b0;
    wp_q = 1'b0;
    seq_phy_valid = 1'b0;
    seq_phy_cyc = '0;
    phy_dq_in = '0;
    phy_dq_in_valid = 1'b0;
    phy_rb_n = '1;
    rb_q = '1;
    void'($urandom(32'h5eed_0002));
    cfg_profile[0] = random_profile();
    cfg_profile[1] = random_profile();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    stimulus_on <= 1'b1;

    // random cycles and profiles
    repeat (60_000) @(posedge clk);

    // reset under traffic, traffic from the first clock after
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20_000) @(posedge clk);

    // one data cycle per clock with the reset profile
    stimulus_on <= 1'b0;
    wait (phy_seq_idle && expected.size() == 0 && !seq_phy_valid);
    @(posedge clk);
    cfg_profile[0] <= default_profile();
    cfg_profile[1] <= default_profile();
    mode = 1;
    @(posedge clk);
    busy_clocks = 0;
    cycles_sent = 0;
    stimulus_on <= 1'b1;
    repeat (2000) @(posedge clk);
    stimulus_on <= 1'b0;
    wait (phy_seq_idle && expected.size() == 0 && !seq_phy_valid);
    repeat (10) @(posedge clk);
    if (busy_clocks != cycles_sent || cycles_sent < 1990) begin
      fail($sformatf("data cycles: %0d sent, %0d bus clocks", cycles_sent, busy_clocks));
    end else begin
      passes++;
    end
    $display("data cycles: %0d sent in 2000 clocks, %0d bus clocks", cycles_sent, busy_clocks);

    if (fails == 0) begin
      $display("PASS pnf_phy_if");
    end else begin
      $display("FAIL pnf_phy_if");
    end
    $display("%0d passed, %0d failed", passes, fails);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passes, fails + 1);
    $finish;
  end

endmodule
