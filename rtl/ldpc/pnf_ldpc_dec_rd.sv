module pnf_ldpc_dec_rd
  import pnf_pkg::*;
  import pnf_ldpc_dec_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic              ctl_rd_start,
  input  logic [CH_W-1:0]   ctl_rd_ch,
  input  logic              ctl_rd_buf,
  input  logic [SLOT_W-1:0] ctl_rd_slot,

  output logic                 rd_port_valid,
  input  logic                 port_rd_ready,
  output logic [CH_W-1:0]      rd_port_ch,
  output pnf_pbuf_req_t        rd_port_req,
  input  logic                 pbuf_rd_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_rd_rdata,

  output logic                      rd_llr_valid,
  output logic [LDPC_LOAD_BITS-1:0] rd_llr_bits
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned PART_W = 2;
  localparam int unsigned PARTS = WORD_BITS / LDPC_LOAD_BITS;

  logic                  active_q;
  logic [CH_W-1:0]       ch_q;
  logic                  buf_q;
  logic [BUF_ADDR_W-1:0] addr_q;
  logic [WORD_W-1:0]     issued_q;
  logic [PTR_W:0]        credit_q;
  logic                  issue;

  logic [DEPTH-1:0][WORD_BITS-1:0] data_q;
  logic [PTR_W-1:0]                wr_ptr_q;
  logic [PTR_W-1:0]                rd_ptr_q;
  logic [PTR_W:0]                  count_q;
  logic [PART_W-1:0]               part_q;
  logic                            part_go;
  logic                            word_done;
  logic [WORD_BITS-1:0]            head;

  // word reads within the queue's credit
  assign rd_port_valid = active_q && (credit_q < (PTR_W + 1)'(DEPTH));
  assign rd_port_ch = ch_q;
  assign rd_port_req = '{we: 1'b0, buf_id: buf_q, addr: addr_q, wdata: '0};
  assign issue = rd_port_valid && port_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      ch_q <= '0;
      buf_q <= 1'b0;
      addr_q <= '0;
      issued_q <= '0;
    end else if (ctl_rd_start) begin
      active_q <= 1'b1;
      ch_q <= ctl_rd_ch;
      buf_q <= ctl_rd_buf;
      addr_q <= BUF_ADDR_W'(ctl_rd_slot) * BUF_ADDR_W'(WORDS_PER_SLOT);
      issued_q <= '0;
    end else if (issue) begin
      addr_q <= addr_q + 1'b1;
      issued_q <= issued_q + 1'b1;
      if (issued_q == WORD_W'(WORDS_PER_SLOT - 1)) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (issue || word_done) begin
      credit_q <= credit_q + (PTR_W + 1)'(issue) - (PTR_W + 1)'(word_done);
    end
  end

  // word queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      part_q <= '0;
    end else begin
      if (pbuf_rd_rvalid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (word_done) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (part_go) begin
        part_q <= part_q + 1'b1;
      end
      count_q <= count_q + (PTR_W + 1)'(pbuf_rd_rvalid) - (PTR_W + 1)'(word_done);
    end
  end

  always_ff @(posedge clk) begin
    if (pbuf_rd_rvalid) begin
      data_q[wr_ptr_q] <= pbuf_rd_rdata;
    end
  end

  // 64 bits a clock in codeword order, each byte most significant bit first
  assign part_go = (count_q != '0);
  assign word_done = part_go && (part_q == PART_W'(PARTS - 1));
  assign head = data_q[rd_ptr_q];

  always_comb begin
    for (int m = 0; m < int'(LDPC_LOAD_BITS); m++) begin
      rd_llr_bits[m] = head[int'(part_q)*LDPC_LOAD_BITS+(m/8)*8+7-(m%8)];
    end
  end

  assign rd_llr_valid = part_go;

endmodule
