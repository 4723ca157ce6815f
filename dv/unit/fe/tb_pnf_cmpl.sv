`timescale 1ns / 1ps

module tb_pnf_cmpl;

  import pnf_pkg::*;

  localparam int unsigned NUM_CH = RING_NUM_CH;
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH;
  localparam int unsigned NUM_SRC = 3 + NUM_CH;

  logic clk;
  logic rst_n;

  logic                      fe_cmpl_valid;
  logic                      cmpl_fe_ready;
  pnf_done_t                 fe_cmpl_done;
  logic                      sched_cmpl_valid;
  logic                      cmpl_sched_ready;
  pnf_done_t                 sched_cmpl_done;
  logic         [NUM_CH-1:0] seq_cmpl_evt_valid;
  logic         [NUM_CH-1:0] cmpl_seq_evt_ready;
  pnf_seq_evt_t [NUM_CH-1:0] seq_cmpl_evt;
  logic                      dmover_cmpl_valid;
  logic                      cmpl_dmover_ready;
  pnf_done_t                 dmover_cmpl_done;
  logic                      cmpl_fe_rec_valid;
  logic                      fe_cmpl_rec_ready;
  pnf_cmpl_rec_t             cmpl_fe_rec;
  logic [NUM_LUNS-1:0][15:0] cmpl_cfg_err_count;
  logic [NUM_LUNS-1:0][15:0] cmpl_cfg_soft_count;

  pnf_cmpl #(
    .NUM_CH(NUM_CH)
  ) dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .fe_cmpl_valid     (fe_cmpl_valid),
    .cmpl_fe_ready     (cmpl_fe_ready),
    .fe_cmpl_done      (fe_cmpl_done),
    .sched_cmpl_valid  (sched_cmpl_valid),
    .cmpl_sched_ready  (cmpl_sched_ready),
    .sched_cmpl_done   (sched_cmpl_done),
    .seq_cmpl_evt_valid(seq_cmpl_evt_valid),
    .cmpl_seq_evt_ready(cmpl_seq_evt_ready),
    .seq_cmpl_evt      (seq_cmpl_evt),
    .dmover_cmpl_valid (dmover_cmpl_valid),
    .cmpl_dmover_ready (cmpl_dmover_ready),
    .dmover_cmpl_done  (dmover_cmpl_done),
    .cmpl_fe_rec_valid (cmpl_fe_rec_valid),
    .fe_cmpl_rec_ready (fe_cmpl_rec_ready),
    .cmpl_fe_rec       (cmpl_fe_rec),
    .cmpl_cfg_err_count(cmpl_cfg_err_count),
    .cmpl_cfg_soft_count(cmpl_cfg_soft_count)
  );

  `include "bench_check.svh"

  // completion rules as specified
  function automatic bit posts(pnf_seq_evt_t e);
    return (e.kind inside {EVT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT}) &&
           (e.entry inside {EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS, EP_RESET, EP_FEATURE});
  endfunction

  function automatic bit counts(pnf_status_e status);
    return status inside {ST_PROGRAM_FAIL, ST_ERASE_FAIL, ST_TIMEOUT, ST_UNCORRECTABLE};
  endfunction

  // reference state
  bit            tag_busy [NUM_TAGS];
  pnf_cmpl_rec_t tag_expect [NUM_TAGS];
  int            tag_source [NUM_TAGS];
  int            model_err [NUM_LUNS];
  int            model_soft [NUM_LUNS];
  int            soft_counted = 0;
  int            soft_elsewhere = 0;
  int            src_sent [NUM_SRC];
  int            src_order [NUM_SRC][$];
  int            free_tags [$];
  int            sent = 0;
  int            received = 0;
  int            ignored = 0;
  int            rec_errors = 0;
  int            order_errors = 0;
  int            src_enable = 1;
  int            valid_percent = 30;
  int            sink_percent = 70;
  int            fixed_glun = -1;
  int            fixed_status = -1;
  int            limit = 0;
  int            only_dmover = 0;
  int            fixed_soft = 0;

  function automatic int take_tag();
    int index;
    int tag;
    index = $urandom_range(0, free_tags.size() - 1);
    tag = free_tags[index];
    free_tags.delete(index);
    return tag;
  endfunction

  function automatic pnf_status_e pick_status();
    if (fixed_status >= 0) return pnf_status_e'(fixed_status);
    return pnf_status_e'($urandom_range(0, 11));
  endfunction

  function automatic pnf_done_t new_done(int source);
    pnf_done_t d;
    int tag;
    tag = take_tag();
    d = '{tag: TAG_W'(tag), status: pick_status(), lun_valid: 1'($urandom_range(0, 3) != 0),
          glun: (fixed_glun >= 0) ? GLUN_W'(fixed_glun) : GLUN_W'($urandom),
          retry_steps: 8'($urandom), max_corrected: 8'($urandom), fail_map: 16'($urandom),
          info: $urandom};
    if (fixed_glun >= 0) d.lun_valid = 1'b1;
    if (fixed_soft != 0) d.info[16] = 1'b1;
    return d;
  endfunction

  // done-record sources, each holding its payload until taken
  task automatic record_sent(int source, pnf_done_t d);
    tag_busy[d.tag] = 1'b1;
    tag_source[d.tag] = source;
    tag_expect[d.tag] = '{tag: d.tag, status: d.status, retry_steps: d.retry_steps,
                          max_corrected: d.max_corrected, fail_map: d.fail_map, info: d.info};
    if (d.lun_valid && counts(d.status)) model_err[d.glun]++;
    // a soft recovery is a read done record, which only the data mover sends
    if (d.lun_valid && d.status == ST_SUCCESS && d.info[16]) begin
      if (source == 2) begin
        model_soft[d.glun]++;
        soft_counted++;
      end else begin
        soft_elsewhere++;
      end
    end
    src_order[source].push_back(d.tag);
    src_sent[source]++;
    sent++;
  endtask

  function automatic bit may_send(int source);
    return (src_enable != 0) && (free_tags.size() > 0) && (limit == 0 || sent < limit) &&
           (only_dmover == 0 || source == 2) && ($urandom_range(0, 99) < valid_percent);
  endfunction

  always @(posedge clk) begin
    if (fe_cmpl_valid && cmpl_fe_ready) begin
      record_sent(0, fe_cmpl_done);
      fe_cmpl_valid <= 1'b0;
    end
    if (sched_cmpl_valid && cmpl_sched_ready) begin
      record_sent(1, sched_cmpl_done);
      sched_cmpl_valid <= 1'b0;
    end
    if (dmover_cmpl_valid && cmpl_dmover_ready) begin
      record_sent(2, dmover_cmpl_done);
      dmover_cmpl_valid <= 1'b0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (seq_cmpl_evt_valid[ch] && cmpl_seq_evt_ready[ch]) begin
        pnf_seq_evt_t e;
        e = seq_cmpl_evt[ch];
        if (posts(e)) begin
          record_sent(3 + ch, '{tag: e.tag, status: e.status, lun_valid: 1'b1,
                                glun: {CH_W'(ch), e.lun}, retry_steps: '0, max_corrected: '0,
                                fail_map: '0, info: e.result});
        end else begin
          ignored++;
          free_tags.push_back(int'(e.tag));
        end
        seq_cmpl_evt_valid[ch] <= 1'b0;
      end
    end

    if (!(fe_cmpl_valid && !cmpl_fe_ready) && may_send(0)) begin
      fe_cmpl_valid <= 1'b1;
      fe_cmpl_done <= new_done(0);
    end
    if (!(sched_cmpl_valid && !cmpl_sched_ready) && may_send(1)) begin
      sched_cmpl_valid <= 1'b1;
      sched_cmpl_done <= new_done(1);
    end
    if (!(dmover_cmpl_valid && !cmpl_dmover_ready) && may_send(2)) begin
      dmover_cmpl_valid <= 1'b1;
      dmover_cmpl_done <= new_done(2);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!(seq_cmpl_evt_valid[ch] && !cmpl_seq_evt_ready[ch]) && may_send(3 + ch)) begin
        pnf_seq_evt_t e;
        e.tag = TAG_W'(take_tag());
        e.lun = (fixed_glun >= 0) ? CLUN_W'(fixed_glun) : CLUN_W'($urandom);
        e.entry = pnf_entry_e'($urandom_range(0, 15));
        e.kind = pnf_seq_evt_e'($urandom_range(0, 6));
        if ($urandom_range(0, 1) == 1) begin
          e.entry = pnf_entry_e'($urandom_range(1, 5));
          e.kind = ($urandom_range(0, 1) == 1) ? EVT_DONE : EVT_TIMEOUT;
        end
        if (fixed_glun >= 0) begin
          e.entry = EP_PROGRAM;
          e.kind = EVT_DONE;
        end
        e.status = pick_status();
        e.nand_status = 8'($urandom);
        e.result = $urandom;
        seq_cmpl_evt_valid[ch] <= (fixed_glun < 0) || (ch == fixed_glun / 16);
        seq_cmpl_evt[ch] <= e;
        if (fixed_glun >= 0 && ch != fixed_glun / 16) free_tags.push_back(int'(e.tag));
      end
    end
  end

  // completion records out
  always @(posedge clk) begin
    fe_cmpl_rec_ready <= ($urandom_range(0, 99) < sink_percent);
    if (cmpl_fe_rec_valid && fe_cmpl_rec_ready) begin
      int t;
      int source;
      t = cmpl_fe_rec.tag;
      received++;
      if (!tag_busy[t] || cmpl_fe_rec != tag_expect[t]) begin
        rec_errors++;
        if (rec_errors < 4) $display("  record for tag %0d differs or was not sent", t);
      end else begin
        source = tag_source[t];
        if (src_order[source].size() == 0 || src_order[source][0] != t) begin
          order_errors++;
        end else begin
          void'(src_order[source].pop_front());
        end
      end
      tag_busy[t] = 1'b0;
      free_tags.push_back(t);
    end
  end

  task automatic drain(int cycles = 20000);
    int n;
    n = 0;
    src_enable = 0;
    repeat (3) @(posedge clk);
    while (received < sent && n < cycles) begin
      @(posedge clk);
      n++;
    end
    repeat (5) @(posedge clk);
  endtask

  function automatic bit counters_match();
    for (int l = 0; l < NUM_LUNS; l++) begin
      if (cmpl_cfg_err_count[l] != 16'((model_err[l] > 65535) ? 65535 : model_err[l])) begin
        $display("  lun %0d count %0d expected %0d", l, cmpl_cfg_err_count[l], model_err[l]);
        return 1'b0;
      end
      if (cmpl_cfg_soft_count[l] != 16'((model_soft[l] > 65535) ? 65535 : model_soft[l])) begin
        $display("  lun %0d soft count %0d expected %0d", l, cmpl_cfg_soft_count[l], model_soft[l]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    void'($urandom(32'h00C0_FFEE));
    rst_n = 1'b0;
    fe_cmpl_valid = 1'b0;
    sched_cmpl_valid = 1'b0;
    dmover_cmpl_valid = 1'b0;
    seq_cmpl_evt_valid = '0;
    fe_cmpl_done = '0;
    sched_cmpl_done = '0;
    dmover_cmpl_done = '0;
    seq_cmpl_evt = '0;
    fe_cmpl_rec_ready = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_busy[t] = 1'b0;
      free_tags.push_back(t);
    end
    for (int l = 0; l < NUM_LUNS; l++) model_err[l] = 0;
    for (int l = 0; l < NUM_LUNS; l++) model_soft[l] = 0;
    for (int s = 0; s < NUM_SRC; s++) src_sent[s] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // random records from every source with back-pressure
    repeat (40000) @(posedge clk);
    drain();
    check("records_match", rec_errors == 0 && received == sent && sent > 10000,
          $sformatf("%0d errors, %0d of %0d", rec_errors, received, sent));
    check("source_order", order_errors == 0, $sformatf("%0d errors", order_errors));
    check("events_ignored", ignored > 1000, $sformatf("%0d", ignored));
    check("error_counters", counters_match());
    check("soft_counted", soft_counted > 100 && soft_elsewhere > 100,
          $sformatf("%0d soft reads, %0d soft flags from other sources", soft_counted, soft_elsewhere));

    // a stalled host stalls no source: all 256 tags are taken
    sink_percent = 0;
    valid_percent = 100;
    src_enable = 1;
    repeat (400) @(posedge clk);
    check("sources_never_wait", sent - received == NUM_TAGS && free_tags.size() == 0,
          $sformatf("%0d outstanding", sent - received));
    sink_percent = 100;
    drain();
    check("stall_drained", rec_errors == 0 && received == sent && order_errors == 0);

    // counter saturation on one lun
    fixed_glun = 37;
    fixed_status = ST_PROGRAM_FAIL;
    src_enable = 1;
    valid_percent = 100;
    limit = sent + 66000;
    while (sent < limit) @(posedge clk);
    drain(200000);
    check("counter_saturates", cmpl_cfg_err_count[37] == 16'hFFFF && model_err[37] > 65535 &&
          counters_match());

    // soft counter saturation on another lun, from read done records only
    fixed_glun = 90;
    fixed_status = ST_SUCCESS;
    fixed_soft = 1;
    only_dmover = 1;
    src_enable = 1;
    limit = sent + 66000;
    while (sent < limit) @(posedge clk);
    drain(200000);
    check("soft_counter_saturates", cmpl_cfg_soft_count[90] == 16'hFFFF && model_soft[90] > 65535 &&
          counters_match());
    fixed_soft = 0;
    only_dmover = 0;

    // reset in mid-traffic with every source offering, so each offer meets the first clock after it
    fixed_glun = -1;
    fixed_status = -1;
    limit = 0;
    sink_percent = 50;
    valid_percent = 30;
    src_enable = 1;
    repeat (3000) @(posedge clk);
    valid_percent = 100;
    @(posedge clk);
    check("before_reset_busy", sent > received, $sformatf("%0d outstanding", sent - received));
    rst_n <= 1'b0;
    @(posedge clk);
    #1;
    check("reset_ports_closed", !cmpl_fe_ready && !cmpl_sched_ready && !cmpl_dmover_ready &&
          cmpl_seq_evt_ready == '0 && !cmpl_fe_rec_valid);
    check("reset_counters_clear", cmpl_cfg_err_count == '0 && cmpl_cfg_soft_count == '0);

    // records taken before the reset are lost with their tags
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_busy[t]) begin
        tag_busy[t] = 1'b0;
        free_tags.push_back(t);
      end
    end
    for (int s = 0; s < NUM_SRC; s++) src_order[s].delete();
    for (int l = 0; l < NUM_LUNS; l++) model_err[l] = 0;
    for (int l = 0; l < NUM_LUNS; l++) model_soft[l] = 0;
    received = sent;
    repeat (3) @(posedge clk);
    check("reset_offers_held", fe_cmpl_valid && sched_cmpl_valid && dmover_cmpl_valid &&
          seq_cmpl_evt_valid == '1 && !cmpl_fe_rec_valid);
    rst_n <= 1'b1;
    valid_percent = 30;
    repeat (5000) @(posedge clk);
    drain();
    check("after_reset_records", rec_errors == 0 && received == sent && order_errors == 0,
          $sformatf("%0d errors, %0d of %0d", rec_errors, received, sent));
    check("after_reset_counters", counters_match());

    $display("sources: fe %0d sched %0d dmover %0d", src_sent[0], src_sent[1], src_sent[2]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS pnf_cmpl");
    $finish;
  end

  initial begin
    #100ms;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
