`timescale 1ns / 1ps

module tb_pnf_fe #(
  parameter int unsigned NUM_CH = 8,
  parameter int unsigned NUM_CE = 8,
  parameter int unsigned SEED = 1
);

  import pnf_pkg::*;

  logic clk;
  logic rst_n;

  logic             host_fe_desc_valid;
  logic             fe_host_desc_ready;
  pnf_desc_t        host_fe_desc;
  logic             fe_host_cqe_valid;
  logic             host_fe_cqe_ready;
  pnf_cqe_t         fe_host_cqe;
  logic             host_fe_free_valid;
  logic             fe_sched_valid;
  logic             sched_fe_ready;
  pnf_sched_entry_t fe_sched_entry;
  logic             fe_cmpl_valid;
  logic             cmpl_fe_ready;
  pnf_done_t        fe_cmpl_done;
  logic             cmpl_fe_rec_valid;
  logic             fe_cmpl_rec_ready;
  pnf_cmpl_rec_t    cmpl_fe_rec;
  logic             dmover_fe_desc_valid;
  logic             fe_dmover_desc_ready;
  logic [TAG_W-1:0] dmover_fe_desc_tag;
  logic             fe_dmover_desc_rvalid;
  pnf_desc_t        fe_dmover_desc;
  logic                          cfg_init_done;
  logic [NUM_CH-1:0]             cfg_ch_offline;
  logic [NUM_CH-1:0][NUM_CE-1:0] cfg_ch_ce_enable;
  pnf_irq_cfg_t                  cfg_irq;
  logic                          cfg_irq_clear;
  logic                          host_fe_error = 1'b0;
  logic                          host_error_seen = 1'b0;
  logic                          fe_cfg_irq_status;
  logic [8:0]                    fe_cfg_tags_free;
  logic                          irq;

  // the host adapter returns a tag when it takes the entry, as the stream interface does
  assign host_fe_free_valid = fe_host_cqe_valid && host_fe_cqe_ready;

  pnf_fe #(
    .NUM_CH(NUM_CH),
    .NUM_CE(NUM_CE)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_fe_desc_valid   (host_fe_desc_valid),
    .fe_host_desc_ready   (fe_host_desc_ready),
    .host_fe_desc         (host_fe_desc),
    .fe_host_cqe_valid    (fe_host_cqe_valid),
    .host_fe_cqe_ready    (host_fe_cqe_ready),
    .fe_host_cqe          (fe_host_cqe),
    .host_fe_free_valid(host_fe_free_valid),
    .host_fe_free_tag     (fe_host_cqe.tag),
    .fe_sched_valid       (fe_sched_valid),
    .sched_fe_ready       (sched_fe_ready),
    .fe_sched_entry       (fe_sched_entry),
    .fe_cmpl_valid        (fe_cmpl_valid),
    .cmpl_fe_ready        (cmpl_fe_ready),
    .fe_cmpl_done         (fe_cmpl_done),
    .cmpl_fe_rec_valid    (cmpl_fe_rec_valid),
    .fe_cmpl_rec_ready    (fe_cmpl_rec_ready),
    .cmpl_fe_rec          (cmpl_fe_rec),
    .dmover_fe_desc_valid (dmover_fe_desc_valid),
    .fe_dmover_desc_ready (fe_dmover_desc_ready),
    .dmover_fe_desc_tag   (dmover_fe_desc_tag),
    .fe_dmover_desc_rvalid(fe_dmover_desc_rvalid),
    .fe_dmover_desc       (fe_dmover_desc),
    .cfg_init_done        (cfg_init_done),
    .cfg_ch_offline       (cfg_ch_offline),
    .cfg_ch_ce_enable     (cfg_ch_ce_enable),
    .cfg_irq              (cfg_irq),
    .cfg_irq_clear        (cfg_irq_clear),
    .fe_cfg_irq_status    (fe_cfg_irq_status),
    .fe_cfg_tags_free     (fe_cfg_tags_free),
    .host_fe_error        (host_fe_error),
    .irq                  (irq)
  );

  `include "bench_check.svh"

  localparam logic [7:0] SG_COUNTS [6] = '{8'd0, 8'd1, 8'd31, 8'd32, 8'd33, 8'd255};

  // intake rules as specified
  typedef enum int {V_ACCEPT, V_INVALID, V_OFFLINE} verdict_e;

  function automatic verdict_e verdict(pnf_desc_t d);
    bit data_op;
    if (!(d.opcode inside {[8'h01:8'h07]})) return V_INVALID;
    if (d.ch >= NUM_CH) return V_INVALID;
    if (d.ce >= NUM_CE) return V_INVALID;
    if (!cfg_ch_ce_enable[d.ch][d.ce]) return V_INVALID;
    data_op = (d.opcode == 8'h01) || (d.opcode == 8'h02);
    if (data_op) begin
      if (d.t_level < 1 || d.t_level > 10) return V_INVALID;
      if (d.data_ptr % 32 != 0 || d.meta_ptr % 32 != 0) return V_INVALID;
      if (d.flags[0] && (d.sg_count == 0 || d.sg_count > 32)) return V_INVALID;
    end
    if (cfg_ch_offline[d.ch]) return V_OFFLINE;
    return V_ACCEPT;
  endfunction

  function automatic pnf_opclass_e opclass_of(logic [7:0] opcode);
    case (opcode)
      8'h01: return CLS_READ;
      8'h02: return CLS_PROGRAM;
      8'h03: return CLS_ERASE;
      8'h04: return CLS_READ_ID;
      8'h05: return CLS_STATUS;
      8'h06: return CLS_RESET;
      default: return CLS_FEATURE;
    endcase
  endfunction

  // mostly valid descriptors with the odd broken field
  function automatic pnf_desc_t random_desc();
    pnf_desc_t d;
    d = {16{$urandom}};
    d.opcode = 8'($urandom_range(1, 7));
    d.flags = 8'($urandom_range(0, 7));
    d.t_level = 4'($urandom_range(1, 10));
    d.ch = 3'($urandom_range(0, NUM_CH - 1));
    d.ce = 3'($urandom_range(0, NUM_CE - 1));
    d.data_ptr[4:0] = '0;
    d.meta_ptr[4:0] = '0;
    d.sg_count = 8'($urandom_range(1, 32));
    case ($urandom_range(0, 15))
      0: d.opcode = 8'($urandom_range(8, 255));
      1: d.opcode = 8'h00;
      2: d.t_level = ($urandom_range(0, 1) == 1) ? 4'd0 : 4'($urandom_range(11, 15));
      3: d.data_ptr[4:0] = 5'($urandom_range(1, 31));
      4: d.meta_ptr[4:0] = 5'($urandom_range(1, 31));
      5: begin
        d.flags[FLAG_SG] = 1'b1;
        d.sg_count = ($urandom_range(0, 1) == 1) ? 8'd0 : 8'($urandom_range(33, 255));
      end
      6: d.ch = 3'($urandom);
      7: d.ce = 3'($urandom);
      default: ;
    endcase
    return d;
  endfunction

  // reference state
  typedef struct {
    pnf_desc_t desc;
    verdict_e  verdict;
  } intake_t;

  intake_t          intake_q [$];
  bit               tag_busy [NUM_TAGS];
  bit               tag_done_sent [NUM_TAGS];
  pnf_desc_t        tag_desc [NUM_TAGS];
  pnf_cmpl_rec_t    tag_rec [NUM_TAGS];
  int               busy_count = 0;
  int               intake_count = 0;
  int               cqe_count = 0;
  int               intake_errors = 0;
  int               cqe_errors = 0;
  int               desc_read_errors = 0;
  int               desc_reads = 0;
  int               irq_errors = 0;
  int               irq_sets = 0;
  int               verdict_seen [3];
  int               tag_errors = 0;

  // tag sequence: 0 to 255 after reset, then each tag in the order its completion entry leaves
  int               tag_seq [$];
  int               tag_seq_index = 0;
  int               seq_errors = 0;

  function automatic void tag_seq_reset();
    tag_seq.delete();
    tag_seq_index = 0;
    for (int t = 0; t < NUM_TAGS; t++) tag_seq.push_back(t);
  endfunction

  // sources and sinks
  bit    send_enable = 1'b0;
  bit    cmpl_enable = 1'b0;
  bit    read_enable = 1'b0;
  int    ready_percent = 70;
  int    send_percent = 80;

  pnf_desc_t send_list [$];

  always @(posedge clk) begin
    if (host_fe_desc_valid && fe_host_desc_ready) begin
      intake_q.push_back('{desc: host_fe_desc, verdict: verdict(host_fe_desc)});
      intake_count++;
      host_fe_desc_valid <= 1'b0;
    end
    if (!(host_fe_desc_valid && !fe_host_desc_ready)) begin
      if (send_list.size() > 0 && ($urandom_range(0, 99) < send_percent)) begin
        host_fe_desc_valid <= 1'b1;
        host_fe_desc <= send_list.pop_front();
      end else if (send_enable && ($urandom_range(0, 99) < send_percent)) begin
        host_fe_desc_valid <= 1'b1;
        host_fe_desc <= random_desc();
      end
    end
    sched_fe_ready <= ($urandom_range(0, 99) < ready_percent);
    cmpl_fe_ready <= ($urandom_range(0, 99) < ready_percent);
    host_fe_cqe_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // routed intake outputs against the model
  task automatic take_intake(bit to_sched);
    intake_t expected;
    logic [TAG_W-1:0] tag;
    if (intake_q.size() == 0) begin
      intake_errors++;
      $display("  output with no intake");
      return;
    end
    expected = intake_q.pop_front();
    verdict_seen[expected.verdict]++;
    tag = to_sched ? fe_sched_entry.tag : fe_cmpl_done.tag;
    if (to_sched != (expected.verdict == V_ACCEPT)) begin
      intake_errors++;
      $display("  route mismatch: verdict %0d opcode %02h", expected.verdict, expected.desc.opcode);
    end else if (to_sched) begin
      if (fe_sched_entry.opclass != opclass_of(expected.desc.opcode) ||
          fe_sched_entry.lun != '{ch: expected.desc.ch, ce: expected.desc.ce, lun: expected.desc.lun} ||
          fe_sched_entry.block != expected.desc.block || fe_sched_entry.page != expected.desc.page ||
          fe_sched_entry.t_level != expected.desc.t_level ||
          fe_sched_entry.scramble != expected.desc.flags[1] ||
          fe_sched_entry.multi_plane != expected.desc.flags[2] ||
          fe_sched_entry.feat_addr != expected.desc.feat_addr ||
          fe_sched_entry.feat_param != expected.desc.feat_param) begin
        intake_errors++;
        $display("  scheduler entry fields differ");
      end
    end else begin
      if (fe_cmpl_done.status != ((expected.verdict == V_INVALID) ? ST_INVALID : ST_OFFLINE) ||
          fe_cmpl_done.retry_steps != 0 || fe_cmpl_done.fail_map != 0 || fe_cmpl_done.info != 0) begin
        intake_errors++;
        $display("  reject record differs: status %0d verdict %0d", fe_cmpl_done.status, expected.verdict);
      end
    end
    if (tag_busy[tag]) begin
      tag_errors++;
      $display("  tag %0d handed out twice", tag);
    end
    if (tag_seq_index >= tag_seq.size() || int'(tag) != tag_seq[tag_seq_index]) begin
      seq_errors++;
      if (seq_errors < 4) $display("  intake %0d got tag %0d out of sequence", tag_seq_index, tag);
    end
    tag_seq_index++;
    tag_busy[tag] = 1'b1;
    tag_done_sent[tag] = 1'b0;
    tag_desc[tag] = expected.desc;
    busy_count++;
  endtask

  always @(posedge clk) begin
    if (fe_sched_valid && sched_fe_ready) take_intake(1'b1);
    if (fe_cmpl_valid && cmpl_fe_ready) take_intake(1'b0);
  end

  // completion records for busy tags
  always @(posedge clk) begin
    if (cmpl_fe_rec_valid && fe_cmpl_rec_ready) begin
      tag_done_sent[cmpl_fe_rec.tag] = 1'b1;
      tag_rec[cmpl_fe_rec.tag] = cmpl_fe_rec;
      cmpl_fe_rec_valid <= 1'b0;
    end
    if (!(cmpl_fe_rec_valid && !fe_cmpl_rec_ready) && cmpl_enable && ($urandom_range(0, 99) < 60)) begin
      int start;
      start = $urandom_range(0, NUM_TAGS - 1);
      for (int k = 0; k < NUM_TAGS; k++) begin
        int t;
        t = (start + k) % NUM_TAGS;
        if (tag_busy[t] && !tag_done_sent[t] && !(cmpl_fe_rec_valid && cmpl_fe_rec.tag == t)) begin
          cmpl_fe_rec_valid <= 1'b1;
          cmpl_fe_rec <= '{tag: TAG_W'(t), status: 4'($urandom), retry_steps: 8'($urandom),
                           max_corrected: 8'($urandom), fail_map: 16'($urandom), info: $urandom};
          tag_done_sent[t] = 1'b1;
          break;
        end
      end
    end
  end

  // a read's info is its level and the record's iteration field and soft flag, other commands' the record's
  function automatic logic [31:0] expected_info(int t, pnf_cmpl_rec_t r);
    logic [31:0] info;
    if (tag_desc[t].opcode != 8'h01) return r.info;
    info = '0;
    info[3:0] = tag_desc[t].t_level;
    info[13:8] = r.info[13:8];
    info[INFO_SOFT_BIT] = r.info[INFO_SOFT_BIT];
    return info;
  endfunction

  // completion entries to the host
  always @(posedge clk) begin
    if (fe_host_cqe_valid && host_fe_cqe_ready) begin
      pnf_cmpl_rec_t r;
      int t;
      t = fe_host_cqe.tag;
      r = tag_rec[t];
      cqe_count++;
      if (!tag_busy[t] || fe_host_cqe.cid != tag_desc[t].cid || fe_host_cqe.status != r.status ||
          fe_host_cqe.retry_steps != r.retry_steps || fe_host_cqe.max_corrected != r.max_corrected ||
          fe_host_cqe.fail_map != r.fail_map || fe_host_cqe.info != expected_info(t, r) ||
          fe_host_cqe.phase != 1'b0 || fe_host_cqe.sq_head != '0) begin
        cqe_errors++;
        $display("  completion entry for tag %0d differs", t);
      end
      tag_busy[t] = 1'b0;
      busy_count--;
      tag_seq.push_back(t);
    end
  end

  // descriptor reads of busy tags, data two clocks after acceptance
  pnf_desc_t read_pipe [3];
  bit        read_pipe_valid [3];

  always @(posedge clk) begin
    if (read_pipe_valid[2] != fe_dmover_desc_rvalid) begin
      desc_read_errors++;
      $display("  rvalid %0d expected %0d", fe_dmover_desc_rvalid, read_pipe_valid[2]);
    end else if (fe_dmover_desc_rvalid && fe_dmover_desc != read_pipe[2]) begin
      desc_read_errors++;
      $display("  descriptor read data differs");
    end
    read_pipe[2] = read_pipe[1];
    read_pipe_valid[2] = read_pipe_valid[1];
    read_pipe_valid[1] = 1'b0;
    if (dmover_fe_desc_valid && fe_dmover_desc_ready) begin
      read_pipe[1] = tag_desc[dmover_fe_desc_tag];
      read_pipe_valid[1] = 1'b1;
      desc_reads++;
    end
    dmover_fe_desc_valid <= 1'b0;
    if (read_enable && busy_count > 0 && ($urandom_range(0, 99) < 50)) begin
      int start;
      start = $urandom_range(0, NUM_TAGS - 1);
      for (int k = 0; k < NUM_TAGS; k++) begin
        int t;
        t = (start + k) % NUM_TAGS;
        if (tag_busy[t]) begin
          dmover_fe_desc_valid <= 1'b1;
          dmover_fe_desc_tag <= TAG_W'(t);
          break;
        end
      end
    end
  end

  // coalescing model: status set when the count reaches the threshold, or
  // timer clocks after the clock that took the first pending entry
  int  model_pending = 0;
  longint unsigned model_first = 0;
  bit  model_status = 1'b0;

  always @(posedge clk) begin
    bit accepted;
    bit fire;
    int threshold;
    if (rst_n) begin
      if (fe_cfg_irq_status != model_status || irq != (model_status && cfg_irq.enable)) begin
        irq_errors++;
        if (irq_errors < 5) $display("  irq status %0d expected %0d", fe_cfg_irq_status, model_status);
      end
      accepted = fe_host_cqe_valid && host_fe_cqe_ready;
      threshold = (cfg_irq.count_threshold < 1) ? 1 : cfg_irq.count_threshold;
      fire = 1'b0;
      if (model_pending > 0 && cfg_irq.timer != 0 && (cycle - model_first) >= cfg_irq.timer) begin
        fire = 1'b1;
      end
      if (accepted) begin
        if (model_pending == 0) model_first = cycle;
        if (model_pending < 255) model_pending++;
      end
      if (model_pending > 0 && model_pending >= threshold) fire = 1'b1;
      if (fire) begin
        model_pending = 0;
        model_status = 1'b1;
        irq_sets++;
      end else if (host_fe_error && !host_error_seen) begin
        model_status = 1'b1;
      end else if (cfg_irq_clear) begin
        model_status = 1'b0;
      end
      host_error_seen = host_fe_error;
    end
  end

  task automatic wait_idle(int limit = 20000);
    int n;
    n = 0;
    while ((send_list.size() > 0 || host_fe_desc_valid || intake_q.size() > 0 ||
            (cmpl_enable && busy_count > 0)) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic clear_irq();
    cfg_irq_clear <= 1'b1;
    @(posedge clk);
    cfg_irq_clear <= 1'b0;
  endtask

  initial begin
    bit early;
    int accepted_before;

    void'($urandom(SEED));
    tag_seq_reset();
    rst_n = 1'b0;
    cfg_init_done = 1'b0;
    cfg_ch_offline = '0;
    cfg_ch_ce_enable = '1;
    cfg_irq = '{enable: 1'b1, count_threshold: 8'd1, timer: 16'd0};
    cfg_irq_clear = 1'b0;
    host_fe_desc_valid = 1'b0;
    host_fe_desc = '0;
    cmpl_fe_rec_valid = 1'b0;
    cmpl_fe_rec = '0;
    dmover_fe_desc_valid = 1'b0;
    dmover_fe_desc_tag = '0;
    sched_fe_ready = 1'b0;
    cmpl_fe_ready = 1'b0;
    host_fe_cqe_ready = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_busy[t] = 1'b0;
      tag_done_sent[t] = 1'b0;
    end
    for (int k = 0; k < 3; k++) begin
      read_pipe_valid[k] = 1'b0;
      verdict_seen[k] = 0;
    end
    repeat (3) @(posedge clk);

    // nothing taken before init is done
    rst_n <= 1'b1;
    send_list.push_back(random_desc());
    early = 1'b0;
    repeat (20) begin
      @(posedge clk);
      if (fe_host_desc_ready || fe_dmover_desc_ready || fe_cmpl_rec_ready) early = 1'b1;
    end
    check("no_ready_before_init", !early);
    check("tags_free_reset", fe_cfg_tags_free == 256);
    cfg_init_done <= 1'b1;
    cmpl_enable = 1'b1;
    read_enable = 1'b1;
    wait_idle();
    check("first_after_init", intake_count == 1 && cqe_count == 1);

    // directed intake checks, one rule at a time
    begin
      pnf_desc_t base;
      pnf_desc_t d;
      base = '0;
      base.opcode = 8'h01;
      base.t_level = 4'd9;
      base.ch = 3'(NUM_CH - 1);
      base.ce = 3'(NUM_CE - 1);
      base.lun = 1'b1;
      base.cid = 16'hC1D0;
      base.data_ptr = 64'h1000_0020;
      base.meta_ptr = 64'h2000_0040;
      base.flags = 8'h07;
      base.sg_count = 8'd32;
      send_list.push_back(base);
      for (int op = 0; op < 256; op += 1) begin
        d = base;
        d.opcode = 8'(op);
        d.cid = 16'(op);
        send_list.push_back(d);
      end
      for (int t = 0; t < 16; t++) begin
        d = base;
        d.t_level = 4'(t);
        send_list.push_back(d);
        d.opcode = 8'h02;
        send_list.push_back(d);
        d.opcode = 8'h03;
        send_list.push_back(d);
      end
      for (int b = 0; b < 5; b++) begin
        d = base;
        d.data_ptr[b] = 1'b1;
        send_list.push_back(d);
        d = base;
        d.meta_ptr[b] = 1'b1;
        d.opcode = 8'h02;
        send_list.push_back(d);
        d.opcode = 8'h06;
        send_list.push_back(d);
      end
      foreach (SG_COUNTS[i]) begin
        d = base;
        d.sg_count = SG_COUNTS[i];
        send_list.push_back(d);
        d.flags[FLAG_SG] = 1'b0;
        send_list.push_back(d);
      end
    end
    wait_idle();
    check("directed_intake", intake_errors == 0 && tag_errors == 0 && intake_count > 330,
          $sformatf("%0d errors, %0d descriptors", intake_errors, intake_count));

    // disabled CE and offline channel
    cfg_ch_ce_enable[0][1] = 1'b0;
    cfg_ch_offline[NUM_CH - 1] = 1'b1;
    repeat (200) send_list.push_back(random_desc());
    wait_idle();
    cfg_ch_ce_enable = '1;
    cfg_ch_offline = '0;
    check("offline_and_ce_enable", intake_errors == 0 && verdict_seen[V_OFFLINE] > 5,
          $sformatf("%0d errors, %0d offline", intake_errors, verdict_seen[V_OFFLINE]));

    // tag pool exhaustion and return
    cmpl_enable = 1'b0;
    ready_percent = 100;
    accepted_before = intake_count;
    repeat (300) send_list.push_back(random_desc());
    repeat (1000) @(posedge clk);
    check("pool_exhausted", intake_count - accepted_before == 256 && fe_cfg_tags_free == 0 &&
          !fe_host_desc_ready && busy_count == 256,
          $sformatf("accepted %0d free %0d", intake_count - accepted_before, fe_cfg_tags_free));
    cmpl_enable = 1'b1;
    ready_percent = 70;
    wait_idle();
    check("pool_returned", fe_cfg_tags_free == 256 && busy_count == 0 &&
          intake_count - accepted_before == 300);

    // random traffic with back-pressure, descriptor reads and coalescing settings
    cfg_irq = '{enable: 1'b1, count_threshold: 8'd4, timer: 16'd0};
    send_enable = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      repeat (3000) begin
        @(posedge clk);
        if (fe_cfg_irq_status && ($urandom_range(0, 19) == 0)) clear_irq();
      end
      ready_percent = $urandom_range(20, 100);
      send_percent = $urandom_range(10, 100);
      cfg_irq.count_threshold = 8'($urandom_range(0, 12));
      cfg_irq.timer = ($urandom_range(0, 2) == 0) ? 16'd0 : 16'($urandom_range(1, 300));
      cfg_irq.enable = 1'($urandom_range(0, 1));
    end
    send_enable = 1'b0;
    wait_idle();
    check("random_intake", intake_errors == 0 && tag_errors == 0, $sformatf("%0d errors", intake_errors));
    check("tag_sequence", seq_errors == 0 && tag_seq_index > 1000,
          $sformatf("%0d of %0d intakes out of sequence", seq_errors, tag_seq_index));
    check("random_cqe", cqe_errors == 0 && cqe_count == intake_count,
          $sformatf("%0d errors, %0d entries for %0d commands", cqe_errors, cqe_count, intake_count));
    check("desc_reads", desc_read_errors == 0 && desc_reads > 1000,
          $sformatf("%0d errors in %0d reads", desc_read_errors, desc_reads));

    // directed coalescing: count threshold, timer, clear
    // a one-clock timer flushes whatever the random phase left pending
    ready_percent = 100;
    cfg_irq = '{enable: 1'b1, count_threshold: 8'd255, timer: 16'd1};
    repeat (5) @(posedge clk);
    cfg_irq = '{enable: 1'b1, count_threshold: 8'd5, timer: 16'd0};
    clear_irq();
    repeat (5) @(posedge clk);
    begin
      pnf_desc_t d;
      d = '0;
      d.opcode = 8'h03;
      repeat (4) send_list.push_back(d);
      wait_idle();
      check("irq_below_threshold", !fe_cfg_irq_status && !irq);
      send_list.push_back(d);
      wait_idle();
      check("irq_at_threshold", fe_cfg_irq_status && irq);
      clear_irq();
      @(posedge clk);
      check("irq_cleared", !fe_cfg_irq_status && !irq);
      cfg_irq = '{enable: 1'b0, count_threshold: 8'd200, timer: 16'd40};
      send_list.push_back(d);
      repeat (30) @(posedge clk);
      check("irq_timer_pending", !fe_cfg_irq_status);
      repeat (30) @(posedge clk);
      check("irq_timer_fired", fe_cfg_irq_status && !irq);
      clear_irq();
      cfg_irq = '{enable: 1'b1, count_threshold: 8'd0, timer: 16'd0};
      send_list.push_back(d);
      wait_idle();
      check("irq_threshold_zero", fe_cfg_irq_status && irq);

      // an entry pending longer than the longest timer, then the timer turned on
      clear_irq();
      cfg_irq = '{enable: 1'b1, count_threshold: 8'd200, timer: 16'd0};
      send_list.push_back(d);
      wait_idle();
      repeat (70000) @(posedge clk);
      check("irq_long_pending", !fe_cfg_irq_status && !irq);
      cfg_irq = '{enable: 1'b1, count_threshold: 8'd200, timer: 16'hFFFF};
      repeat (3) @(posedge clk);
      check("irq_timer_after_long_pending", fe_cfg_irq_status && irq);
      clear_irq();
    end
    check("irq_model", irq_errors == 0 && irq_sets > 50, $sformatf("%0d errors, %0d sets", irq_errors, irq_sets));

    // reset under traffic, then a descriptor in the first clock after reset
    send_enable = 1'b1;
    repeat (500) @(posedge clk);
    rst_n <= 1'b0;
    cfg_init_done <= 1'b0;
    send_enable = 1'b0;
    cmpl_enable = 1'b0;
    read_enable = 1'b0;
    @(posedge clk);
    host_fe_desc_valid <= 1'b0;
    cmpl_fe_rec_valid <= 1'b0;
    repeat (2) @(posedge clk);
    intake_q.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_busy[t] = 1'b0;
      tag_done_sent[t] = 1'b0;
    end
    busy_count = 0;
    tag_seq_reset();
    seq_errors = 0;
    model_pending = 0;
    model_status = 1'b0;
    rst_n <= 1'b1;
    cfg_init_done <= 1'b1;
    @(posedge clk);
    check("after_reset_tags", fe_cfg_tags_free == 256 && !fe_cfg_irq_status);
    accepted_before = intake_count;
    cmpl_enable = 1'b1;
    read_enable = 1'b1;
    repeat (20) send_list.push_back(random_desc());
    wait_idle();
    check("after_reset_traffic", intake_count - accepted_before == 20 && intake_errors == 0 &&
          tag_errors == 0 && cqe_errors == 0 && fe_cfg_tags_free == 256);
    check("tag_sequence_after_reset", seq_errors == 0 && tag_seq_index == 20,
          $sformatf("%0d of %0d intakes out of sequence", seq_errors, tag_seq_index));

    clear_irq();
    repeat (2) @(posedge clk);
    host_fe_error <= 1'b1;
    repeat (3) @(posedge clk);
    check("ring_error_sets_irq", fe_cfg_irq_status);
    clear_irq();
    repeat (3) @(posedge clk);
    check("ring_error_level_no_repeat", !fe_cfg_irq_status);
    check("irq_model_after_error", irq_errors == 0, $sformatf("%0d irq mismatches", irq_errors));

    $display("verdicts: %0d accepted, %0d invalid, %0d offline", verdict_seen[V_ACCEPT],
             verdict_seen[V_INVALID], verdict_seen[V_OFFLINE]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS pnf_fe");
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
