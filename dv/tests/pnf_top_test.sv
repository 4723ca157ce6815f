module pnf_top_test;

  import pnf_pkg::*;
  import pnf_host_mem_pkg::*;
  import pnf_ref_pkg::*;
  import pnf_nand_model_pkg::*;
  import pnf_top_regs_pkg::*;

  // The tests are static methods of a class because Verilator inlines a module's tasks at every
  // call, which made the test program hundreds of megabytes of C++. Class methods are compiled
  // once.
  class pnf_top_suite;

`include "pnf_top_env.svh"
`define PNF_TB tb_top
`include "ldpc_env.svh"
`include "test_smoke.svh"
`include "test_main_path.svh"
`include "test_random.svh"
`include "test_reset.svh"
`include "test_throughput.svh"
`include "test_review.svh"
`include "test_invalid_pointers.svh"
`include "test_suspend.svh"
`include "test_fair_pick.svh"
`include "test_commit.svh"
`include "test_commit_cost.svh"
`include "recovery_env.svh"
`include "test_recovery.svh"
`include "test_ecc_levels.svh"
`include "test_die_reset.svh"
`include "test_abort.svh"
`include "test_status.svh"
`include "test_pairs.svh"
`include "test_pair_faults.svh"
`include "test_throughput_latency.svh"
`include "test_commit_cost_programs.svh"
`include "test_all_features.svh"
`include "test_owed_restore.svh"
`include "test_restore_intake.svh"
`include "test_closure_picks.svh"
`include "test_closure_epochs.svh"
`include "test_suspend_retry_mate.svh"
`include "test_suspend_chain.svh"
`include "test_ecc_miscorrect.svh"
`include "test_suspend_sweep.svh"
`include "test_timeout_poll.svh"
`include "test_bypass_limit.svh"
`include "test_timeout_retry.svh"
`include "test_outstanding_bursts.svh"
`include "test_tag_exhaust.svh"
`include "test_ce_enable.svh"
`include "test_lun_failed.svh"
`include "test_erase_block_read.svh"
`include "test_trr_twb.svh"
`include "test_port_timing.svh"
`include "test_ldpc_main_path.svh"
`include "test_ldpc_mixed.svh"
`include "test_ldpc_wrong_code.svh"
`include "test_ldpc_retry.svh"
`include "test_ldpc_throughput.svh"
`include "test_ldpc_erased_load.svh"
`include "soft_patterns.svh"
`include "soft_env.svh"
`include "soft_stop_env.svh"
`include "test_soft_recover.svh"
`include "test_soft_partial.svh"
`include "test_soft_commit.svh"
`include "test_soft_reset_step.svh"
`include "test_soft_timeout_step.svh"
`include "test_soft_stop_info.svh"
`include "test_soft_three_channels.svh"
`include "test_soft_len.svh"
`include "test_soft_pair.svh"
`include "test_soft_offline.svh"
`include "test_soft_ld1.svh"
`include "test_soft_ld2.svh"
`include "test_soft_ld3.svh"
`include "test_soft_store_queue.svh"
`include "test_soft_latency.svh"

    static function void watchdog_expired();
      activity_summary();
      model_checks();
      $display("TEST %s FAIL (watchdog, %0d outstanding)", test_name, outstanding);
      $finish;
    endfunction

    static task run();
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
        "invalid_pointers": test_invalid_pointers();
        "suspend": test_suspend();
        "suspend_latency": test_suspend_latency();
        "fair_pick": test_fair_pick();
        "commit": test_commit();
        "commit_tables": test_commit_tables();
        "commit_cost": test_commit_cost();
        "commit_cost_long": test_commit_cost(16);
        "recovery": test_recovery();
        "ecc_levels": test_ecc_levels();
        "die_reset": test_die_reset();
        "abort": test_abort();
        "status": test_status();
        "pairs": test_pairs();
        "pairs_throughput": test_pairs_throughput();
        "pair_faults": test_pair_faults();
        "throughput_latency": test_throughput_latency();
        "commit_cost_programs": test_commit_cost_programs();
        "all_features": test_all_features();
        "owed_restore": test_owed_restore();
        "restore_intake": test_restore_intake();
        "closure_picks": test_closure_picks();
        "closure_epochs": test_closure_epochs();
        "suspend_retry_mate": test_suspend_retry_mate();
        "suspend_chain": test_suspend_chain();
        "ecc_miscorrect": test_ecc_miscorrect();
        "suspend_sweep": test_suspend_sweep();
        "timeout_poll": test_timeout_poll();
        "bypass_limit": test_bypass_limit();
        "timeout_retry": test_timeout_retry();
        "outstanding_bursts": test_outstanding_bursts();
        "tag_exhaust": test_tag_exhaust();
        "ce_enable": test_ce_enable();
        "lun_failed": test_lun_failed();
        "erase_block_read": test_erase_block_read();
        "trr_twb": test_trr_twb();
        "port_timing": test_port_timing();
        "ldpc_main_path": test_ldpc_main_path();
        "ldpc_mixed": test_ldpc_mixed();
        "ldpc_wrong_code": test_ldpc_wrong_code();
        "ldpc_retry": test_ldpc_retry();
        "ldpc_throughput": test_ldpc_throughput();
        "ldpc_erased_load": test_ldpc_erased_load();
        "soft_recover": test_soft_recover();
        "soft_partial": test_soft_partial();
        "soft_commit": test_soft_commit();
        "soft_reset_step": test_soft_reset_step();
        "soft_timeout_step": test_soft_timeout_step();
        "soft_stop_info": test_soft_stop_info();
        "soft_three_channels": test_soft_three_channels();
        "soft_len": test_soft_len();
        "soft_pair": test_soft_pair();
        "soft_offline": test_soft_offline();
        "soft_ld1": test_soft_ld1();
        "soft_ld2": test_soft_ld2();
        "soft_ld3": test_soft_ld3();
        "soft_store_queue": test_soft_store_queue();
        "soft_latency": test_soft_latency();
        default: begin
          fail($sformatf("no test named %s", test_name));
        end
      endcase
      finish_test();
    endtask

  endclass

  function automatic void watchdog_expired();
    pnf_top_suite::watchdog_expired();
  endfunction

  initial pnf_top_suite::run();

endmodule
