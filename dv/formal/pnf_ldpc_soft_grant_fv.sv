module pnf_ldpc_soft_grant_fv #(
  parameter int unsigned FV_CTX = 4,
  parameter int unsigned HOLD_BOUND = 4,
  localparam int unsigned WAIT_BOUND = FV_CTX * (HOLD_BOUND + 1),
  localparam int unsigned AGE_W = 4,
  localparam int unsigned WAIT_W = 6
) (
  input logic clk,
  input logic rst_n,

  input logic [FV_CTX-1:0] req,
  input logic              owner_release
);

  // one reset clock, then free running
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  logic [FV_CTX-1:0] grant;

  pnf_ldpc_soft_grant #(
    .NUM_CTX(FV_CTX)
  ) u_grant (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (req),
    .owner_release(owner_release),
    .grant        (grant)
  );

  // history of the requests and the grant
  logic [FV_CTX-1:0]             req_q;
  logic [FV_CTX-1:0]             grant_q;
  logic                          release_q;
  logic [FV_CTX-1:0]             served_q;
  logic [AGE_W-1:0]              owner_age_q;
  logic [FV_CTX-1:0][WAIT_W-1:0] wait_q;
  logic [FV_CTX-1:0]             grant_rise;
  logic [FV_CTX-1:0]             req_rise;

  assign grant_rise = grant & ~grant_q;
  assign req_rise = req & ~req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      grant_q <= '0;
      release_q <= 1'b0;
      served_q <= '0;
      owner_age_q <= '0;
      wait_q <= '0;
    end else begin
      req_q <= req;
      grant_q <= grant;
      release_q <= owner_release;
      served_q <= (served_q | grant_rise) & ~req_rise;
      if ((grant == '0) || owner_release) begin
        owner_age_q <= '0;
      end else begin
        owner_age_q <= owner_age_q + 1'b1;
      end
      for (int i = 0; i < int'(FV_CTX); i++) begin
        // clocks since the request rose, while it stays high and ungranted
        if (!req[i] || req_rise[i] || grant[i] || served_q[i]) begin
          wait_q[i] <= '0;
        end else if (wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // the owner releases within HOLD_BOUND clocks
  always_comb begin
    if (rst_n) begin
      assume (owner_age_q < AGE_W'(HOLD_BOUND));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      // one owner at a time
      assert ((grant & (grant - 1'b1)) == '0);
      for (int i = 0; i < int'(FV_CTX); i++) begin
        // a grant only to a request that was high in the clock before and not yet served
        assert (!grant_rise[i] || (req_q[i] && !served_q[i]));
        // held until released
        assert (!(grant_q[i] && !grant[i]) || release_q);
        // every request that stays high is granted within the bound
        assert (wait_q[i] <= WAIT_W'(WAIT_BOUND));
      end
      cover (grant_rise[0] && !req[0]);
      cover ((req_q == '1) && (grant == '0) && release_q);
      cover (grant_rise[FV_CTX-1] && (wait_q[FV_CTX-1] == WAIT_W'(3 * HOLD_BOUND)));
    end
  end

endmodule
