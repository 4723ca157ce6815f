  initial clk = 1'b0;
  always #5 clk = !clk;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s %s (cycle %0d)", name, detail, cycle);
    end
  endtask
