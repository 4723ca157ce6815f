module pnf_ldpc_soft_grant #(
  parameter int unsigned NUM_CTX = 16
) (
  input logic clk,
  input logic rst_n,

  input  logic [NUM_CTX-1:0] req,
  input  logic               owner_release,
  output logic [NUM_CTX-1:0] grant
);

  logic [NUM_CTX-1:0]              req_q;
  logic [NUM_CTX-1:0]              pending_q;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] older_q;
  logic [NUM_CTX-1:0]              grant_q;

  logic [NUM_CTX-1:0]              live;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] older;
  logic [NUM_CTX-1:0]              oldest;
  logic                            decide;
  logic [NUM_CTX-1:0]              pending_next;

  // a request joins the age order when its bit rises and leaves it at its grant or when the bit
  // falls
  assign live = req & (pending_q | ~req_q);

  // age order, new requests behind every queued one and by index among themselves
  always_comb begin
    for (int i = 0; i < int'(NUM_CTX); i++) begin
      for (int j = 0; j < int'(NUM_CTX); j++) begin
        if (pending_q[i] && pending_q[j]) begin
          older[i][j] = older_q[i][j];
        end else if (pending_q[i] != pending_q[j]) begin
          older[i][j] = pending_q[i];
        end else begin
          older[i][j] = (i < j);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < int'(NUM_CTX); i++) begin
      oldest[i] = live[i];
      for (int j = 0; j < int'(NUM_CTX); j++) begin
        if ((j != i) && live[j] && older[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  assign decide = (grant_q == '0) && (live != '0);
  assign pending_next = decide ? (live & ~oldest) : live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      pending_q <= '0;
      older_q <= '0;
    end else begin
      req_q <= req;
      pending_q <= pending_next;
      older_q <= older;
    end
  end

  // owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else if (decide) begin
      grant_q <= oldest;
    end else if (owner_release) begin
      grant_q <= '0;
    end
  end

  assign grant = grant_q;

endmodule
