`timescale 1ns / 1ps

module tb_pnf_ram;

  // shapes of the rams in both builds that hold more than 4,096 bits, and the soft tables of
  // 128 x 32 bits, which the configuration bank's layout takes as macros too
  localparam int NUM_1R1W = 7;
  localparam int DEPTHS_1R1W [NUM_1R1W] = '{256, 256, 72, 256, 256, 256, 128};
  localparam int WIDTHS_1R1W [NUM_1R1W] = '{512, 32, 262, 68, 61, 21, 32};
  localparam int NUM_1P = 4;
  localparam int DEPTHS_1P [NUM_1P] = '{576, 256, 128, 256};
  localparam int WIDTHS_1P [NUM_1P] = '{256, 256, 256, 32};
  localparam int CYCLES = 40000;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = !clk;

  int passed = 0;
  int failed = 0;
  int compared_1r1w [NUM_1R1W];
  int errors_1r1w [NUM_1R1W];
  int compared_1p [NUM_1P];
  int errors_1p [NUM_1P];

  task automatic check(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endtask

  // one read and one write port: the array and the macro tiling see the same traffic
  for (genvar s = 0; s < NUM_1R1W; s++) begin : g_1r1w
    localparam int DEPTH = DEPTHS_1R1W[s];
    localparam int WIDTH = WIDTHS_1R1W[s];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [WIDTH-1:0]  wdata;
    logic              re;
    logic [ADDR_W-1:0] raddr;
    logic [WIDTH-1:0]  array_rdata;
    logic [WIDTH-1:0]  macro_rdata;
    bit                written [DEPTH];
    bit                valid = 1'b0;

    pnf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_array (
      .clk      (clk),
      .ram_we   (we),
      .ram_waddr(waddr),
      .ram_wdata(wdata),
      .ram_re   (re),
      .ram_raddr(raddr),
      .ram_rdata(array_rdata)
    );

    pnf_ram_1r1w_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_macro (
      .clk      (clk),
      .ram_we   (we),
      .ram_waddr(waddr),
      .ram_wdata(wdata),
      .ram_re   (re),
      .ram_raddr(raddr),
      .ram_rdata(macro_rdata)
    );

    initial begin
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
    end

    always @(posedge clk) begin
      // the word read in the last clock, held until the next read
      if (valid) begin
        compared_1r1w[s]++;
        if (array_rdata !== macro_rdata) begin
          errors_1r1w[s]++;
          if (errors_1r1w[s] < 4) begin
            $display("  1r1w %0dx%0d: read %0h, macro %0h", DEPTH, WIDTH, array_rdata, macro_rdata);
          end
        end
      end
      if (re) valid = written[raddr];
      if (we) written[waddr] = 1'b1;

      we <= ($urandom_range(0, 2) != 0);
      re <= ($urandom_range(0, 2) != 0);
      waddr <= ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata <= {WIDTH{1'b0}} | {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                $urandom, $urandom, $urandom, $urandom};
      if ($urandom_range(0, 7) == 0) begin
        // read the word written in the same clock, which must return the old word
        raddr <= waddr;
      end else begin
        raddr <= ADDR_W'($urandom_range(0, DEPTH - 1));
      end
    end
  end

  // one port: reads and writes share the address
  for (genvar s = 0; s < NUM_1P; s++) begin : g_1p
    localparam int DEPTH = DEPTHS_1P[s];
    localparam int WIDTH = WIDTHS_1P[s];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0]  wdata;
    logic [WIDTH-1:0]  array_rdata;
    logic [WIDTH-1:0]  macro_rdata;
    bit                written [DEPTH];
    bit                valid = 1'b0;

    pnf_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_array (
      .clk      (clk),
      .ram_en   (en),
      .ram_we   (we),
      .ram_addr (addr),
      .ram_wdata(wdata),
      .ram_rdata(array_rdata)
    );

    pnf_ram_1p_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_macro (
      .clk      (clk),
      .ram_en   (en),
      .ram_we   (we),
      .ram_addr (addr),
      .ram_wdata(wdata),
      .ram_rdata(macro_rdata)
    );

    initial begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
    end

    always @(posedge clk) begin
      if (valid) begin
        compared_1p[s]++;
        if (array_rdata !== macro_rdata) begin
          errors_1p[s]++;
          if (errors_1p[s] < 4) begin
            $display("  1p %0dx%0d: read %0h, macro %0h", DEPTH, WIDTH, array_rdata, macro_rdata);
          end
        end
      end
      if (en && !we) valid = written[addr];
      if (en && we) written[addr] = 1'b1;

      en <= ($urandom_range(0, 3) != 0);
      we <= ($urandom_range(0, 1) != 0);
      addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
  end

  initial begin
    void'($urandom(32'h0000_7A3E));
    for (int s = 0; s < NUM_1R1W; s++) begin
      compared_1r1w[s] = 0;
      errors_1r1w[s] = 0;
    end
    for (int s = 0; s < NUM_1P; s++) begin
      compared_1p[s] = 0;
      errors_1p[s] = 0;
    end
    repeat (CYCLES) @(posedge clk);
    for (int s = 0; s < NUM_1R1W; s++) begin
      check($sformatf("macro_1r1w_%0dx%0d", DEPTHS_1R1W[s], WIDTHS_1R1W[s]),
            errors_1r1w[s] == 0 && compared_1r1w[s] > CYCLES / 2,
            $sformatf("%0d of %0d words differ", errors_1r1w[s], compared_1r1w[s]));
    end
    for (int s = 0; s < NUM_1P; s++) begin
      check($sformatf("macro_1p_%0dx%0d", DEPTHS_1P[s], WIDTHS_1P[s]),
            errors_1p[s] == 0 && compared_1p[s] > CYCLES / 2,
            $sformatf("%0d of %0d words differ", errors_1p[s], compared_1p[s]));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS pnf_ram");
    $finish;
  end

endmodule
