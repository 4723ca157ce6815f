  // ldpc

  localparam logic [19:0] BANK_LDPC_CFG = 20'h074;
  localparam int unsigned LDPC_DESIGN_ERRORS = 36;

  static int ldpc_records;
  static bit ldpc_test;

  // reads expected to go through a soft loop to its decode pass, by cid
  static bit soft_flag [int unsigned];

  // an ldpc test stops at once in a build without the ldpc pool, since none of its checks can run
  static task ldpc_require();
    ldpc_test = 1'b1;
    if (!ref_model.ldpc || !pnf_ldpc_job_pkg::pnf_ldpc_jobs::bound) begin
      fail("the build has no LDPC decoder pool (PNF_LDPC undefined or the job monitor not bound)");
      finish_test();
    end
  endtask

  static function string ldpc_prefix();
    string prefix;
    string folder;
    if ($value$plusargs("LDPC_DUMP=%s", prefix)) return prefix;
    if (!$value$plusargs("OUTDIR=%s", folder)) folder = ".";
    return {folder, "/", test_name};
  endfunction

  // hard magnitude and iteration limits of a bank view
  static task ldpc_cfg(int unsigned ch, output int unsigned magnitude, output int unsigned hard_limit,
                          output int unsigned soft_limit, input bit shadow = 1'b0);
    logic [31:0] value;
    reg_read(shadow ? shadow_reg(ch, BANK_LDPC_CFG) : active_reg(ch, BANK_LDPC_CFG), value);
    magnitude = value[2:0];
    hard_limit = value[13:8];
    soft_limit = value[21:16];
  endtask

  static task check_ldpc_cfg(int unsigned ch, int unsigned magnitude, int unsigned hard_limit);
    int unsigned got_magnitude;
    int unsigned got_hard;
    int unsigned got_soft;
    ldpc_cfg(ch, got_magnitude, got_hard, got_soft);
    check(got_magnitude == magnitude && got_hard == hard_limit,
          $sformatf("ch %0d active LDPC_CFG: magnitude %0d and hard limit %0d, expected %0d and %0d", ch, got_magnitude,
                    got_hard, magnitude, hard_limit));
  endtask

  // info of a decoded read: t_level, and the largest ldpc iteration count of its last pass
  static function void check_read_info(pnf_expect expect_entry, pnf_cqe_t cqe, string where);
    int unsigned iterations = cqe.info[13:8];
    bit soft_expected = soft_flag.exists(cqe.cid) && soft_flag[cqe.cid];
    if (!(cqe.status inside {ST_SUCCESS, ST_UNCORRECTABLE})) return;
    if (expect_entry.ldpc_first_job >= 0) begin
      expect_entry.ldpc_iterations = pnf_ldpc_job_pkg::pnf_ldpc_jobs::last_pass_iterations(expect_entry.desc.ch,
                                                                                          expect_entry.ldpc_first_job);
    end
    soft_flag.delete(cqe.cid);
    checks++;
    if (cqe.info[3:0] != expect_entry.desc.t_level || cqe.info[7:4] != 0 || cqe.info[15:14] != 0 ||
        cqe.info[31:17] != 0 || cqe.info[16] != soft_expected) begin
      fail($sformatf("%s: info %08h, expected t_level %0d in bits 3:0, soft flag %0d in bit 16 and zero outside bits 13:8",
                     where, cqe.info, expect_entry.desc.t_level, soft_expected));
    end
    if (!is_ldpc(expect_entry.desc.t_level)) begin
      if (iterations != 0) fail($sformatf("%s: info %08h gives %0d ldpc iterations for a BCH read", where, cqe.info,
                                          iterations));
    end else if (expect_entry.ldpc_iterations >= 0) begin
      if (iterations != expect_entry.ldpc_iterations) begin
        fail($sformatf("%s: info %08h gives %0d ldpc iterations, expected %0d", where, cqe.info, iterations,
                       expect_entry.ldpc_iterations));
      end
    end else if (iterations == 0) begin
      fail($sformatf("%s: info %08h gives no ldpc iteration for an LDPC read", where, cqe.info));
    end
  endfunction

  // The array slots of an ldpc page, descrambled, go to <prefix>.ldpc_programs, where the test script
  // checks each against the bit-exact model's encoder.
  static function void ldpc_record_program(pnf_desc_t desc);
    page_t raw;
    bit [23:0] row = row_of(desc.lun, desc.block, desc.page);
    string path = {ldpc_prefix(), ".ldpc_programs"};
    int fd = $fopen(path, (ldpc_records == 0) ? "w" : "a");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    raw = `PNF_TB.targets[desc.ch][desc.ce].read_page(desc.lun, row);
    for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
      bit [31:0] state = {row ^ 24'h9E_3779, 4'(k), 4'b0001};
      string line = $sformatf("P %0d %0d %0d %0d %0d %0d %0d ", ldpc_records, desc.ch, desc.ce, desc.lun, desc.block,
                              desc.page, k);
      for (int j = 0; j < SLOT_BYTES / 4; j++) begin
        bit [31:0] word = raw[k * (SLOT_BYTES / 4) + j];
        for (int i = 0; i < 32; i++) state = (state >> 1) ^ (state[0] ? 32'hE000_0200 : 32'h0);
        if (desc.flags[FLAG_SCRAMBLE]) word ^= state;
        for (int lane = 0; lane < 4; lane++) line = {line, $sformatf("%02h", word[8*lane+:8])};
      end
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
    ldpc_records++;
  endfunction

  // exactly count random bit errors in every slot of every read of a page, over the whole slot
  static function void inject_random_errors(pnf_desc_t desc, int unsigned count, bit [31:0] seed);
    pnf_nand_error_spec spec = new(0);
    pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    spec.random_count = count;
    spec.random_span_bytes = SLOT_BYTES;
    spec.random_state = (seed == 0) ? 32'h1 : seed;
    foreach (fault.bit_errors[k]) fault.bit_errors[k] = count;
    fault.uncertain = (count == 0) ? 16'h0000 : 16'hFFFF;
    fault.retry_model = 1'b0;
    fault.has_errors = count != 0;
    `PNF_TB.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction

  // a read that runs alone on its channel expects the iteration count of its own last pass
  static function void ldpc_alone(pnf_expect e);
    e.ldpc_first_job = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
  endfunction

  static function void ldpc_summary();
    if (!pnf_ldpc_job_pkg::pnf_ldpc_jobs::bound) return;
    note($sformatf("LDPC job monitor: %0d jobs taken, %0d ended, %0d monitor errors, %0d programmed pages recorded",
                   pnf_ldpc_job_pkg::pnf_ldpc_jobs::taken, pnf_ldpc_job_pkg::pnf_ldpc_jobs::done.size(),
                   pnf_ldpc_job_pkg::pnf_ldpc_jobs::errors, ldpc_records));
    check(pnf_ldpc_job_pkg::pnf_ldpc_jobs::errors == 0, "the LDPC job monitor saw no port traffic outside a job");
    if (ldpc_test) begin
      check(pnf_ldpc_job_pkg::pnf_ldpc_jobs::done.size() != 0, "an LDPC test saw LDPC decoder jobs");
    end
  endfunction

  // fixed error counts per slot on every read of a page, in the nand model and the reference model
  static function void ldpc_inject_counts(pnf_desc_t desc, int unsigned counts[SLOTS_PER_PAGE]);
    pnf_nand_error_spec spec = new(0);
    pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    foreach (counts[k]) begin
      spec.base[k] = counts[k];
      fault.bit_errors[k] = counts[k];
    end
    spec.floor_errors = 4096;
    fault.retry_model = 1'b0;
    fault.uncertain = '0;
    fault.has_errors = 1'b1;
    `PNF_TB.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction
