package pnf_ldpc_job_pkg;

  import pnf_pkg::*;

  // one decoder job as the pool's ports showed it
  class pnf_ldpc_job_record;
    int unsigned             number;
    pnf_ldpc_job_t           job;
    pnf_ldpc_result_t        result;
    longint unsigned         taken_cycle;
    longint unsigned         done_cycle;
    bit [WORD_BITS-1:0]      words [WORDS_PER_SLOT];
    bit [WORDS_PER_SLOT-1:0] word_read;
    int unsigned             reads;
    int unsigned             write_word [$];
    bit [WORD_BITS-1:0]      write_data [$];
    string                   problem;

    // soft decode input, as the store handed it to the decoder
    bit [WORD_BITS-1:0]      soft_words [SOFT_WORDS_PER_SLOT];
    int unsigned             soft_loaded;
    int                      soft_decoder = -1;
  endclass

  class pnf_ldpc_jobs;
    static pnf_ldpc_job_record done [$];
    static int unsigned taken;
    static int unsigned combines;
    static int unsigned soft_decodes;
    static int unsigned errors;
    static bit bound;
    static int fd;
    static bit opened;
    static string path;

    static function void error(string what);
      errors++;
      $display("LDPC job monitor: %s", what);
    endfunction

    // jobs go to <prefix>.ldpc_jobs as they end, so that a test that stops early keeps them
    static function void open();
      string prefix;
      string folder;
      string test;
      opened = 1'b1;
      if (!$value$plusargs("LDPC_DUMP=%s", prefix)) begin
        if (!$value$plusargs("OUTDIR=%s", folder)) folder = ".";
        if (!$value$plusargs("TEST=%s", test)) test = "test";
        prefix = {folder, "/", test};
      end
      path = {prefix, ".ldpc_jobs"};
      fd = $fopen(path, "w");
      if (fd == 0) error($sformatf("cannot write %s", path));
    endfunction

    static function void write(pnf_ldpc_job_record record);
      string line;
      if (!opened) open();
      done.push_back(record);
      if (record.job.kind == LDPC_COMBINE) combines++;
      if (record.job.kind == LDPC_SOFT) soft_decodes++;
      if (fd == 0) return;
      if (record.job.kind == LDPC_SOFT) begin
        line = $sformatf("S %0d %0d %0d %0d %0d ", record.number, record.job.ch, record.job.buf_id,
                         record.job.slot, record.job.kind);
        for (int c = 0; c < SOFT_NUM_MAG; c++) line = {line, $sformatf("%0h", record.job.soft_mag[c])};
        line = {line, $sformatf(" %0d %0d %0d %0d %0d %0d ", record.job.iter_limit, record.result.fail,
                                record.result.iterations, record.result.corrected, record.soft_loaded,
                                record.taken_cycle)};
        foreach (record.soft_words[w]) line = {line, $sformatf("%064h", record.soft_words[w])};
      end else if (record.job.kind == LDPC_COMBINE) begin
        line = $sformatf("C %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d ", record.number, record.job.ch,
                         record.job.buf_id, record.job.slot, record.job.kind, record.job.strobe0,
                         record.result.fail, record.result.iterations, record.result.corrected, record.reads,
                         record.taken_cycle);
        foreach (record.words[w]) line = {line, $sformatf("%064h", record.words[w])};
      end else begin
        line = $sformatf("J %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d ", record.number, record.job.ch,
                         record.job.buf_id, record.job.slot, record.job.kind, record.job.hard_mag,
                         record.job.iter_limit, record.result.fail, record.result.iterations,
                         record.result.corrected, record.reads, record.taken_cycle);
        foreach (record.words[w]) line = {line, $sformatf("%064h", record.words[w])};
      end
      line = {line, $sformatf(" %0d", record.write_word.size())};
      foreach (record.write_word[i]) line = {line, $sformatf(" %0d %064h", record.write_word[i], record.write_data[i])};
      if (record.problem != "") line = {line, " ! ", record.problem};
      $fdisplay(fd, "%s", line);
      $fflush(fd);
    endfunction

    // Largest iteration count of the last pass over a channel's jobs numbered from first on. Jobs are
    // taken in slot order within a pass, so a pass starts where the slot number does not rise.
    static function int last_pass_iterations(int unsigned ch, int unsigned first);
      pnf_ldpc_job_record jobs [$];
      int largest = -1;
      foreach (done[i]) if (done[i].number >= first && done[i].job.ch == ch) jobs.push_back(done[i]);
      jobs.sort() with (item.number);
      foreach (jobs[i]) begin
        if (i == 0 || jobs[i].job.slot <= jobs[i-1].job.slot || jobs[i].job.kind != jobs[i-1].job.kind) largest = 0;
        if (int'(jobs[i].result.iterations) > largest) largest = jobs[i].result.iterations;
      end
      return largest;
    endfunction

    static function int unsigned next_number();
      return taken;
    endfunction

    static function int unsigned count(int ch = -1);
      int unsigned total = 0;
      foreach (done[i]) if (ch < 0 || done[i].job.ch == ch) total++;
      return total;
    endfunction

    // finished jobs of one kind, on one channel or on all
    static function int unsigned count_kind(pnf_ldpc_kind_e kind, int ch = -1);
      int unsigned total = 0;
      foreach (done[i]) if (done[i].job.kind == kind && (ch < 0 || done[i].job.ch == ch)) total++;
      return total;
    endfunction
  endclass

endpackage
