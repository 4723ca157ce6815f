module pnf_sched_lun_cover (
  input logic clk,
  input logic rst_n,

  input logic erase_parked,
  input logic program_parked,
  input logic limit_reached
);

  logic erase_parked_q;
  logic program_parked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_parked_q <= 1'b0;
      program_parked_q <= 1'b0;
    end else begin
      erase_parked_q <= erase_parked;
      program_parked_q <= program_parked;
    end
  end

  cover_suspend_erase: cover property (@(posedge clk) erase_parked && !erase_parked_q);
  cover_suspend_program: cover property (@(posedge clk) program_parked && !program_parked_q);
  cover_suspend_limit_reached: cover property (@(posedge clk) limit_reached);

endmodule

bind pnf_sched_lun pnf_sched_lun_cover u_cover (
  .clk           (clk),
  .rst_n         (rst_n),
  .erase_parked  (lun_q.park_valid && (lun_q.park_state == PARK_PARKED) && (lun_q.park_class == CLS_ERASE)),
  .program_parked(lun_q.park_valid && (lun_q.park_state == PARK_PARKED)
                  && (lun_q.park_class == CLS_PROGRAM)),
  .limit_reached (op_running && read_work && (cfg_limits.suspend_limit != '0)
                  && (lun_q.suspend_count >= cfg_limits.suspend_limit))
);
