module pnf_axil_master #(
  parameter int unsigned ADDR_W = 20,
  parameter int unsigned TIMEOUT = 200_000
) (
  input  logic              clk,
  input  logic              rst_n,

  output logic              awvalid,
  input  logic              awready,
  output logic [ADDR_W-1:0] awaddr,
  output logic [2:0]        awprot,
  output logic              wvalid,
  input  logic              wready,
  output logic [31:0]       wdata,
  output logic [3:0]        wstrb,
  input  logic              bvalid,
  output logic              bready,
  input  logic [1:0]        bresp,
  output logic              arvalid,
  input  logic              arready,
  output logic [ADDR_W-1:0] araddr,
  output logic [2:0]        arprot,
  input  logic              rvalid,
  output logic              rready,
  input  logic [31:0]       rdata,
  input  logic [1:0]        rresp
);

  // random delays between the address, data and response phases
  int unsigned skew_max = 0;
  int unsigned errors = 0;
  bit busy = 1'b0;

  initial begin
    awvalid = 1'b0;
    awaddr = '0;
    awprot = 3'b000;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    arprot = 3'b000;
    rready = 1'b0;
  end

  task automatic claim();
    while (busy) @(posedge clk);
    busy = 1'b1;
  endtask

  task automatic skew();
    repeat ($urandom_range(skew_max)) @(posedge clk);
  endtask

  // start the address phase without waiting for a clock edge
  task automatic write_now(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    int unsigned waited = 0;
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    claim();
    awvalid <= 1'b1;
    awaddr <= addr;
    wvalid <= (skew_max == 0);
    wdata <= data;
    wstrb <= strb;
    bready <= (skew_max == 0);
    do begin
      @(posedge clk);
      if (awvalid && awready) address_done = 1'b1;
      if (wvalid && wready) data_done = 1'b1;
      if (address_done) awvalid <= 1'b0;
      if (data_done) wvalid <= 1'b0;
      else if (!wvalid && $urandom_range(skew_max) == 0) wvalid <= 1'b1;
      if (++waited == TIMEOUT) begin
        $display("ERROR: axi-lite write to %h got no address or data handshake", addr);
        errors++;
        break;
      end
    end while (!(address_done && data_done));
    if (!bready) begin
      skew();
      bready <= 1'b1;
    end
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited == TIMEOUT) begin
        $display("ERROR: axi-lite write to %h got no response", addr);
        errors++;
        break;
      end
    end while (!(bvalid && bready));
    resp = bresp;
    bready <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic read_now(input logic [ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned waited = 0;
    claim();
    arvalid <= 1'b1;
    araddr <= addr;
    rready <= (skew_max == 0);
    do begin
      @(posedge clk);
      if (++waited == TIMEOUT) begin
        $display("ERROR: axi-lite read of %h got no address handshake", addr);
        errors++;
        break;
      end
    end while (!(arvalid && arready));
    arvalid <= 1'b0;
    if (!rready) begin
      skew();
      rready <= 1'b1;
    end
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited == TIMEOUT) begin
        $display("ERROR: axi-lite read of %h got no data", addr);
        errors++;
        break;
      end
    end while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, output logic [1:0] resp);
    @(posedge clk);
    write_now(addr, data, 4'hf, resp);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    @(posedge clk);
    read_now(addr, data, resp);
  endtask

endmodule
