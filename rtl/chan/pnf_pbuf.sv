module pnf_pbuf
  import pnf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // nand side, highest priority
  input  logic                 seq_pbuf_valid,
  output logic                 pbuf_seq_ready,
  input  pnf_pbuf_req_t        seq_pbuf_req,
  output logic                 pbuf_seq_rvalid,
  output logic [WORD_BITS-1:0] pbuf_seq_rdata,

  // decoder
  input  logic                 dec_pbuf_valid,
  output logic                 pbuf_dec_ready,
  input  pnf_pbuf_req_t        dec_pbuf_req,
  output logic                 pbuf_dec_rvalid,
  output logic [WORD_BITS-1:0] pbuf_dec_rdata,

  // encoder
  input  logic                 enc_pbuf_valid,
  output logic                 pbuf_enc_ready,
  input  pnf_pbuf_req_t        enc_pbuf_req,
  output logic                 pbuf_enc_rvalid,
  output logic [WORD_BITS-1:0] pbuf_enc_rdata,

  // host side
  input  logic                 dmover_pbuf_valid,
  output logic                 pbuf_dmover_ready,
  input  pnf_pbuf_req_t        dmover_pbuf_req,
  output logic                 pbuf_dmover_rvalid,
  output logic [WORD_BITS-1:0] pbuf_dmover_rdata
);

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned NUM_SHARED = 3;
  localparam logic [PORT_W-1:0] PORT_SEQ = 2'd0;
  localparam logic [PORT_W-1:0] PORT_DEC = 2'd1;
  localparam logic [PORT_W-1:0] PORT_ENC = 2'd2;
  localparam logic [PORT_W-1:0] PORT_DMOVER = 2'd3;

  logic port_open_q;

  logic          [NUM_PORTS-1:0] port_valid;
  pnf_pbuf_req_t [NUM_PORTS-1:0] port_req;
  logic          [NUM_PORTS-1:0] port_ready;
  logic          [NUM_PORTS-1:0] port_fire;

  // last shared port served on each buffer, index 0 to 2 means dec, enc, dmover
  logic [BUFS_PER_CH-1:0][1:0] last_grant_q;

  logic [BUFS_PER_CH-1:0]                 ram_en;
  logic [BUFS_PER_CH-1:0]                 ram_we;
  logic [BUFS_PER_CH-1:0][BUF_ADDR_W-1:0] ram_addr;
  logic [BUFS_PER_CH-1:0][WORD_BITS-1:0]  ram_wdata;
  logic [BUFS_PER_CH-1:0][WORD_BITS-1:0]  ram_rdata;

  logic [BUFS_PER_CH-1:0]              rd_valid_q1;
  logic [BUFS_PER_CH-1:0][PORT_W-1:0]  rd_port_q1;
  logic [BUFS_PER_CH-1:0]              rd_valid_q2;
  logic [BUFS_PER_CH-1:0][PORT_W-1:0]  rd_port_q2;
  logic [BUFS_PER_CH-1:0][WORD_BITS-1:0] rd_data_q2;

  logic [NUM_PORTS-1:0]                rvalid;
  logic [NUM_PORTS-1:0][WORD_BITS-1:0] rdata;

  // ports open one clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  assign port_valid[PORT_SEQ] = seq_pbuf_valid;
  assign port_valid[PORT_DEC] = dec_pbuf_valid;
  assign port_valid[PORT_ENC] = enc_pbuf_valid;
  assign port_valid[PORT_DMOVER] = dmover_pbuf_valid;
  assign port_req[PORT_SEQ] = seq_pbuf_req;
  assign port_req[PORT_DEC] = dec_pbuf_req;
  assign port_req[PORT_ENC] = enc_pbuf_req;
  assign port_req[PORT_DMOVER] = dmover_pbuf_req;

  // readiness per port
  // A shared port is ready when it would win its buffer. The test uses the
  // other ports' valids and its own buffer field but never its own valid, so
  // the ready holds the handshake rule.
  always_comb begin
    port_ready = '0;
    port_ready[PORT_SEQ] = port_open_q;
    for (int p = 0; p < NUM_SHARED; p++) begin
      logic       target;
      logic       blocked;
      logic [1:0] rank_p;
      target = port_req[p+1].buf_id;
      blocked = port_valid[PORT_SEQ] && (port_req[PORT_SEQ].buf_id == target);
      rank_p = rank_of(2'(p), last_grant_q[target]);
      for (int q = 0; q < NUM_SHARED; q++) begin
        if (q != p && port_valid[q+1] && (port_req[q+1].buf_id == target) && (rank_of(
            2'(q), last_grant_q[target]
          ) < rank_p)) begin
          blocked = 1'b1;
        end
      end
      port_ready[p+1] = port_open_q && !blocked;
    end
  end

  assign port_fire = port_valid & port_ready;

  assign pbuf_seq_ready = port_ready[PORT_SEQ];
  assign pbuf_dec_ready = port_ready[PORT_DEC];
  assign pbuf_enc_ready = port_ready[PORT_ENC];
  assign pbuf_dmover_ready = port_ready[PORT_DMOVER];

  // ram request mux
  always_comb begin
    for (int b = 0; b < BUFS_PER_CH; b++) begin
      ram_en[b] = 1'b0;
      ram_we[b] = 1'b0;
      ram_addr[b] = '0;
      ram_wdata[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_fire[p] && (port_req[p].buf_id == 1'(b))) begin
          ram_en[b] = 1'b1;
          ram_we[b] = port_req[p].we;
          ram_addr[b] = port_req[p].addr;
          ram_wdata[b] = port_req[p].wdata;
        end
      end
    end
  end

  // round robin state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q <= '{default: 2'd2};
    end else begin
      for (int b = 0; b < BUFS_PER_CH; b++) begin
        for (int p = 0; p < NUM_SHARED; p++) begin
          if (port_fire[p+1] && (port_req[p+1].buf_id == 1'(b))) begin
            last_grant_q[b] <= 2'(p);
          end
        end
      end
    end
  end

  for (genvar b = 0; b < BUFS_PER_CH; b++) begin : g_buf
    pnf_ram_1p #(
      .DEPTH(BUF_WORDS),
      .WIDTH(WORD_BITS)
    ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en[b]),
      .ram_we   (ram_we[b]),
      .ram_addr (ram_addr[b]),
      .ram_wdata(ram_wdata[b]),
      .ram_rdata(ram_rdata[b])
    );
  end

  // read return, ram stage then output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q1 <= '0;
      rd_port_q1 <= '0;
      rd_valid_q2 <= '0;
      rd_port_q2 <= '0;
    end else begin
      for (int b = 0; b < BUFS_PER_CH; b++) begin
        rd_valid_q1[b] <= 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (port_fire[p] && !port_req[p].we && (port_req[p].buf_id == 1'(b))) begin
            rd_valid_q1[b] <= 1'b1;
            rd_port_q1[b] <= PORT_W'(p);
          end
        end
      end
      rd_valid_q2 <= rd_valid_q1;
      rd_port_q2 <= rd_port_q1;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFS_PER_CH; b++) begin
      if (rd_valid_q1[b]) begin
        rd_data_q2[b] <= ram_rdata[b];
      end
    end
  end

  always_comb begin
    rvalid = '0;
    rdata = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < BUFS_PER_CH; b++) begin
        if (rd_valid_q2[b] && (rd_port_q2[b] == PORT_W'(p))) begin
          rvalid[p] = 1'b1;
          rdata[p] = rd_data_q2[b];
        end
      end
    end
  end

  assign pbuf_seq_rvalid = rvalid[PORT_SEQ];
  assign pbuf_seq_rdata = rdata[PORT_SEQ];
  assign pbuf_dec_rvalid = rvalid[PORT_DEC];
  assign pbuf_dec_rdata = rdata[PORT_DEC];
  assign pbuf_enc_rvalid = rvalid[PORT_ENC];
  assign pbuf_enc_rdata = rdata[PORT_ENC];
  assign pbuf_dmover_rvalid = rvalid[PORT_DMOVER];
  assign pbuf_dmover_rdata = rdata[PORT_DMOVER];

  // position of a shared port in the round robin order after the last grant
  function automatic logic [1:0] rank_of(input logic [1:0] port, input logic [1:0] last);
    logic [1:0] distance;
    distance = (port > last) ? (port - last) : (port + 2'd3 - last);
    return distance;
  endfunction

endmodule
