module tb_pnf_pbuf;
  import pnf_pkg::*;

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned RUN_CYCLES = 40_000;
  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned SHARED_WAIT_LIMIT = 12;

  typedef struct {
    longint unsigned      due;
    logic                 known;
    logic [WORD_BITS-1:0] data;
  } expect_t;

  logic clk;
  logic rst_n;

  logic                 [NUM_PORTS-1:0] valid;
  logic                 [NUM_PORTS-1:0] ready;
  pnf_pbuf_req_t        [NUM_PORTS-1:0] req;
  logic                 [NUM_PORTS-1:0] rvalid;
  logic [WORD_BITS-1:0]                 rdata [NUM_PORTS];

  pnf_pbuf u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_pbuf_valid    (valid[0]),
    .pbuf_seq_ready    (ready[0]),
    .seq_pbuf_req      (req[0]),
    .pbuf_seq_rvalid   (rvalid[0]),
    .pbuf_seq_rdata    (rdata[0]),
    .dec_pbuf_valid    (valid[1]),
    .pbuf_dec_ready    (ready[1]),
    .dec_pbuf_req      (req[1]),
    .pbuf_dec_rvalid   (rvalid[1]),
    .pbuf_dec_rdata    (rdata[1]),
    .enc_pbuf_valid    (valid[2]),
    .pbuf_enc_ready    (ready[2]),
    .enc_pbuf_req      (req[2]),
    .pbuf_enc_rvalid   (rvalid[2]),
    .pbuf_enc_rdata    (rdata[2]),
    .dmover_pbuf_valid (valid[3]),
    .pbuf_dmover_ready (ready[3]),
    .dmover_pbuf_req   (req[3]),
    .pbuf_dmover_rvalid(rvalid[3]),
    .pbuf_dmover_rdata (rdata[3])
  );

  logic [WORD_BITS-1:0] ref_mem [BUFS_PER_CH][BUF_WORDS];
  logic                 ref_known [BUFS_PER_CH][BUF_WORDS];
  expect_t              pending [NUM_PORTS][$];

  longint unsigned cycle;
  int unsigned     passes;
  int unsigned     fails;
  int unsigned     accepted [NUM_PORTS];
  int unsigned     waited [NUM_PORTS];
  int unsigned     max_wait [NUM_PORTS];
  int unsigned     nand_burst_left;
  int unsigned     mode;
  logic            in_reset_window;
  logic            first_clock;

  always @(posedge clk) begin
    first_clock <= !rst_n;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [WORD_BITS-1:0] random_word();
    logic [WORD_BITS-1:0] word;
    for (int i = 0; i < WORD_BITS / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word;
  endfunction

  function automatic void fail(input string what);
    fails++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endfunction

  function automatic pnf_pbuf_req_t new_request(input int port);
    pnf_pbuf_req_t request;
    request.buf_id = 1'($urandom_range(0, 1));
    if (mode == 1) begin
      request.buf_id = 1'b0;
    end
    request.addr = BUF_ADDR_W'($urandom_range(0, 40));
    if (port == 0 || $urandom_range(0, 3) == 0) begin
      request.addr = BUF_ADDR_W'($urandom_range(0, BUF_WORDS - 1));
    end
    request.we = ($urandom_range(0, 1) == 1);
    request.wdata = random_word();
    return request;
  endfunction

  // scoreboard and stimulus
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        pending[p].delete();
        if (ready[p]) begin
          fail($sformatf("port %0d ready in reset", p));
        end
      end
    end else begin
      // read data
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pending[p].size() > 0 && pending[p][0].due == cycle) begin
          if (!rvalid[p]) begin
            fail($sformatf("port %0d read data missing", p));
          end else if (pending[p][0].known && rdata[p] !== pending[p][0].data) begin
            fail($sformatf("port %0d read data mismatch", p));
          end else begin
            passes++;
          end
          void'(pending[p].pop_front());
        end else if (rvalid[p]) begin
          fail($sformatf("port %0d stray read data", p));
        end
      end

      // accepted requests
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (valid[p] && ready[p]) begin
          accepted[p]++;
          if (waited[p] > max_wait[p]) begin
            max_wait[p] = waited[p];
          end
          waited[p] = 0;
          if (req[p].we) begin
            ref_mem[req[p].buf_id][req[p].addr] = req[p].wdata;
            ref_known[req[p].buf_id][req[p].addr] = 1'b1;
          end else begin
            expect_t entry;
            entry.due = cycle + PBUF_RD_LATENCY;
            entry.known = ref_known[req[p].buf_id][req[p].addr];
            entry.data = ref_mem[req[p].buf_id][req[p].addr];
            pending[p].push_back(entry);
          end
        end else if (valid[p]) begin
          waited[p]++;
        end
        if (p == 0 && valid[p] && !ready[p] && !first_clock) begin
          fail("nand side stalled");
        end
      end
    end

    // new requests, held until accepted
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!valid[p] || ready[p]) begin
        logic want;
        if (p == 0) begin
          // one word per 8 clocks at full rate, with short bursts
          if (nand_burst_left == 0 && $urandom_range(0, 7) == 0) begin
            nand_burst_left = ($urandom_range(0, 15) == 0) ? 4 : 1;
          end
          want = nand_burst_left > 0;
          if (want && rst_n) begin
            nand_burst_left--;
          end
        end else begin
          want = mode == 1 ? 1'b1 : ($urandom_range(0, 99) < 60);
        end
        valid[p] <= want && !in_reset_window;
        req[p] <= new_request(p);
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    passes = 0;
    fails = 0;
    mode = 0;
    nand_burst_left = 0;
    in_reset_window = 1'b0;
    valid = '0;
    req = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      accepted[p] = 0;
      waited[p] = 0;
      max_wait[p] = 0;
    end
    for (int b = 0; b < BUFS_PER_CH; b++) begin
      for (int a = 0; a < BUF_WORDS; a++) begin
        ref_known[b][a] = 1'b0;
      end
    end
    void'($urandom(32'h5eed_0001));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // mixed random traffic
    repeat (RUN_CYCLES / 2) @(posedge clk);

    // reset in mid traffic, then an access at once
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RUN_CYCLES / 2) @(posedge clk);

    // three shared ports on one buffer
    mode = 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      accepted[p] = 0;
    end
    repeat (3000) @(posedge clk);
    in_reset_window = 1'b1;
    repeat (8) @(posedge clk);

    // exact round robin over the clocks the nand side leaves
    for (int p = 1; p < NUM_PORTS; p++) begin
      int share;
      share = accepted[p] * 3;
      if (share + 6 < 3000 - accepted[0] || share > 3000 - accepted[0] + 6) begin
        fail($sformatf("port %0d got %0d of %0d shared clocks", p, accepted[p], 3000 - accepted[0]));
      end else begin
        passes++;
      end
      if (max_wait[p] > SHARED_WAIT_LIMIT) begin
        fail($sformatf("port %0d waited %0d clocks", p, max_wait[p]));
      end else begin
        passes++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d max wait %0d", p, max_wait[p]);
    end

    if (fails == 0) begin
      $display("PASS pnf_pbuf");
    end else begin
      $display("FAIL pnf_pbuf");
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
