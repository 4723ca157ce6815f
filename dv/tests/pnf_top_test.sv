module pnf_top_test;

`include "pnf_top_env.svh"
`include "test_smoke.svh"
`include "test_main_path.svh"
`include "test_random.svh"
`include "test_reset.svh"
`include "test_throughput.svh"
`include "test_review.svh"
`include "test_suspend.svh"
`include "test_invalid_pointers.svh"

  function automatic void watchdog_expired();
    activity_summary();
    model_checks();
    $display("TEST %s FAIL (watchdog, %0d outstanding)", test_name, outstanding);
    $finish;
  endfunction

  initial begin
    failures = 0;
    checks = 0;
    next_cid = 1;
    submitted = 0;
    completed = 0;
    poller_enable = 1'b0;
    // a falling edge at time zero so that the asynchronous resets act at once
    tb_top.rst_n = 1'b1;
    #1;
    tb_top.rst_n = 1'b0;
    fresh_state();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    wait (tb_top.models_ready);
    case (test_name)
      "smoke": test_smoke();
      "main_path": test_main_path();
      "random": test_random();
      "reset": test_reset();
      "throughput": test_throughput();
      "review": test_review();
      "suspend": test_suspend();
      "suspend_latency": test_suspend_latency();
      "invalid_pointers": test_invalid_pointers();
      default: begin
        fail($sformatf("no test named %s", test_name));
      end
    endcase
    finish_test();
  end

endmodule
