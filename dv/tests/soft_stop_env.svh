  // reads stopped in a retry or soft step, both builds

  localparam int unsigned SSI_RETRY_LEN = 2;
  localparam int unsigned SSI_SOFT_LEN = 3;
  localparam int unsigned SSI_HARD_LIMIT = 10;
  localparam int unsigned SSI_READ_TIMEOUT = 30_000;
  localparam bit [15:0] SSI_FAILING = 16'h0081;

  // hard magnitude 4, hard limit 10, soft limit 40 and SOFT_LEN 3
  localparam logic [31:0] SSI_LDPC_CFG = 32'h0328_0A04;

  typedef struct {
    bit          by_reset;
    bit          in_soft;
    int unsigned step;
  } ssi_case_t;

  // the soft step 1 and 2 cases, then a die reset in retry step 2 and a timeout in soft step 0
  static function void ssi_cases(output ssi_case_t cases[$]);
    cases.delete();
    cases.push_back(ssi_case_t'{by_reset: 1'b1, in_soft: 1'b1, step: 1});
    cases.push_back(ssi_case_t'{by_reset: 1'b1, in_soft: 1'b1, step: 2});
    cases.push_back(ssi_case_t'{by_reset: 1'b0, in_soft: 1'b1, step: 1});
    cases.push_back(ssi_case_t'{by_reset: 1'b0, in_soft: 1'b1, step: 2});
    cases.push_back(ssi_case_t'{by_reset: 1'b1, in_soft: 1'b0, step: 2});
    cases.push_back(ssi_case_t'{by_reset: 1'b0, in_soft: 1'b1, step: 0});
  endfunction

  static function string ssi_name(ssi_case_t c, int unsigned ch);
    string stop = "busy timeout";
    string loop = "retry";
    if (c.by_reset) stop = "RESET_LUN";
    if (c.in_soft) loop = "soft";
    return $sformatf("%s in %s step %0d (ch %0d)", stop, loop, c.step, ch);
  endfunction

  // Largest iteration count of a read's last complete decode pass, from the decoder jobs of its
  // channel since first, 0 without one. A pass is complete when every slot it decodes has a result,
  // all 16 in the first pass and the failing slots in a retry step. Combine and soft jobs are no pass.
  static function int last_complete_pass(int unsigned ch, int unsigned first, bit [15:0] failing, output string passes);
    pnf_ldpc_job_pkg::pnf_ldpc_job_record jobs[$];
    bit [15:0] slots = '0;
    int largest = 0;
    int pass_largest = 0;
    passes = "";
    foreach (pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i]) begin
      pnf_ldpc_job_pkg::pnf_ldpc_job_record record = pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i];
      if (record.number >= first && record.job.ch == ch && record.job.kind inside {LDPC_FIRST, LDPC_RETRY}) begin
        jobs.push_back(record);
      end
    end
    jobs.sort() with (item.number);
    foreach (jobs[i]) begin
      if (i == 0 || jobs[i].job.kind != jobs[i-1].job.kind || jobs[i].job.slot <= jobs[i-1].job.slot) begin
        slots = '0;
        pass_largest = 0;
      end
      slots[jobs[i].job.slot] = 1'b1;
      if (int'(jobs[i].result.iterations) > pass_largest) pass_largest = jobs[i].result.iterations;
      if (i + 1 == jobs.size() || jobs[i+1].job.kind != jobs[i].job.kind || jobs[i+1].job.slot <= jobs[i].job.slot) begin
        bit complete = (jobs[i].job.kind == LDPC_FIRST) ? &slots : (slots & failing) == failing;
        passes = {passes, $sformatf(" %s %04h/%0d", jobs[i].job.kind.name(), slots, pass_largest)};
        if (complete) largest = pass_largest;
        else passes = {passes, " (incomplete)"};
      end
    end
    return largest;
  endfunction

  // The completion of a stopped read: its status, the retry steps before a soft loop or the step it
  // was stopped in, no soft flag, and in bits 13:8 the iteration count of the last complete decode pass.
  static function void ssi_check(ssi_case_t c, int unsigned ch, int unsigned first, pnf_cqe_t cqe, string what);
    pnf_status_e status = c.by_reset ? ST_ABORTED_BY_RESET : ST_TIMEOUT;
    string stop = "timeout";
    string loop = "retry";
    string passes;
    int iterations;
    iterations = last_complete_pass(ch, first, SSI_FAILING, passes);
    note($sformatf("%s: status %s, retry_steps %0d, info %08h, decode passes:%s", what, status_name(cqe.status),
                   cqe.retry_steps, cqe.info, passes));
    check(iterations == SSI_HARD_LIMIT, $sformatf("%s: the last complete pass of the jobs has %0d iterations, the case was built for %0d",
                                                  what, iterations, SSI_HARD_LIMIT));
    check(cqe.status == status, $sformatf("%s: read ended %s, expected %s", what, status_name(cqe.status),
                                          status_name(status)));
    if (c.in_soft) begin
      check(cqe.retry_steps == SSI_RETRY_LEN, $sformatf("%s: retry_steps %0d, expected the %0d steps before the loop",
                                                        what, cqe.retry_steps, SSI_RETRY_LEN));
    end else begin
      check(cqe.retry_steps == c.step, $sformatf("%s: retry_steps %0d, expected %0d for the step it was stopped in",
                                                 what, cqe.retry_steps, c.step));
    end
    check(cqe.info[3:0] == ECC_LDPC && cqe.info[7:4] == 0 && cqe.info[15:14] == 0 && cqe.info[31:17] == 0,
          $sformatf("%s: info %08h, expected t_level %0d in bits 3:0 and zero outside bits 16 and 13:8", what,
                    cqe.info, ECC_LDPC));
    check(cqe.info[SOFT_INFO_BIT] == 1'b0, $sformatf("%s: info %08h carries the soft flag", what, cqe.info));
    check(cqe.info[13:8] == iterations, $sformatf("%s: info %08h gives %0d iterations in bits 13:8, expected %0d from the last complete decode pass",
                                                  what, cqe.info, cqe.info[13:8], iterations));
    if (c.by_reset) stop = "reset";
    if (c.in_soft) loop = "soft";
    hit($sformatf("soft_stop_%s_%s_%0d", stop, loop, c.step));
  endfunction
