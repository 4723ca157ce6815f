module tb_pnf_dmover;
  import pnf_pkg::*;

  localparam int unsigned NUM_CH = 8;
  localparam int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH;
  localparam int unsigned NEVER = 99;
  localparam int unsigned ERROR_BIT = 40;
  localparam logic [63:0] HOST_BASE = 64'h0000_0010_0000_0000;

  typedef struct {
    int unsigned addr;
    int unsigned len;
  } sg_entry_t;

  // one command of the plan
  typedef struct {
    logic                 is_program;
    logic [TAG_W-1:0]     tag;
    logic [T_LEVEL_W-1:0] t_level;
    logic [CLUN_W-1:0]    lun;
    logic [EPOCH_W-1:0]   epoch;
    logic                 sg;
    logic                 sg_bad;
    logic [63:0]          data_ptr;
    logic [63:0]          meta_ptr;
    logic [63:0]          list_ptr;
    int unsigned          sg_count;
    logic [63:0]          word_addr [512];
    int unsigned          fail_until [16];
    int unsigned          corrected [16];
    int unsigned          retry_len;
    int unsigned          soft_len;
    logic [15:0]          soft_fix;
    int                   abort_after;
    int unsigned          abort_pass;
    logic                 host_error;
  } cmd_t;

  logic clk;
  logic rst_n;

  // dut ports
  logic            sched_dmover_assign_valid;
  logic            dmover_sched_assign_ready;
  pnf_buf_assign_t sched_dmover_assign;
  logic            dmover_sched_staged_valid;
  logic            sched_dmover_staged_ready;
  pnf_buf_event_t  dmover_sched_staged;
  logic            dmover_sched_release_valid;
  logic            sched_dmover_release_ready;
  pnf_buf_event_t  dmover_sched_release;
  logic            [NUM_CH-1:0] seq_dmover_evt_valid;
  logic            [NUM_CH-1:0] dmover_seq_evt_ready;
  pnf_seq_dm_evt_t [NUM_CH-1:0] seq_dmover_evt;
  logic             dmover_fe_desc_valid;
  logic             fe_dmover_desc_ready;
  logic [TAG_W-1:0] dmover_fe_desc_tag;
  logic             fe_dmover_desc_rvalid;
  pnf_desc_t        fe_dmover_desc;
  logic         dmover_enc_job_valid;
  logic         enc_dmover_job_ready;
  pnf_ecc_job_t dmover_enc_job;
  logic         enc_dmover_done_valid;
  logic         dmover_enc_done_ready;
  pnf_ecc_job_t enc_dmover_done;
  logic            dmover_dec_job_valid;
  logic            dec_dmover_job_ready;
  pnf_ecc_job_t    dmover_dec_job;
  logic            dec_dmover_result_valid;
  logic            dmover_dec_result_ready;
  pnf_dec_result_t dec_dmover_result;
  logic             dmover_ldpc_job_valid;
  logic             ldpc_dmover_job_ready;
  pnf_ldpc_job_t    dmover_ldpc_job;
  logic             ldpc_dmover_result_valid;
  logic             dmover_ldpc_result_ready;
  pnf_ldpc_result_t ldpc_dmover_result;
  pnf_ldpc_cfg_t    [NUM_CH-1:0][1:0] cfg_ch_ldpc;
  logic             dmover_rrm_page_valid;
  logic             rrm_dmover_page_ready;
  pnf_page_result_t dmover_rrm_page;
  logic             rrm_dmover_final_valid;
  logic             dmover_rrm_final_ready;
  pnf_read_final_t  rrm_dmover_final;
  logic      dmover_cmpl_valid;
  logic      cmpl_dmover_ready;
  pnf_done_t dmover_cmpl_done;
  logic          [NUM_CH-1:0]                dmover_pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_dmover_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                dmover_pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_dmover_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dmover_rdata;
  logic            dmover_hmem_ar_valid;
  logic            hmem_dmover_ar_ready;
  pnf_hmem_req_t   dmover_hmem_ar;
  logic            hmem_dmover_r_valid;
  logic            dmover_hmem_r_ready;
  pnf_hmem_rdata_t hmem_dmover_r;
  logic            dmover_hmem_aw_valid;
  logic            hmem_dmover_aw_ready;
  pnf_hmem_req_t   dmover_hmem_aw;
  logic            dmover_hmem_w_valid;
  logic            hmem_dmover_w_ready;
  pnf_hmem_wdata_t dmover_hmem_w;
  logic            hmem_dmover_b_valid;
  logic            dmover_hmem_b_ready;
  pnf_hmem_wresp_t hmem_dmover_b;

  // other page buffer ports
  logic          [NUM_CH-1:0]                seq_pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_seq_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                seq_pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_seq_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_seq_rdata;
  logic          [NUM_CH-1:0]                dec_pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_dec_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                dec_pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_dec_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dec_rdata;
  logic          [NUM_CH-1:0]                enc_pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_enc_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                enc_pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_enc_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_enc_rdata;

  pnf_dmover #(
    .NUM_CH(NUM_CH)
  ) dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sched_dmover_assign_valid (sched_dmover_assign_valid),
    .dmover_sched_assign_ready (dmover_sched_assign_ready),
    .sched_dmover_assign       (sched_dmover_assign),
    .dmover_sched_staged_valid (dmover_sched_staged_valid),
    .sched_dmover_staged_ready (sched_dmover_staged_ready),
    .dmover_sched_staged       (dmover_sched_staged),
    .dmover_sched_release_valid(dmover_sched_release_valid),
    .sched_dmover_release_ready(sched_dmover_release_ready),
    .dmover_sched_release      (dmover_sched_release),
    .seq_dmover_evt_valid      (seq_dmover_evt_valid),
    .dmover_seq_evt_ready      (dmover_seq_evt_ready),
    .seq_dmover_evt            (seq_dmover_evt),
    .dmover_fe_desc_valid      (dmover_fe_desc_valid),
    .fe_dmover_desc_ready      (fe_dmover_desc_ready),
    .dmover_fe_desc_tag        (dmover_fe_desc_tag),
    .fe_dmover_desc_rvalid     (fe_dmover_desc_rvalid),
    .fe_dmover_desc            (fe_dmover_desc),
    .dmover_enc_job_valid      (dmover_enc_job_valid),
    .enc_dmover_job_ready      (enc_dmover_job_ready),
    .dmover_enc_job            (dmover_enc_job),
    .enc_dmover_done_valid     (enc_dmover_done_valid),
    .dmover_enc_done_ready     (dmover_enc_done_ready),
    .enc_dmover_done           (enc_dmover_done),
    .dmover_dec_job_valid      (dmover_dec_job_valid),
    .dec_dmover_job_ready      (dec_dmover_job_ready),
    .dmover_dec_job            (dmover_dec_job),
    .dec_dmover_result_valid   (dec_dmover_result_valid),
    .dmover_dec_result_ready   (dmover_dec_result_ready),
    .dec_dmover_result         (dec_dmover_result),
    .dmover_ldpc_job_valid     (dmover_ldpc_job_valid),
    .ldpc_dmover_job_ready     (ldpc_dmover_job_ready),
    .dmover_ldpc_job           (dmover_ldpc_job),
    .ldpc_dmover_result_valid  (ldpc_dmover_result_valid),
    .dmover_ldpc_result_ready  (dmover_ldpc_result_ready),
    .ldpc_dmover_result        (ldpc_dmover_result),
    .cfg_ch_ldpc               (cfg_ch_ldpc),
    .dmover_rrm_page_valid     (dmover_rrm_page_valid),
    .rrm_dmover_page_ready     (rrm_dmover_page_ready),
    .dmover_rrm_page           (dmover_rrm_page),
    .rrm_dmover_final_valid    (rrm_dmover_final_valid),
    .dmover_rrm_final_ready    (dmover_rrm_final_ready),
    .rrm_dmover_final          (rrm_dmover_final),
    .dmover_cmpl_valid         (dmover_cmpl_valid),
    .cmpl_dmover_ready         (cmpl_dmover_ready),
    .dmover_cmpl_done          (dmover_cmpl_done),
    .dmover_pbuf_valid         (dmover_pbuf_valid),
    .pbuf_dmover_ready         (pbuf_dmover_ready),
    .dmover_pbuf_req           (dmover_pbuf_req),
    .pbuf_dmover_rvalid        (pbuf_dmover_rvalid),
    .pbuf_dmover_rdata         (pbuf_dmover_rdata),
    .dmover_hmem_ar_valid      (dmover_hmem_ar_valid),
    .hmem_dmover_ar_ready      (hmem_dmover_ar_ready),
    .dmover_hmem_ar            (dmover_hmem_ar),
    .hmem_dmover_r_valid       (hmem_dmover_r_valid),
    .dmover_hmem_r_ready       (dmover_hmem_r_ready),
    .hmem_dmover_r             (hmem_dmover_r),
    .dmover_hmem_aw_valid      (dmover_hmem_aw_valid),
    .hmem_dmover_aw_ready      (hmem_dmover_aw_ready),
    .dmover_hmem_aw            (dmover_hmem_aw),
    .dmover_hmem_w_valid       (dmover_hmem_w_valid),
    .hmem_dmover_w_ready       (hmem_dmover_w_ready),
    .dmover_hmem_w             (dmover_hmem_w),
    .hmem_dmover_b_valid       (hmem_dmover_b_valid),
    .dmover_hmem_b_ready       (dmover_hmem_b_ready),
    .hmem_dmover_b             (hmem_dmover_b)
  );

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_pbuf
    pnf_pbuf u_pbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_pbuf_valid    (seq_pbuf_valid[ch]),
      .pbuf_seq_ready    (pbuf_seq_ready[ch]),
      .seq_pbuf_req      (seq_pbuf_req[ch]),
      .pbuf_seq_rvalid   (pbuf_seq_rvalid[ch]),
      .pbuf_seq_rdata    (pbuf_seq_rdata[ch]),
      .dec_pbuf_valid    (dec_pbuf_valid[ch]),
      .pbuf_dec_ready    (pbuf_dec_ready[ch]),
      .dec_pbuf_req      (dec_pbuf_req[ch]),
      .pbuf_dec_rvalid   (pbuf_dec_rvalid[ch]),
      .pbuf_dec_rdata    (pbuf_dec_rdata[ch]),
      .enc_pbuf_valid    (enc_pbuf_valid[ch]),
      .pbuf_enc_ready    (pbuf_enc_ready[ch]),
      .enc_pbuf_req      (enc_pbuf_req[ch]),
      .pbuf_enc_rvalid   (pbuf_enc_rvalid[ch]),
      .pbuf_enc_rdata    (pbuf_enc_rdata[ch]),
      .dmover_pbuf_valid (dmover_pbuf_valid[ch]),
      .pbuf_dmover_ready (pbuf_dmover_ready[ch]),
      .dmover_pbuf_req   (dmover_pbuf_req[ch]),
      .pbuf_dmover_rvalid(pbuf_dmover_rvalid[ch]),
      .pbuf_dmover_rdata (pbuf_dmover_rdata[ch])
    );
  end

  // test state
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned seed;
  int unsigned ready_percent;
  int unsigned mem_latency;
  int unsigned land_interval;
  int unsigned land_gap;
  int unsigned dec_latency_min;
  int unsigned dec_latency_max;
  int unsigned dec_read_percent;
  logic        dec_stall;
  int unsigned dec_queue_full;
  logic        desc_stall;
  int unsigned assign_wait;
  int unsigned assign_wait_max;
  logic        throughput_mode;
  logic        ldpc_mode;
  logic        soft_mode;
  int unsigned soft_loops;
  int unsigned soft_aborts;
  int unsigned soft_aborts_unlanded;
  int unsigned soft_clean;
  int unsigned soft_failed;
  int unsigned combine_jobs;
  int unsigned soft_results;
  logic        capacity_mode;
  logic        release_now;
  logic        first_access_seen;
  logic        enc_hold;
  int unsigned enc_queued;
  int unsigned enc_queued_max;

  cmd_t        cmds [$];
  cmd_t        cur [NUM_BUFS];
  logic        buf_busy [NUM_BUFS];
  int          buf_queue [NUM_BUFS][$];
  int unsigned buf_pass [NUM_BUFS];
  // soft loop of a buffer: -1 before it, k in soft step k, soft_len + 1 in the soft decode pass
  int          buf_soft_k [NUM_BUFS];
  int unsigned buf_soft_base [NUM_BUFS];
  logic [15:0] buf_soft_mask [NUM_BUFS];
  logic        buf_done_seen [NUM_BUFS];
  int unsigned buf_last_land [NUM_BUFS];
  int unsigned tail_max;
  int unsigned cmds_finished;
  int unsigned tag_to_cmd [256];
  int unsigned enc_jobs_seen [NUM_BUFS];

  logic [255:0] memory [logic [63:0]];
  logic [63:0]  next_free;

  function automatic void check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic logic [255:0] hash_word(input logic [63:0] a, input logic [63:0] b);
    logic [255:0] value;
    for (int i = 0; i < 8; i++) begin
      value[32*i +: 32] = a[31:0] * 32'h9e37_79b1 ^ (b[31:0] + 32'(i)) * 32'h85eb_ca6b
                          ^ a[63:32] ^ (b[63:32] << i);
    end
    return value;
  endfunction

  function automatic logic [255:0] host_word(input logic [63:0] word_addr);
    return memory.exists(word_addr) ? memory[word_addr] : hash_word(word_addr, 64'h55);
  endfunction

  // nand side contents of a read slot
  function automatic logic [255:0] slot_word(input logic [TAG_W-1:0] tag, input int slot, input int word);
    return hash_word(64'(tag) * 64 + 64'(slot), 64'(word) + 64'h1000);
  endfunction

  function automatic logic [255:0] parity_word(input logic [255:0] folded, input int word);
    return folded ^ hash_word(64'(word), 64'h77);
  endfunction

  // host memory allocation
  function automatic logic [63:0] alloc(input int unsigned bytes, input logic align_4k);
    logic [63:0] addr;
    addr = next_free + 64'($urandom_range(7)) * 32;
    if (align_4k) begin
      addr = (addr + 4095) & ~64'd4095;
    end
    next_free = addr + ((64'(bytes) + 31) & ~64'd31);
    return addr;
  endfunction

  function automatic cmd_t make_cmd(input logic is_program, input logic [TAG_W-1:0] tag,
                                    input logic sg, input logic sg_bad);
    cmd_t c;
    c.is_program = is_program;
    c.tag = tag;
    c.t_level = 4'($urandom_range(1, 9));
    if (ldpc_mode && ($urandom_range(2) == 0)) begin
      c.t_level = ECC_LDPC;
    end
    c.lun = CLUN_W'($urandom());
    c.epoch = EPOCH_W'($urandom());
    c.sg = sg;
    c.sg_bad = sg_bad;
    c.host_error = 1'b0;
    c.abort_after = -1;
    c.abort_pass = 0;
    c.retry_len = $urandom_range(1, 5);
    c.soft_len = 0;
    c.soft_fix = 16'($urandom());
    if (soft_mode) begin
      c.t_level = ($urandom_range(9) == 0) ? 4'($urandom_range(1, 9)) : ECC_LDPC;
      c.retry_len = $urandom_range(0, 3);
      case ($urandom_range(3))
        0: c.soft_len = 0;
        1: c.soft_len = 1;
        2: c.soft_len = SOFT_LEN_MAX;
        default: c.soft_len = $urandom_range(1, SOFT_LEN_MAX);
      endcase
      if ($urandom_range(3) == 0) c.soft_fix = '1;
    end
    c.meta_ptr = alloc(32, 1'b0);
    if (sg) begin
      int unsigned left;
      int unsigned count;
      int unsigned lens [$];
      left = 512;
      count = $urandom_range(1, 32);
      for (int i = 0; i < count - 1 && left > 1; i++) begin
        int unsigned len;
        len = $urandom_range(1, (left > 128) ? 128 : left - 1);
        if ($urandom_range(3) == 0) begin
          len = (left > 1) ? 1 : len;
        end
        lens.push_back(len);
        left -= len;
      end
      lens.push_back(left);
      c.sg_count = lens.size();
      c.list_ptr = alloc(16 * c.sg_count, 1'b0);
      c.data_ptr = c.list_ptr;
      begin
        int unsigned w;
        w = 0;
        for (int e = 0; e < lens.size(); e++) begin
          logic [63:0] base;
          logic [255:0] beat;
          int unsigned length;
          base = alloc(lens[e] * 32, 1'b0);
          length = lens[e] * 32;
          if (sg_bad && e == 0) begin
            length = length + 32;
          end
          beat = host_word((c.list_ptr >> 5) + 64'(e / 2));
          beat[128*(e%2) +: 128] = {32'd0, 32'(length), base};
          memory[(c.list_ptr >> 5) + 64'(e / 2)] = beat;
          for (int i = 0; i < int'(lens[e]); i++) begin
            c.word_addr[w] = (base >> 5) + 64'(i);
            w++;
          end
        end
      end
    end else begin
      c.sg_count = 0;
      c.data_ptr = alloc(16384, $urandom_range(1) == 0);
      for (int w = 0; w < 512; w++) begin
        c.word_addr[w] = (c.data_ptr >> 5) + 64'(w);
      end
    end
    for (int s = 0; s < 16; s++) begin
      int unsigned roll;
      roll = $urandom_range(99);
      c.fail_until[s] = (roll < 80) ? 0 : (roll < 95) ? $urandom_range(1, 4) : NEVER;
      c.corrected[s] = $urandom_range(0, 72);
      if (c.t_level == ECC_LDPC) begin
        c.corrected[s] = $urandom_range(0, 400);
      end
    end
    return c;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !dut.dec_push_ready) dec_queue_full++;
    if (rst_n && sched_dmover_assign_valid && !dmover_sched_assign_ready) begin
      assign_wait <= assign_wait + 1;
      if (assign_wait + 1 > assign_wait_max) assign_wait_max <= assign_wait + 1;
    end else begin
      assign_wait <= 0;
    end
  end

  // one pass of a read landing its slots
  typedef struct {
    int          buf_index;
    logic [15:0] slots;
    int unsigned pass;
    int          abort_after;
    logic        soft_step;
    logic        strobe0;
  } land_job_t;

  // scheduler: assignments
  int assign_queue [$];

  // the sequencer starts a read only after the data mover has taken its
  // assignment, as the scheduler reserves the buffer before dispatch
  land_job_t   first_land [NUM_BUFS];
  logic        first_land_valid [NUM_BUFS];

  function automatic pnf_buf_assign_t assign_of(input int b);
    return '{
      ch: CH_W'(b >> 1),
      buf_id: 1'(b),
      tag: cur[b].tag,
      is_program: cur[b].is_program,
      t_level: cur[b].t_level,
      lun: cur[b].lun,
      epoch: cur[b].epoch
    };
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_dmover_assign_valid <= 1'b0;
      // offered in the clock in which reset ends
      if (release_now && assign_queue.size() != 0) begin
        sched_dmover_assign_valid <= 1'b1;
        sched_dmover_assign <= assign_of(assign_queue.pop_front());
      end
    end else begin
      if (sched_dmover_assign_valid && dmover_sched_assign_ready) begin
        int b;
        b = {sched_dmover_assign.ch, sched_dmover_assign.buf_id};
        sched_dmover_assign_valid <= 1'b0;
        if (first_land_valid[b]) begin
          land_queue[b >> 1].push_back(first_land[b]);
          first_land_valid[b] = 1'b0;
        end
      end
      if ((!sched_dmover_assign_valid || dmover_sched_assign_ready) && assign_queue.size() != 0) begin
        sched_dmover_assign_valid <= 1'b1;
        sched_dmover_assign <= assign_of(assign_queue.pop_front());
      end
    end
  end

  // descriptor reads
  logic [1:0]       desc_pipe;
  logic [TAG_W-1:0] desc_tag_pipe [2];

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_dmover_desc_ready <= 1'b0;
      fe_dmover_desc_rvalid <= 1'b0;
      desc_pipe <= '0;
    end else begin
      fe_dmover_desc_ready <= !desc_stall && ($urandom_range(99) < 60);
      desc_pipe <= {desc_pipe[0], dmover_fe_desc_valid && fe_dmover_desc_ready};
      desc_tag_pipe[0] <= dmover_fe_desc_tag;
      desc_tag_pipe[1] <= desc_tag_pipe[0];
      fe_dmover_desc_rvalid <= 1'b0;
      if (desc_pipe[0]) begin
        cmd_t c;
        pnf_desc_t d;
        c = cmds[tag_to_cmd[desc_tag_pipe[0]]];
        d = '0;
        d.opcode = c.is_program ? OPC_PROGRAM : OPC_READ;
        d.flags[FLAG_SG] = c.sg;
        d.t_level = c.t_level;
        d.data_ptr = c.data_ptr;
        d.meta_ptr = c.meta_ptr;
        d.sg_count = 8'(c.sg_count);
        fe_dmover_desc_rvalid <= 1'b1;
        fe_dmover_desc <= d;
      end
    end
  end

  // sequencer: slot landing per channel
  land_job_t   land_queue [NUM_CH][$];
  logic        land_active [NUM_CH];
  land_job_t   land_job [NUM_CH];
  int unsigned land_slot [NUM_CH];
  int unsigned land_word [NUM_CH];
  int unsigned land_wait [NUM_CH];
  int unsigned land_count [NUM_CH];
  pnf_seq_dm_evt_t evt_queue [NUM_CH][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_pbuf_valid <= '0;
      seq_dmover_evt_valid <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        land_active[ch] = 1'b0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        // events
        if (seq_dmover_evt_valid[ch] && dmover_seq_evt_ready[ch]) begin
          seq_dmover_evt_valid[ch] <= 1'b0;
        end
        if ((!seq_dmover_evt_valid[ch] || dmover_seq_evt_ready[ch]) && evt_queue[ch].size() != 0) begin
          seq_dmover_evt_valid[ch] <= 1'b1;
          seq_dmover_evt[ch] <= evt_queue[ch].pop_front();
        end

        // nand writes
        if (seq_pbuf_valid[ch] && pbuf_seq_ready[ch]) begin
          seq_pbuf_valid[ch] <= 1'b0;
        end
        if (!land_active[ch] && land_queue[ch].size() != 0) begin
          land_job[ch] = land_queue[ch].pop_front();
          land_active[ch] = 1'b1;
          land_slot[ch] = 0;
          land_word[ch] = 0;
          land_wait[ch] = throughput_mode ? land_gap : $urandom_range(10, 60);
          land_count[ch] = 0;
          while (land_slot[ch] < 16 && !land_job[ch].slots[land_slot[ch]]) begin
            land_slot[ch]++;
          end
        end
        if (land_active[ch] && !(seq_pbuf_valid[ch] && !pbuf_seq_ready[ch])) begin
          if (land_wait[ch] != 0) begin
            land_wait[ch]--;
          end else if (land_job[ch].abort_after >= 0 && int'(land_count[ch]) == land_job[ch].abort_after) begin
            pnf_seq_dm_evt_t evt;
            evt.kind = DM_DOUT_ABORT;
            evt.status = ($urandom_range(1) == 0) ? ST_TIMEOUT : ST_ABORTED_BY_RESET;
            evt.tag = cur[land_job[ch].buf_index].tag;
            evt.buf_id = 1'(land_job[ch].buf_index);
            evt.slot = '0;
            evt.soft_step = land_job[ch].soft_step;
            evt.strobe0 = land_job[ch].soft_step && land_job[ch].strobe0;
            evt_queue[ch].push_back(evt);
            if (land_job[ch].soft_step) begin
              soft_aborts++;
              if (land_count[ch] == 0) soft_aborts_unlanded++;
            end
            land_active[ch] = 1'b0;
          end else begin
            int b;
            int s;
            int w;
            logic [255:0] data;
            cmd_t c;
            b = land_job[ch].buf_index;
            s = land_slot[ch];
            w = land_word[ch];
            c = cur[b];
            data = slot_word(c.tag, s, w);
            if (w == 32) begin
              data[255:16] = hash_word(64'(c.tag), 64'(s))[255:16];
            end
            if (c.fail_until[s] > land_job[ch].pass && w == 5) begin
              data = ~data;
            end else if (c.corrected[s] != 0 && w == 3) begin
              data[7:0] = ~data[7:0];
            end
            seq_pbuf_valid[ch] <= 1'b1;
            seq_pbuf_req[ch] <= '{we: 1'b1, buf_id: 1'(b), addr: BUF_ADDR_W'(36 * s + w), wdata: data};
            land_wait[ch] = land_interval - 1;
            land_word[ch]++;
            if (land_word[ch] == 36) begin
              pnf_seq_dm_evt_t evt;
              evt.kind = DM_SLOT_LANDED;
              evt.status = ST_SUCCESS;
              evt.tag = c.tag;
              evt.buf_id = 1'(b);
              evt.slot = SLOT_W'(s);
              evt.soft_step = land_job[ch].soft_step;
              evt.strobe0 = land_job[ch].strobe0;
              evt_queue[ch].push_back(evt);
              buf_last_land[b] = cycle;
              land_count[ch]++;
              land_word[ch] = 0;
              land_slot[ch]++;
              while (land_slot[ch] < 16 && !land_job[ch].slots[land_slot[ch]]) begin
                land_slot[ch]++;
              end
              if (land_slot[ch] >= 16) begin
                land_active[ch] = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // decoder pool: four decoders, jobs oldest first
  typedef struct {
    pnf_ecc_job_t job;
    int unsigned  due;
    int unsigned  start;
  } dec_work_t;

  dec_work_t       dec_busy [$];
  pnf_dec_result_t dec_results [$];
  pnf_pbuf_req_t   dec_writes [NUM_CH][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_dmover_job_ready <= 1'b0;
      dec_dmover_result_valid <= 1'b0;
      dec_pbuf_valid <= '0;
    end else begin
      if (dmover_dec_job_valid && dec_dmover_job_ready) begin
        dec_work_t work;
        int b;
        work.job = dmover_dec_job;
        work.due = cycle + $urandom_range(dec_latency_min, dec_latency_max);
        work.start = cycle;
        b = {dmover_dec_job.ch, dmover_dec_job.buf_id};
        check(buf_busy[b] && !cur[b].is_program, "decoder job for a read buffer");
        check(dmover_dec_job.t_level == cur[b].t_level, "decoder job t level");
        dec_busy.push_back(work);
      end
      // four decoders of three stages each hold up to twelve slots
      dec_dmover_job_ready <= !dec_stall &&
          (dec_busy.size() + (dmover_dec_job_valid && dec_dmover_job_ready ? 1 : 0)) < 12;

      // finished decodes correct the slot in place
      for (int i = 0; i < dec_busy.size(); i++) begin
        if (dec_busy[i].due <= cycle) begin
          pnf_ecc_job_t job;
          pnf_dec_result_t result;
          int b;
          int s;
          cmd_t c;
          job = dec_busy[i].job;
          b = {job.ch, job.buf_id};
          s = job.slot;
          c = cur[b];
          result.ch = job.ch;
          result.buf_id = job.buf_id;
          result.slot = job.slot;
          if (c.fail_until[s] > buf_pass[b]) begin
            result.fail = 1'b1;
            result.corrected = '0;
          end else begin
            result.fail = 1'b0;
            result.corrected = NERR_W'(c.corrected[s]);
            if (c.corrected[s] != 0) begin
              dec_writes[job.ch].push_back('{we: 1'b1, buf_id: job.buf_id, addr: BUF_ADDR_W'(36 * s + 3),
                                              wdata: slot_word(c.tag, s, 3)});
            end
            if (c.fail_until[s] != 0) begin
              dec_writes[job.ch].push_back('{we: 1'b1, buf_id: job.buf_id, addr: BUF_ADDR_W'(36 * s + 5),
                                              wdata: slot_word(c.tag, s, 5)});
            end
          end
          dec_busy[i].due = 32'hffff_ffff;
          dec_results.push_back(result);
        end
      end

      // a result goes out once its corrections are in the buffer
      if (dec_dmover_result_valid && dmover_dec_result_ready) begin
        dec_dmover_result_valid <= 1'b0;
      end
      if ((!dec_dmover_result_valid || dmover_dec_result_ready) && dec_results.size() != 0
          && dec_writes[dec_results[0].ch].size() == 0 && !dec_pbuf_valid[dec_results[0].ch]) begin
        pnf_dec_result_t result;
        result = dec_results.pop_front();
        dec_dmover_result_valid <= 1'b1;
        dec_dmover_result <= result;
        for (int i = 0; i < dec_busy.size(); i++) begin
          if (dec_busy[i].due == 32'hffff_ffff && dec_busy[i].job.ch == result.ch
              && dec_busy[i].job.buf_id == result.buf_id && dec_busy[i].job.slot == result.slot) begin
            dec_busy.delete(i);
            break;
          end
        end
      end

      // decoder port: corrections, otherwise reads that compete with the host side
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!(dec_pbuf_valid[ch] && !pbuf_dec_ready[ch])) begin
          dec_pbuf_valid[ch] <= 1'b0;
          if (dec_writes[ch].size() != 0) begin
            dec_pbuf_valid[ch] <= 1'b1;
            dec_pbuf_req[ch] <= dec_writes[ch].pop_front();
          end else if ((!throughput_mode || capacity_mode) && $urandom_range(99) < dec_read_percent) begin
            dec_pbuf_valid[ch] <= 1'b1;
            dec_pbuf_req[ch] <= '{we: 1'b0, buf_id: 1'($urandom()), addr: BUF_ADDR_W'($urandom_range(575)), wdata: '0};
          end else if (throughput_mode && !capacity_mode && (cycle % 4 == 0)) begin
            // syndrome reads, one word per four clocks in the first 144 clocks of a job
            foreach (dec_busy[i]) begin
              if (dec_busy[i].job.ch == CH_W'(ch) && dec_busy[i].due != 32'hffff_ffff
                  && cycle < dec_busy[i].start + 144) begin
                dec_pbuf_valid[ch] <= 1'b1;
                dec_pbuf_req[ch] <= '{we: 1'b0, buf_id: dec_busy[i].job.buf_id,
                                      addr: BUF_ADDR_W'(36 * int'(dec_busy[i].job.slot)
                                                        + int'((cycle - dec_busy[i].start) / 4)),
                                      wdata: '0};
                break;
              end
            end
          end
        end
      end
    end
  end

  // ldpc pool: hard jobs only, with the iteration count a function of tag, slot and pass
  function automatic int unsigned ldpc_iterations(input cmd_t c, input int unsigned slot,
                                                  input int unsigned pass);
    return ((int'(c.tag) * 7 + slot * 3 + pass * 5) % 40) + 1;
  endfunction

  // the slots decoded in a pass, every slot in the first and the failed ones after
  function automatic logic [15:0] pass_slots(input cmd_t c, input int unsigned pass);
    return (pass == 0) ? 16'hffff : fail_map_at(c, pass - 1);
  endfunction

  function automatic int unsigned most_iterations(input cmd_t c, input logic [15:0] slots,
                                                  input int unsigned pass);
    int unsigned most;
    most = 0;
    for (int s = 0; s < 16; s++) begin
      if (slots[s] && ldpc_iterations(c, s, pass) > most) begin
        most = ldpc_iterations(c, s, pass);
      end
    end
    return most;
  endfunction

  function automatic logic [31:0] expected_info(input cmd_t c, input int unsigned pass, input int b);
    logic [31:0] info;
    logic [15:0] slots;
    info = '0;
    info[3:0] = c.t_level;
    slots = pass_slots(c, pass);
    if (buf_soft_k[b] >= 0) begin
      slots = buf_soft_mask[b];
      info[16] = 1'b1;
    end
    if (c.t_level == ECC_LDPC) begin
      info[13:8] = 6'(most_iterations(c, slots, pass));
    end
    return info;
  endfunction

  // A stopped read reports its last complete decode pass. Soft steps only combine, so inside a soft
  // loop that is the pass before the loop, and a read stopped in its first pass has none.
  function automatic logic [31:0] expected_stop_info(input cmd_t c, input int b);
    logic [31:0] info;
    int unsigned pass;
    info = '0;
    info[3:0] = c.t_level;
    if (c.t_level == ECC_LDPC && (buf_soft_k[b] >= 0 || c.abort_pass != 0)) begin
      pass = (buf_soft_k[b] >= 0) ? buf_soft_base[b] : c.abort_pass - 1;
      info[13:8] = 6'(most_iterations(c, pass_slots(c, pass), pass));
    end
    return info;
  endfunction

  typedef struct {
    pnf_ldpc_job_t job;
    int unsigned   due;
  } ldpc_work_t;

  ldpc_work_t       ldpc_busy [$];
  pnf_ldpc_result_t ldpc_results [$];
  int unsigned      ldpc_jobs;

  always @(posedge clk) begin
    if (!rst_n) begin
      ldpc_dmover_job_ready <= 1'b0;
      ldpc_dmover_result_valid <= 1'b0;
    end else begin
      if (dmover_ldpc_job_valid && ldpc_dmover_job_ready) begin
        ldpc_work_t work;
        int b;
        pnf_ldpc_cfg_t settings;
        work.job = dmover_ldpc_job;
        work.due = cycle + $urandom_range(dec_latency_min, dec_latency_max);
        b = {dmover_ldpc_job.ch, dmover_ldpc_job.buf_id};
        settings = cfg_ch_ldpc[dmover_ldpc_job.ch][cur[b].epoch[0]];
        check(buf_busy[b] && !cur[b].is_program, "ldpc job for a read buffer");
        check(cur[b].t_level == ECC_LDPC, "ldpc job for an ldpc read");
        if (buf_soft_k[b] >= 0) begin
          // a slot of a soft step goes to the soft store as a combine job with no settings
          check(dmover_ldpc_job.kind == LDPC_COMBINE && dmover_ldpc_job.strobe0 == (buf_soft_k[b] == 0)
                && dmover_ldpc_job.hard_mag == '0 && dmover_ldpc_job.iter_limit == '0
                && dmover_ldpc_job.soft_mag == '0,
                $sformatf("combine job kind %0d strobe0 %0d in soft step %0d", dmover_ldpc_job.kind,
                          dmover_ldpc_job.strobe0, buf_soft_k[b]));
          check(buf_soft_mask[b][dmover_ldpc_job.slot], "combine job for a slot of the soft loop");
          combine_jobs++;
        end else begin
          check(dmover_ldpc_job.kind == ((buf_pass[b] == 0) ? LDPC_FIRST : LDPC_RETRY),
                $sformatf("ldpc job kind %0d in pass %0d", dmover_ldpc_job.kind, buf_pass[b]));
          check(dmover_ldpc_job.hard_mag == settings.hard_mag
                && dmover_ldpc_job.iter_limit == settings.hard_iter_limit && !dmover_ldpc_job.strobe0,
                "ldpc job settings of the epoch's bank");
        end
        ldpc_busy.push_back(work);
        ldpc_jobs++;
      end
      ldpc_dmover_job_ready <= !dec_stall &&
          (ldpc_busy.size() + (dmover_ldpc_job_valid && ldpc_dmover_job_ready ? 1 : 0)) < 8;

      for (int i = 0; i < ldpc_busy.size(); i++) begin
        if (ldpc_busy[i].due <= cycle) begin
          pnf_ldpc_job_t job;
          pnf_ldpc_result_t result;
          int b;
          int s;
          cmd_t c;
          job = ldpc_busy[i].job;
          b = {job.ch, job.buf_id};
          s = job.slot;
          c = cur[b];
          result.ch = job.ch;
          result.buf_id = job.buf_id;
          result.slot = job.slot;
          result.kind = job.kind;
          result.iterations = 6'(ldpc_iterations(c, s, buf_pass[b]));
          if (job.kind == LDPC_COMBINE) begin
            result.fail = 1'b1;
            result.iterations = '0;
            result.corrected = '0;
          end else if (c.fail_until[s] > buf_pass[b]) begin
            result.fail = 1'b1;
            result.corrected = '0;
          end else begin
            result.fail = 1'b0;
            result.corrected = LDPC_CORR_W'(c.corrected[s]);
            if (c.corrected[s] != 0) begin
              dec_writes[job.ch].push_back('{we: 1'b1, buf_id: job.buf_id, addr: BUF_ADDR_W'(36 * s + 3),
                                              wdata: slot_word(c.tag, s, 3)});
            end
            if (c.fail_until[s] != 0) begin
              dec_writes[job.ch].push_back('{we: 1'b1, buf_id: job.buf_id, addr: BUF_ADDR_W'(36 * s + 5),
                                              wdata: slot_word(c.tag, s, 5)});
            end
          end
          ldpc_busy.delete(i);
          ldpc_results.push_back(result);
          break;
        end
      end

      if (ldpc_dmover_result_valid && dmover_ldpc_result_ready) begin
        ldpc_dmover_result_valid <= 1'b0;
      end
      if ((!ldpc_dmover_result_valid || dmover_ldpc_result_ready) && ldpc_results.size() != 0
          && dec_writes[ldpc_results[0].ch].size() == 0 && !dec_pbuf_valid[ldpc_results[0].ch]) begin
        ldpc_dmover_result_valid <= 1'b1;
        ldpc_dmover_result <= ldpc_results.pop_front();
      end
    end
  end

  // encoder pool: two encoders that read words 0 to 32 and write 33 to 35
  typedef struct {
    logic         active;
    pnf_ecc_job_t job;
    int unsigned  issued;
    int unsigned  returned;
    logic [255:0] folded;
    int unsigned  written;
  } enc_work_t;

  enc_work_t     enc_unit [2];
  pnf_ecc_job_t  enc_job_queue [$];
  pnf_ecc_job_t  enc_done_queue [$];
  int            enc_port_owner [NUM_CH];

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_dmover_job_ready <= 1'b0;
      enc_dmover_done_valid <= 1'b0;
      enc_pbuf_valid <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        enc_port_owner[ch] = -1;
      end
      for (int e = 0; e < 2; e++) begin
        enc_unit[e].active = 1'b0;
      end
    end else begin
      if (dmover_enc_job_valid && enc_dmover_job_ready) begin
        int b;
        b = {dmover_enc_job.ch, dmover_enc_job.buf_id};
        check(buf_busy[b] && cur[b].is_program, "encoder job for a program buffer");
        check(dmover_enc_job.t_level == cur[b].t_level, "encoder job t level");
        enc_jobs_seen[b]++;
        enc_job_queue.push_back(dmover_enc_job);
      end
      enc_dmover_job_ready <= !enc_hold && (enc_job_queue.size() < 2) && ($urandom_range(99) < 80);

      for (int e = 0; e < 2; e++) begin
        if (!enc_unit[e].active && enc_job_queue.size() != 0) begin
          enc_unit[e].active = 1'b1;
          enc_unit[e].job = enc_job_queue.pop_front();
          enc_unit[e].issued = 0;
          enc_unit[e].returned = 0;
          enc_unit[e].folded = '0;
          enc_unit[e].written = 0;
        end
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (pbuf_enc_rvalid[ch] && enc_port_owner[ch] >= 0) begin
          enc_unit[enc_port_owner[ch]].folded = enc_unit[enc_port_owner[ch]].folded ^ pbuf_enc_rdata[ch];
          enc_unit[enc_port_owner[ch]].returned++;
        end
        if (enc_pbuf_valid[ch] && pbuf_enc_ready[ch]) begin
          enc_pbuf_valid[ch] <= 1'b0;
        end
      end

      for (int e = 0; e < 2; e++) begin
        int ch;
        int s;
        ch = enc_unit[e].job.ch;
        s = enc_unit[e].job.slot;
        if (enc_unit[e].active && enc_port_owner[ch] == -1) begin
          enc_port_owner[ch] = e;
        end
        if (enc_unit[e].active && enc_port_owner[ch] == e && !(enc_pbuf_valid[ch] && !pbuf_enc_ready[ch])) begin
          if (enc_unit[e].issued < 33) begin
            enc_pbuf_valid[ch] <= 1'b1;
            enc_pbuf_req[ch] <= '{we: 1'b0, buf_id: enc_unit[e].job.buf_id,
                                  addr: BUF_ADDR_W'(36 * s + int'(enc_unit[e].issued)), wdata: '0};
            enc_unit[e].issued++;
          end else if (enc_unit[e].returned == 33 && enc_unit[e].written < 3) begin
            enc_pbuf_valid[ch] <= 1'b1;
            enc_pbuf_req[ch] <= '{we: 1'b1, buf_id: enc_unit[e].job.buf_id,
                                  addr: BUF_ADDR_W'(36 * s + 33 + int'(enc_unit[e].written)),
                                  wdata: parity_word(enc_unit[e].folded, 33 + int'(enc_unit[e].written))};
            enc_unit[e].written++;
          end else if (enc_unit[e].written == 3 && !enc_pbuf_valid[ch]) begin
            enc_done_queue.push_back(enc_unit[e].job);
            enc_unit[e].active = 1'b0;
            enc_port_owner[ch] = -1;
          end
        end
      end

      if (enc_dmover_done_valid && dmover_enc_done_ready) begin
        enc_dmover_done_valid <= 1'b0;
      end
      if ((!enc_dmover_done_valid || dmover_enc_done_ready) && enc_done_queue.size() != 0) begin
        enc_dmover_done_valid <= 1'b1;
        enc_dmover_done <= enc_done_queue.pop_front();
      end
    end
  end

  // recovery manager model
  pnf_read_final_t final_queue [$];
  int unsigned     final_due [$];

  function automatic logic [15:0] fail_map_at(input cmd_t c, input int unsigned pass);
    logic [15:0] map;
    for (int s = 0; s < 16; s++) begin
      map[s] = c.fail_until[s] > pass;
    end
    return map;
  endfunction

  // failed slots of a buffer's current pass: every slot of a soft step fails, and the soft decode
  // recovers the command's soft_fix slots
  function automatic logic [15:0] fail_map_of(input int b);
    if (buf_soft_k[b] < 0) begin
      return fail_map_at(cur[b], buf_pass[b]);
    end else if (buf_soft_k[b] <= int'(cur[b].soft_len)) begin
      return buf_soft_mask[b];
    end
    return buf_soft_mask[b] & ~cur[b].soft_fix;
  endfunction

  // soft store: one soft job per slot of the loop, in slot order, each writing the slot's message
  // words before its result, the decoded data on success and the center read on failure
  task automatic soft_decode(input int b);
    cmd_t c;
    c = cur[b];
    for (int s = 0; s < 16; s++) begin
      if (buf_soft_mask[b][s]) begin
        pnf_ldpc_result_t result;
        for (int w = 0; w < 33; w++) begin
          logic [255:0] data;
          data = slot_word(c.tag, s, w);
          if (w == 32) begin
            data[255:16] = hash_word(64'(c.tag), 64'(s))[255:16];
          end
          if (!c.soft_fix[s] && w == 5) begin
            data = ~data;
          end
          dec_writes[b >> 1].push_back('{we: 1'b1, buf_id: 1'(b), addr: BUF_ADDR_W'(36 * s + w), wdata: data});
        end
        result.ch = CH_W'(b >> 1);
        result.buf_id = 1'(b);
        result.slot = SLOT_W'(s);
        result.kind = LDPC_SOFT;
        result.fail = !c.soft_fix[s];
        result.iterations = 6'(ldpc_iterations(c, s, buf_pass[b]));
        result.corrected = c.soft_fix[s] ? LDPC_CORR_W'(c.corrected[s]) : '0;
        ldpc_results.push_back(result);
        soft_results++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rrm_dmover_page_ready <= 1'b0;
      rrm_dmover_final_valid <= 1'b0;
    end else begin
      if (dmover_rrm_page_valid && rrm_dmover_page_ready) begin
        pnf_page_result_t page;
        int b;
        cmd_t c;
        logic [15:0] expected_fail;
        page = dmover_rrm_page;
        b = {page.ch, page.buf_id};
        c = cur[b];
        expected_fail = fail_map_of(b);
        check(buf_busy[b] && !c.is_program, "page result for a read buffer");
        check(page.tag == c.tag && page.lun == c.lun && page.epoch == c.epoch, "page result context");
        check(page.retry_step == RETRY_STEP_W'(buf_pass[b]), $sformatf("page result step %0d, expected %0d", page.retry_step, buf_pass[b]));
        check(page.fail_map == expected_fail, $sformatf("page fail map %h, expected %h", page.fail_map, expected_fail));
        check(page.ldpc == (c.t_level == ECC_LDPC), "page result code");
        check(c.abort_after < 0 || buf_pass[b] < c.abort_pass, "no page result after an abort");
        if (buf_soft_k[b] > int'(c.soft_len)) begin
          // the soft decode pass ends the loop
          final_queue.push_back('{ch: page.ch, buf_id: page.buf_id, tag: page.tag,
                                  retry_steps: (RETRY_STEP_W + 1)'(buf_soft_base[b]), fail_map: page.fail_map,
                                  soft_done: 1'b1});
          final_due.push_back(cycle + $urandom_range(2, 30));
          if (page.fail_map == '0) soft_clean++;
          else soft_failed++;
        end else if (buf_soft_k[b] == int'(c.soft_len)) begin
          buf_pass[b]++;
          buf_soft_k[b]++;
          soft_decode(b);
        end else if (page.fail_map != '0 && (buf_soft_k[b] >= 0 || (buf_pass[b] >= c.retry_len
                                                                    && page.ldpc && c.soft_len != 0))) begin
          land_job_t job;
          if (buf_soft_k[b] < 0) begin
            buf_soft_base[b] = buf_pass[b];
            buf_soft_mask[b] = page.fail_map;
            soft_loops++;
          end
          buf_pass[b]++;
          buf_soft_k[b]++;
          job.buf_index = b;
          job.slots = buf_soft_mask[b];
          job.pass = buf_pass[b];
          job.abort_after = (buf_pass[b] == c.abort_pass) ? c.abort_after : -1;
          job.soft_step = 1'b1;
          job.strobe0 = (buf_soft_k[b] == 0);
          land_queue[page.ch].push_back(job);
        end else if (page.fail_map == '0 || buf_pass[b] >= c.retry_len) begin
          final_queue.push_back('{ch: page.ch, buf_id: page.buf_id, tag: page.tag,
                                  retry_steps: (RETRY_STEP_W + 1)'(buf_pass[b]), fail_map: page.fail_map, soft_done: 1'b0});
          final_due.push_back(cycle + $urandom_range(2, 30));
        end else begin
          land_job_t job;
          buf_pass[b]++;
          job.buf_index = b;
          job.slots = page.fail_map;
          job.pass = buf_pass[b];
          job.abort_after = (buf_pass[b] == c.abort_pass) ? c.abort_after : -1;
          job.soft_step = 1'b0;
          job.strobe0 = 1'b0;
          land_queue[page.ch].push_back(job);
        end
      end
      rrm_dmover_page_ready <= ($urandom_range(99) < 50);

      if (rrm_dmover_final_valid && dmover_rrm_final_ready) begin
        rrm_dmover_final_valid <= 1'b0;
      end
      if ((!rrm_dmover_final_valid || dmover_rrm_final_ready) && final_queue.size() != 0
          && final_due[0] <= cycle) begin
        rrm_dmover_final_valid <= 1'b1;
        rrm_dmover_final <= final_queue.pop_front();
        void'(final_due.pop_front());
      end
    end
  end

  // completion unit and scheduler
  function automatic void check_read_data(input int b);
    cmd_t c;
    logic [15:0] fail;
    logic [255:0] meta_expected;
    c = cur[b];
    fail = fail_map_of(b);
    for (int s = 0; s < 16; s++) begin
      for (int w = 0; w < 32; w++) begin
        logic [63:0] addr;
        addr = c.word_addr[32 * s + w];
        if (fail[s] || c.sg_bad) begin
          check(!memory.exists(addr) || memory[addr] == hash_word(addr, 64'h55),
                $sformatf("tag %0d slot %0d left alone", c.tag, s));
        end else begin
          check(memory.exists(addr) && memory[addr] == slot_word(c.tag, s, w),
                $sformatf("tag %0d slot %0d word %0d in host memory", c.tag, s, w));
        end
      end
      meta_expected[16*s +: 16] = slot_word(c.tag, s, 32)[15:0];
    end
    if (!c.sg_bad) begin
      check(memory.exists(c.meta_ptr >> 5) && memory[c.meta_ptr >> 5] == meta_expected,
            $sformatf("tag %0d metadata beat", c.tag));
    end
  endfunction

  function automatic void check_program_data(input int b);
    cmd_t c;
    int ch;
    c = cur[b];
    ch = b >> 1;
    for (int s = 0; s < 16; s++) begin
      logic [255:0] folded;
      logic [255:0] meta_word;
      folded = '0;
      for (int w = 0; w < 32; w++) begin
        logic [255:0] got;
        got = read_pbuf(ch, b % 2, 36 * s + w);
        folded = folded ^ got;
        check(got == host_word(c.word_addr[32 * s + w]),
              $sformatf("tag %0d program slot %0d word %0d", c.tag, s, w));
      end
      meta_word = '0;
      meta_word[15:0] = host_word(c.meta_ptr >> 5)[16*s +: 16];
      folded = folded ^ read_pbuf(ch, b % 2, 36 * s + 32);
      check(read_pbuf(ch, b % 2, 36 * s + 32) == meta_word, $sformatf("tag %0d program slot %0d metadata", c.tag, s));
      for (int w = 33; w < 36; w++) begin
        check(read_pbuf(ch, b % 2, 36 * s + w) == parity_word(folded, w),
              $sformatf("tag %0d program slot %0d parity word %0d", c.tag, s, w));
      end
    end
  endfunction

  // shadow of the page buffers, kept from every accepted write
  logic [255:0] shadow [NUM_CH][2][576];

  function automatic logic [255:0] read_pbuf(input int ch, input int buf_id, input int addr);
    return shadow[ch][buf_id][addr];
  endfunction

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (seq_pbuf_valid[ch] && pbuf_seq_ready[ch] && seq_pbuf_req[ch].we) begin
        shadow[ch][seq_pbuf_req[ch].buf_id][seq_pbuf_req[ch].addr] = seq_pbuf_req[ch].wdata;
      end
      if (dec_pbuf_valid[ch] && pbuf_dec_ready[ch] && dec_pbuf_req[ch].we) begin
        shadow[ch][dec_pbuf_req[ch].buf_id][dec_pbuf_req[ch].addr] = dec_pbuf_req[ch].wdata;
      end
      if (enc_pbuf_valid[ch] && pbuf_enc_ready[ch] && enc_pbuf_req[ch].we) begin
        shadow[ch][enc_pbuf_req[ch].buf_id][enc_pbuf_req[ch].addr] = enc_pbuf_req[ch].wdata;
      end
      if (dmover_pbuf_valid[ch] && pbuf_dmover_ready[ch] && dmover_pbuf_req[ch].we) begin
        shadow[ch][dmover_pbuf_req[ch].buf_id][dmover_pbuf_req[ch].addr] = dmover_pbuf_req[ch].wdata;
      end
    end
  end

  function automatic logic owns(input cmd_t c, input logic [63:0] word_addr);
    if (word_addr == (c.meta_ptr >> 5)) begin
      return 1'b1;
    end
    if (c.sg && word_addr >= (c.list_ptr >> 5) && word_addr < (c.list_ptr >> 5) + 64'((c.sg_count + 1) / 2)) begin
      return 1'b1;
    end
    for (int w = 0; w < 512; w++) begin
      if (c.word_addr[w] == word_addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned reads_pending(input cmd_t c);
    int unsigned count;
    count = 0;
    foreach (mem_reads[i]) begin
      count += owns(c, mem_reads[i].addr >> 5);
    end
    return count;
  endfunction

  function automatic int unsigned writes_pending(input cmd_t c);
    int unsigned count;
    count = 0;
    foreach (mem_writes[i]) begin
      count += owns(c, mem_writes[i].addr >> 5);
    end
    foreach (mem_bq[i]) begin
      count += owns(c, mem_bq[i].addr >> 5);
    end
    if (hmem_dmover_b_valid && owns(c, b_addr >> 5)) begin
      count++;
    end
    return count;
  endfunction

  function automatic void finish_buffer(input int b);
    if (cur[b].is_program) begin
      check(enc_jobs_seen[b] == (cur[b].sg_bad || cur[b].host_error ? enc_jobs_seen[b] : 16),
            $sformatf("tag %0d encoder jobs %0d", cur[b].tag, enc_jobs_seen[b]));
    end
    buf_busy[b] = 1'b0;
    cmds_finished++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmpl_dmover_ready <= 1'b0;
      sched_dmover_staged_ready <= 1'b0;
      sched_dmover_release_ready <= 1'b0;
    end else begin
      if (dmover_cmpl_valid && cmpl_dmover_ready) begin
        pnf_done_t done;
        int b;
        int found;
        cmd_t c;
        pnf_status_e expected;
        logic [15:0] fail;
        done = dmover_cmpl_done;
        found = -1;
        for (int i = 0; i < NUM_BUFS; i++) begin
          if (buf_busy[i] && !cur[i].is_program && cur[i].tag == done.tag && !buf_done_seen[i]) begin
            found = i;
          end
        end
        check(found >= 0, $sformatf("done record for tag %0d matches a read", done.tag));
        if (found >= 0) begin
          b = found;
          c = cur[b];
          check(writes_pending(c) == 0 && reads_pending(c) == 0,
                $sformatf("tag %0d done record after every host request", c.tag));
          fail = fail_map_of(b);
          if (c.abort_after >= 0) begin
            int unsigned steps;
            // a read aborted inside its soft loop counts the retry steps before the loop
            steps = (buf_soft_k[b] >= 0) ? buf_soft_base[b] : c.abort_pass;
            check(done.status == ST_TIMEOUT || done.status == ST_ABORTED_BY_RESET,
                  $sformatf("tag %0d aborted read status %0d", c.tag, done.status));
            check(done.retry_steps == 8'(steps) && done.fail_map == '0,
                  $sformatf("tag %0d aborted read steps %0d, expected %0d", c.tag, done.retry_steps, steps));
            check(!done.info[16], $sformatf("tag %0d aborted read without the soft flag", c.tag));
            check(done.info == expected_stop_info(c, b), $sformatf("tag %0d aborted read info %h, expected %h",
                  c.tag, done.info, expected_stop_info(c, b)));
          end else begin
            expected = c.host_error ? ST_HOST_ERROR : c.sg_bad ? ST_INVALID
                     : (fail != 0) ? ST_UNCORRECTABLE : ST_SUCCESS;
            check(done.status == expected, $sformatf("tag %0d status %0d, expected %0d", c.tag, done.status, expected));
            check(done.fail_map == fail, $sformatf("tag %0d fail map %h, expected %h", c.tag, done.fail_map, fail));
            check(done.retry_steps == 8'((buf_soft_k[b] >= 0) ? buf_soft_base[b] : buf_pass[b]),
                  $sformatf("tag %0d retry steps %0d", c.tag, done.retry_steps));
            begin
              int unsigned max_corr;
              max_corr = 0;
              for (int s = 0; s < 16; s++) begin
                if (!fail[s] && c.corrected[s] > max_corr) begin
                  max_corr = c.corrected[s];
                end
              end
              if (max_corr > 127) begin
                max_corr = 127;
              end
              check(done.max_corrected == 8'(max_corr), $sformatf("tag %0d max corrected %0d, expected %0d",
                    c.tag, done.max_corrected, max_corr));
            end
            check(done.info == expected_info(c, buf_pass[b], b),
                  $sformatf("tag %0d info %h, expected %h", c.tag, done.info, expected_info(c, buf_pass[b], b)));
            check_read_data(b);
          end
          check(done.lun_valid && done.glun == {CH_W'(b >> 1), c.lun}, "done record lun");
          buf_done_seen[b] = 1'b1;
        end
      end
      cmpl_dmover_ready <= ($urandom_range(99) < ready_percent);

      if (dmover_sched_release_valid && sched_dmover_release_ready) begin
        int b;
        b = {dmover_sched_release.ch, dmover_sched_release.buf_id};
        check(buf_busy[b] && !cur[b].is_program && buf_done_seen[b], "release after the done record");
        if (!throughput_mode || cycle - buf_last_land[b] > tail_max) begin
          if (cur[b].abort_after < 0 && cycle - buf_last_land[b] > tail_max) begin
            tail_max = cycle - buf_last_land[b];
          end
        end
        finish_buffer(b);
      end
      sched_dmover_release_ready <= ($urandom_range(99) < ready_percent);

      if (dmover_sched_staged_valid && sched_dmover_staged_ready) begin
        int b;
        b = {dmover_sched_staged.ch, dmover_sched_staged.buf_id};
        check(buf_busy[b] && cur[b].is_program, "staged event for a program buffer");
        check(reads_pending(cur[b]) == 0, $sformatf("tag %0d staged after every read burst", cur[b].tag));
        if ($test$plusargs("debug")) $display("staged tag %0d sg %0d cnt %0d bad %0d herr %0d", cur[b].tag, cur[b].sg, cur[b].sg_count, cur[b].sg_bad, cur[b].host_error);
        check(dmover_sched_staged.host_error == (cur[b].host_error || cur[b].sg_bad),
              $sformatf("tag %0d staged host error %0d", cur[b].tag, dmover_sched_staged.host_error));
        if (!cur[b].host_error && !cur[b].sg_bad) begin
          check_program_data(b);
        end
        finish_buffer(b);
      end
      sched_dmover_staged_ready <= ($urandom_range(99) < ready_percent);

      // next command on each free buffer
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (!buf_busy[b] && buf_queue[b].size() != 0) begin
          start_buffer(b);
        end
      end
    end
  end

  function automatic void start_buffer(input int b);
    int index;
    index = buf_queue[b].pop_front();
    cur[b] = cmds[index];
    tag_to_cmd[cur[b].tag] = index;
    buf_busy[b] = 1'b1;
    buf_pass[b] = 0;
    buf_soft_k[b] = -1;
    buf_done_seen[b] = 1'b0;
    enc_jobs_seen[b] = 0;
    assign_queue.push_back(b);
    if (!cur[b].is_program) begin
      land_job_t job;
      job.buf_index = b;
      job.slots = '1;
      job.pass = 0;
      job.soft_step = 1'b0;
      job.strobe0 = 1'b0;
      job.abort_after = (cur[b].abort_pass == 0) ? cur[b].abort_after : -1;
      first_land[b] = job;
      first_land_valid[b] = 1'b1;
    end
  endfunction

  // host memory model
  typedef struct {
    logic [HMEM_ID_W-1:0] id;
    logic [63:0]          addr;
    int unsigned          len;
    int unsigned          beat;
    int unsigned          due;
    logic                 error;
  } burst_t;

  logic        err_word [logic [63:0]];
  logic [63:0] b_addr;
  burst_t      mem_reads [$];
  burst_t      mem_writes [$];
  burst_t      mem_bq [$];
  int unsigned w_beats_total;
  int unsigned w_window_start;
  int unsigned w_window_end;
  int unsigned w_window_beats;

  function automatic void check_request(input pnf_hmem_req_t req, input string what);
    check(req.addr[4:0] == '0, {what, " aligned"});
    check(32'(req.addr[11:5]) + 32'(req.len) < 128, {what, " inside 4 KiB"});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hmem_dmover_ar_ready <= 1'b0;
      hmem_dmover_aw_ready <= 1'b0;
      hmem_dmover_w_ready <= 1'b0;
      hmem_dmover_r_valid <= 1'b0;
      hmem_dmover_b_valid <= 1'b0;
    end else begin
      if (dmover_hmem_ar_valid && hmem_dmover_ar_ready) begin
        burst_t burst;
        check_request(dmover_hmem_ar, "read burst");
        burst.id = dmover_hmem_ar.id;
        burst.addr = dmover_hmem_ar.addr;
        burst.len = dmover_hmem_ar.len;
        burst.beat = 0;
        burst.due = cycle + mem_latency;
        foreach (mem_reads[i]) begin
          check(mem_reads[i].id != burst.id, "read id reused while outstanding");
        end
        mem_reads.push_back(burst);
      end
      if (dmover_hmem_aw_valid && hmem_dmover_aw_ready) begin
        burst_t burst;
        check_request(dmover_hmem_aw, "write burst");
        burst.id = dmover_hmem_aw.id;
        burst.addr = dmover_hmem_aw.addr;
        burst.len = dmover_hmem_aw.len;
        burst.beat = 0;
        burst.due = 0;
        burst.error = dmover_hmem_aw.addr[ERROR_BIT];
        mem_writes.push_back(burst);
      end
      check(mem_reads.size() <= 32, "at most 32 reads outstanding");

      if (dmover_hmem_w_valid && hmem_dmover_w_ready) begin
        check(mem_writes.size() != 0, "write data follows its address");
        if (mem_writes.size() != 0) begin
          memory[(mem_writes[0].addr >> 5) + 64'(mem_writes[0].beat)] = dmover_hmem_w.data;
          if (err_word.exists((mem_writes[0].addr >> 5) + 64'(mem_writes[0].beat))) begin
            mem_writes[0].error = 1'b1;
          end
          check(dmover_hmem_w.strb == '1, "full strobes");
          check(dmover_hmem_w.last == (mem_writes[0].beat == mem_writes[0].len), "write last");
          w_beats_total++;
          if (cycle >= w_window_start && cycle < w_window_end) begin
            w_window_beats++;
          end
          if (mem_writes[0].beat == mem_writes[0].len) begin
            burst_t burst;
            burst = mem_writes.pop_front();
            burst.due = cycle + mem_latency / 2;
            mem_bq.push_back(burst);
          end else begin
            mem_writes[0].beat++;
          end
        end
      end
      hmem_dmover_ar_ready <= ($urandom_range(99) < ready_percent);
      hmem_dmover_aw_ready <= ($urandom_range(99) < ready_percent);
      // like the axi master, write data is taken only behind its address
      hmem_dmover_w_ready <= ($urandom_range(99) < ready_percent) && (mem_writes.size() != 0);

      if (hmem_dmover_r_valid && dmover_hmem_r_ready) begin
        hmem_dmover_r_valid <= 1'b0;
        for (int i = 0; i < mem_reads.size(); i++) begin
          if (mem_reads[i].id == hmem_dmover_r.id) begin
            mem_reads[i].beat++;
            if (mem_reads[i].beat > mem_reads[i].len) begin
              mem_reads.delete(i);
            end
            break;
          end
        end
      end
      if ((!hmem_dmover_r_valid || dmover_hmem_r_ready) && mem_reads.size() != 0
          && $urandom_range(99) < ready_percent) begin
        int pick;
        pick = $urandom_range(mem_reads.size() - 1);
        if (mem_reads[pick].due <= cycle) begin
          logic [63:0] addr;
          addr = (mem_reads[pick].addr >> 5) + 64'(mem_reads[pick].beat);
          hmem_dmover_r_valid <= 1'b1;
          hmem_dmover_r <= '{data: host_word(addr), last: (mem_reads[pick].beat == mem_reads[pick].len),
                             resp: (mem_reads[pick].addr[ERROR_BIT] || err_word.exists(addr)) ? 2'b10 : 2'b00,
                             id: mem_reads[pick].id};
        end
      end

      if (hmem_dmover_b_valid && dmover_hmem_b_ready) begin
        hmem_dmover_b_valid <= 1'b0;
      end
      if ((!hmem_dmover_b_valid || dmover_hmem_b_ready) && mem_bq.size() != 0) begin
        int pick;
        pick = $urandom_range(mem_bq.size() - 1);
        if (mem_bq[pick].due <= cycle) begin
          hmem_dmover_b_valid <= 1'b1;
          b_addr <= mem_bq[pick].addr;
          hmem_dmover_b <= '{resp: mem_bq[pick].error ? 2'b10 : 2'b00, id: mem_bq[pick].id};
          mem_bq.delete(pick);
        end
      end
    end
  end

  // trace for debugging
  always @(posedge clk) begin
    if ($test$plusargs("debug") && rst_n) begin
      if (dut.u_rd.evt_list) begin
        $display("%0d list beat buf %0d index %0d lo %0d/%0d hi %0d/%0d error %0d", cycle, dut.u_rd.evt_buf,
                 dut.u_rd.evt_list_info.index, dut.u_rd.evt_list_info.bad_lo, dut.u_rd.evt_list_info.words_lo,
                 dut.u_rd.evt_list_info.bad_hi, dut.u_rd.evt_list_info.words_hi, dut.u_rd.evt_error);
      end
      if (dmover_hmem_ar_valid && hmem_dmover_ar_ready) begin
        $display("%0d ar id %0d addr %h len %0d", cycle, dmover_hmem_ar.id, dmover_hmem_ar.addr, dmover_hmem_ar.len);
      end
      if (sched_dmover_assign_valid && dmover_sched_assign_ready) begin
        $display("%0d assign buf %0d tag %0d program %0d", cycle, {sched_dmover_assign.ch, sched_dmover_assign.buf_id},
                 sched_dmover_assign.tag, sched_dmover_assign.is_program);
      end
    end
  end

  // encoder jobs waiting inside the block
  always @(posedge clk) begin
    if (!rst_n) begin
      enc_queued = 0;
    end else begin
      if (dut.enc_push_valid && dut.enc_push_ready) begin
        enc_queued++;
      end
      if (dmover_enc_job_valid && enc_dmover_job_ready) begin
        enc_queued--;
      end
      if (enc_queued > enc_queued_max) begin
        enc_queued_max = enc_queued;
      end
    end
  end

  // state of every busy buffer when the watchdog fires
  logic dump_state;
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_dump
    always @(posedge clk) begin
      if (dump_state && buf_busy[b]) begin
        $display("buffer %0d tag %0d program %0d sg %0d bad %0d abort %0d pass %0d: state %0d rd_out %0d wr_out %0d dec_out %0d pos %0d final %0d meta %0d good %h got %h expect %h wait %0d ram %0d%0d",
                 b, cur[b].tag, cur[b].is_program, cur[b].sg, cur[b].sg_bad, cur[b].abort_after, buf_pass[b],
                 dut.g_buf[b].u_buf.state_q, dut.g_buf[b].u_buf.rd_out_q, dut.g_buf[b].u_buf.wr_out_q,
                 dut.g_buf[b].u_buf.dec_out_q, dut.g_buf[b].u_buf.pos_q, dut.g_buf[b].u_buf.final_q,
                 dut.g_buf[b].u_buf.meta_done_q, dut.g_buf[b].u_buf.good_q, dut.g_buf[b].u_buf.got_q,
                 dut.g_buf[b].u_buf.expect_q, dut.g_buf[b].u_buf.cur_wait_q, dut.g_buf[b].u_buf.ram_req_q,
                 dut.g_buf[b].u_buf.ram_inflight_q);
      end
    end
  end

  // tail breakdown per buffer
  int unsigned t_dec [NUM_BUFS];
  int unsigned t_page [NUM_BUFS];
  int unsigned t_aw [NUM_BUFS];
  int unsigned t_b [NUM_BUFS];
  int unsigned t_done [NUM_BUFS];
  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_dmover_result_valid) t_dec[{dec_dmover_result.ch, dec_dmover_result.buf_id}] = cycle;
      if (dmover_rrm_page_valid && rrm_dmover_page_ready) t_page[{dmover_rrm_page.ch, dmover_rrm_page.buf_id}] = cycle;
      if (dmover_hmem_aw_valid && hmem_dmover_aw_ready) t_aw[dut.wr_id_buf_q[dmover_hmem_aw.id]] = cycle;
      if (hmem_dmover_b_valid) t_b[dut.wr_id_buf_q[hmem_dmover_b.id]] = cycle;
      if (dmover_sched_release_valid && sched_dmover_release_ready && $test$plusargs("debug")) begin
        int b;
        b = {dmover_sched_release.ch, dmover_sched_release.buf_id};
        $display("tail buffer %0d: land %0d dec +%0d page +%0d aw +%0d b +%0d release +%0d", b, buf_last_land[b],
                 t_dec[b] - buf_last_land[b], t_page[b] - buf_last_land[b], t_aw[b] - buf_last_land[b],
                 t_b[b] - buf_last_land[b], cycle - buf_last_land[b]);
      end
    end
  end

  // plan
  int next_tag;

  task automatic add_cmd(input int b, input cmd_t c);
    cmds.push_back(c);
    buf_queue[b].push_back(cmds.size() - 1);
  endtask

  function automatic cmd_t new_cmd(input logic is_program, input logic sg, input logic sg_bad);
    cmd_t c;
    c = make_cmd(is_program, TAG_W'(next_tag), sg, sg_bad);
    next_tag = (next_tag + 1) % 256;
    return c;
  endfunction

  task automatic build_random_plan(input int count);
    for (int i = 0; i < count; i++) begin
      cmd_t c;
      int b;
      logic is_program;
      logic sg;
      logic sg_bad;
      int roll;
      b = $urandom_range(NUM_BUFS - 1);
      is_program = ($urandom_range(99) < 35);
      sg = ($urandom_range(99) < 40);
      sg_bad = sg && ($urandom_range(99) < 8);
      c = new_cmd(is_program, sg, sg_bad);
      roll = $urandom_range(99);
      if (!is_program && !sg_bad && roll < 8) begin
        c.abort_after = $urandom_range(0, 15);
      end else if (!is_program && !sg_bad && roll < 11 && c.retry_len != 0) begin
        // stopped in the first retry pass
        c.fail_until[$urandom_range(15)] = NEVER;
        c.abort_pass = 1;
        c.abort_after = 0;
      end else if (roll < 17 && !sg_bad) begin
        // an error response on the metadata pointer
        c.meta_ptr[ERROR_BIT] = 1'b1;
        c.host_error = 1'b1;
      end
      add_cmd(b, c);
    end
  endtask

  // LDPC reads whose slots fail to the end of the retry table, some stopped by a die reset in a soft
  // step, before or after slots of the step have landed
  task automatic build_soft_plan(input int count);
    for (int i = 0; i < count; i++) begin
      cmd_t c;
      int b;
      int roll;
      b = $urandom_range(NUM_BUFS - 1);
      c = new_cmd(1'b0, ($urandom_range(99) < 20), 1'b0);
      if ($urandom_range(99) < 70) begin
        c.fail_until[$urandom_range(15)] = NEVER;
      end
      roll = $urandom_range(99);
      if (roll < 20 && (c.soft_len != 0 || c.retry_len != 0)) begin
        int first;
        // four slots that never decode, so the stopped pass lands at least four
        first = $urandom_range(15);
        for (int k = 0; k < 4; k++) begin
          c.fail_until[(first + k) % 16] = NEVER;
        end
        c.t_level = ECC_LDPC;
        c.abort_after = (roll < 8) ? 0 : $urandom_range(1, 3);
        if (roll < 15 && c.soft_len != 0) begin
          c.abort_pass = c.retry_len + 1 + $urandom_range(0, c.soft_len);
        end else if (c.retry_len != 0) begin
          c.abort_pass = c.retry_len;
        end else begin
          c.abort_pass = 1 + $urandom_range(0, c.soft_len);
        end
      end
      add_cmd(b, c);
    end
  endtask

  task automatic build_throughput_plan(input int per_buffer);
    for (int i = 0; i < per_buffer; i++) begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        cmd_t c;
        c = new_cmd(1'b0, 1'b0, 1'b0);
        for (int s = 0; s < 16; s++) begin
          c.fail_until[s] = 0;
        end
        add_cmd(b, c);
      end
    end
  endtask

  task automatic run_plan(input int unsigned limit, input string what);
    int unsigned stop;
    stop = cycle + limit;
    while (cmds_finished < cmds.size() && cycle < stop) begin
      @(posedge clk);
    end
    check(cmds_finished == cmds.size(), $sformatf("%s: %0d of %0d commands finished before the watchdog",
          what, cmds_finished, cmds.size()));
    if (cmds_finished != cmds.size()) begin
      dump_state = 1'b1;
      @(posedge clk);
      dump_state = 1'b0;
    end
    repeat (20) @(posedge clk);
    check(mem_reads.size() == 0 && mem_writes.size() == 0 && mem_bq.size() == 0,
          $sformatf("%s: host memory idle at the end", what));
  endtask

  // reset
  function automatic void clear_models();
    assign_queue.delete();
    for (int b = 0; b < NUM_BUFS; b++) first_land_valid[b] = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      land_queue[ch].delete();
      land_active[ch] = 1'b0;
      evt_queue[ch].delete();
      dec_writes[ch].delete();
      enc_port_owner[ch] = -1;
    end
    dec_busy.delete();
    dec_results.delete();
    enc_job_queue.delete();
    enc_done_queue.delete();
    for (int e = 0; e < 2; e++) begin
      enc_unit[e].active = 1'b0;
    end
    final_queue.delete();
    final_due.delete();
    mem_reads.delete();
    mem_writes.delete();
    mem_bq.delete();
    for (int b = 0; b < NUM_BUFS; b++) begin
      buf_busy[b] = 1'b0;
      buf_queue[b].delete();
    end
    cmds_finished = cmds.size();
  endfunction

  function automatic void check_closed(input string when);
    check(!dmover_sched_assign_ready && (dmover_seq_evt_ready == '0) && !dmover_dec_result_ready
          && !dmover_enc_done_ready && !dmover_rrm_final_ready && !dmover_hmem_r_ready && !dmover_hmem_b_ready,
          {"every ready low ", when});
    check(!dmover_sched_staged_valid && !dmover_sched_release_valid && !dmover_fe_desc_valid
          && !dmover_enc_job_valid && !dmover_dec_job_valid && !dmover_rrm_page_valid && !dmover_cmpl_valid
          && (dmover_pbuf_valid == '0) && !dmover_hmem_ar_valid && !dmover_hmem_aw_valid && !dmover_hmem_w_valid,
          {"every valid low ", when});
  endfunction

  task automatic run_reset_case();
    ready_percent = 70;
    mem_latency = 30;
    land_interval = 2;
    dec_latency_min = 20;
    dec_latency_max = 200;
    for (int round = 0; round < 3; round++) begin
      int unsigned stop;
      int unsigned first_buf;
      cmd_t first;
      build_random_plan(48);
      stop = cycle + 3000 + $urandom_range(6000);
      while (cycle < stop && cmds_finished < cmds.size()) begin
        @(posedge clk);
      end
      check(cmds_finished < cmds.size(), "reset lands in mid-traffic");

      // reset in mid-traffic
      @(negedge clk);
      rst_n = 1'b0;
      #1;
      check_closed("as reset is asserted");
      repeat (3) begin
        @(negedge clk);
        check_closed("in reset");
      end
      clear_models();

      // an assignment offered in the first clock after reset
      first_buf = $urandom_range(NUM_BUFS - 1);
      first = new_cmd(round != 1, 1'b1, 1'b0);
      add_cmd(first_buf, first);
      start_buffer(first_buf);
      release_now = 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      release_now = 1'b0;
      check(sched_dmover_assign_valid && !dmover_sched_assign_ready, "assignment held off in the first clock");
      check_closed("in the first clock");
      @(posedge clk);
      @(negedge clk);
      check(dmover_sched_assign_ready, "assignment ready in the second clock");

      build_random_plan(24);
      run_plan(600000, $sformatf("after reset %0d", round));
    end
  endtask

  // directed cases
  task automatic run_host_error_case();
    cmd_t c;
    int unsigned word;
    ready_percent = 70;
    mem_latency = 30;
    land_interval = 2;
    dec_latency_min = 20;
    dec_latency_max = 200;

    // program, error on one data beat
    c = new_cmd(1'b1, 1'b0, 1'b0);
    err_word[c.word_addr[200]] = 1'b1;
    c.host_error = 1'b1;
    add_cmd(0, c);

    // program, error on the metadata beat
    c = new_cmd(1'b1, 1'b1, 1'b0);
    err_word[c.meta_ptr >> 5] = 1'b1;
    c.host_error = 1'b1;
    add_cmd(3, c);

    // program, error on a list beat
    c = new_cmd(1'b1, 1'b1, 1'b0);
    while (c.sg_count < 3) begin
      c = new_cmd(1'b1, 1'b1, 1'b0);
    end
    err_word[(c.list_ptr >> 5) + 1] = 1'b1;
    c.host_error = 1'b1;
    c.sg_bad = 1'b1;
    add_cmd(4, c);

    // read, error response to one data write
    c = new_cmd(1'b0, 1'b1, 1'b0);
    for (int s = 0; s < 16; s++) begin
      c.fail_until[s] = 0;
    end
    word = $urandom_range(511);
    err_word[c.word_addr[word]] = 1'b1;
    c.host_error = 1'b1;
    add_cmd(6, c);

    // read, error response to the metadata write
    c = new_cmd(1'b0, 1'b0, 1'b0);
    err_word[c.meta_ptr >> 5] = 1'b1;
    c.host_error = 1'b1;
    add_cmd(9, c);

    // read, error on a list beat, so no data is written
    c = new_cmd(1'b0, 1'b1, 1'b0);
    err_word[c.list_ptr >> 5] = 1'b1;
    c.host_error = 1'b1;
    c.sg_bad = 1'b1;
    add_cmd(10, c);

    // broken lists without an error response
    add_cmd(12, new_cmd(1'b0, 1'b1, 1'b1));
    add_cmd(15, new_cmd(1'b1, 1'b1, 1'b1));

    // the same buffers again without errors
    add_cmd(0, new_cmd(1'b1, 1'b0, 1'b0));
    add_cmd(4, new_cmd(1'b1, 1'b1, 1'b0));
    add_cmd(6, new_cmd(1'b0, 1'b1, 1'b0));
    add_cmd(10, new_cmd(1'b0, 1'b1, 1'b0));
    run_plan(200000, "host memory errors");
  endtask

  task automatic run_backpressure_case();
    ready_percent = 12;
    mem_latency = 400;
    land_interval = 2;
    dec_latency_min = 20;
    dec_latency_max = 200;
    for (int i = 0; i < 3; i++) begin
      for (int b = 0; b < 4; b++) begin
        cmd_t c;
        c = new_cmd(1'b1, (b % 2) == 1, 1'b0);
        if (i == 0 && b < 2) begin
          // staging goes on to the end after an error
          err_word[c.word_addr[$urandom_range(100, 400)]] = 1'b1;
          c.host_error = 1'b1;
        end
        add_cmd(2 * b, c);
      end
      add_cmd(9, new_cmd(1'b0, 1'b1, 1'b0));
    end
    run_plan(1500000, "staging under back-pressure");
  endtask

  task automatic run_abort_case();
    ready_percent = 70;
    mem_latency = 30;
    land_interval = 2;
    dec_latency_min = 20;
    dec_latency_max = 200;
    for (int b = 0; b < 4; b++) begin
      cmd_t c;
      c = new_cmd(1'b0, 1'b0, 1'b0);
      for (int s = 0; s < 16; s++) begin
        c.fail_until[s] = 0;
      end
      c.fail_until[3] = 3;
      c.fail_until[11] = 1;
      c.retry_len = 5;
      c.abort_pass = 1 + (b % 2);
      c.abort_after = 0;
      add_cmd(2 * b + 1, c);

      // the next read of the buffer starts its own loop
      c = new_cmd(1'b0, b >= 2, 1'b0);
      for (int s = 0; s < 16; s++) begin
        c.fail_until[s] = (s == 7) ? 2 : 0;
      end
      c.retry_len = 4;
      add_cmd(2 * b + 1, c);
    end
    run_plan(200000, "reads stopped in a retry pass");
  endtask

  // LDPC reads with two slots that never decode, two retry steps and a soft loop of three strobes,
  // stopped in retry step 2, in each soft step or not at all, each followed by a clean read
  task automatic run_soft_stop_case();
    int unsigned aborts_before;
    ready_percent = 70;
    mem_latency = 30;
    land_interval = 2;
    dec_latency_min = 20;
    dec_latency_max = 200;
    aborts_before = soft_aborts;
    for (int k = 0; k < 6; k++) begin
      cmd_t c;
      c = new_cmd(1'b0, k % 2 == 1, 1'b0);
      c.t_level = ECC_LDPC;
      for (int s = 0; s < 16; s++) begin
        c.fail_until[s] = 0;
      end
      c.fail_until[4] = NEVER;
      c.fail_until[13] = NEVER;
      c.retry_len = 2;
      c.soft_len = 3;
      if (k < 5) begin
        c.abort_pass = 2 + k;
        c.abort_after = k % 2;
      end
      add_cmd(2 * k + 1, c);

      c = new_cmd(1'b0, 1'b0, 1'b0);
      c.t_level = ECC_LDPC;
      for (int s = 0; s < 16; s++) begin
        c.fail_until[s] = (s == 4) ? 1 : 0;
      end
      c.retry_len = 2;
      add_cmd(2 * k + 1, c);
    end
    run_plan(200000, "reads stopped in a soft loop");
    check(soft_aborts - aborts_before == 4, $sformatf("%0d reads stopped in a soft step, expected 4",
          soft_aborts - aborts_before));
  endtask

  // Every buffer stages a program while the encoder takes no job, so the
  // block must hold all 16 slots of both programs of every channel.
  task automatic run_staging_burst_case();
    int unsigned quiet;
    int unsigned stop;
    ready_percent = 100;
    mem_latency = 30;
    enc_hold = 1'b1;
    enc_queued_max = 0;
    for (int b = 0; b < NUM_BUFS; b++) begin
      add_cmd(b, new_cmd(1'b1, b % 3 == 0, 1'b0));
    end
    quiet = 0;
    stop = cycle + 100000;
    while (quiet < 200 && cycle < stop) begin
      @(posedge clk);
      quiet = (assign_queue.size() == 0 && mem_reads.size() == 0) ? quiet + 1 : 0;
    end
    check(enc_queued_max == NUM_BUFS * 16, $sformatf("%0d encoder jobs held at once, expected %0d",
          enc_queued_max, NUM_BUFS * 16));
    enc_hold = 1'b0;
    for (int b = 0; b < NUM_BUFS; b++) begin
      add_cmd(b, new_cmd(1'b1, 1'b0, 1'b0));
    end
    run_plan(200000, "both buffers of every channel staged at once");
    ready_percent = 70;
  endtask

  initial begin
    int unsigned watchdog;
    string mode;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    throughput_mode = $test$plusargs("throughput") || $test$plusargs("capacity");
    capacity_mode = $test$plusargs("capacity");
    soft_mode = $test$plusargs("soft");
    ldpc_mode = $test$plusargs("ldpc") || soft_mode;
    soft_loops = 0;
    soft_aborts = 0;
    soft_aborts_unlanded = 0;
    soft_clean = 0;
    soft_failed = 0;
    combine_jobs = 0;
    soft_results = 0;
    ldpc_jobs = 0;
    dump_state = 1'b0;
    release_now = 1'b0;
    enc_hold = 1'b0;
    enc_queued_max = 0;
    dec_stall = 1'b0;
    dec_queue_full = 0;
    desc_stall = 1'b0;
    assign_wait = 0;
    assign_wait_max = 0;
    void'($urandom(seed));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int bank = 0; bank < 2; bank++) begin
        cfg_ch_ldpc[ch][bank] = '{soft_len: 3'($urandom()), soft_mag: 21'($urandom()), hard_mag: 3'($urandom()), hard_iter_limit: 6'($urandom()),
                                  soft_iter_limit: 6'($urandom())};
      end
    end
    passed = 0;
    failed = 0;
    cycle = 0;
    tail_max = 0;
    cmds_finished = 0;
    next_tag = 0;
    w_beats_total = 0;
    w_window_beats = 0;
    w_window_end = 32'hffff_ffff;
    next_free = HOST_BASE;
    for (int b = 0; b < NUM_BUFS; b++) begin
      buf_busy[b] = 1'b0;
      buf_pass[b] = 0;
      buf_soft_k[b] = -1;
      buf_last_land[b] = 0;
    end
    ready_percent = 70;
    mem_latency = 30;
    land_interval = 2;
    land_gap = 0;
    dec_latency_min = 20;
    dec_latency_max = 200;
    dec_read_percent = 25;
    w_window_start = 0;
    watchdog = 1500000;
    if (capacity_mode) begin
      // Pages land at twice the bus rate, so the host side is the bottleneck,
      // and decoder reads keep both buffers of every channel busy.
      dec_read_percent = 40;
      ready_percent = 100;
      mem_latency = 60;
      land_interval = 4;
      dec_latency_min = 100;
      dec_latency_max = 100;
      build_throughput_plan(6);
      w_window_start = 5000;
      w_window_end = 30000;
      watchdog = 400000;
    end else if (throughput_mode) begin
      ready_percent = 100;
      mem_latency = 60;
      land_interval = 8;
      // one page in ten clocks of bus time is lost to commands and array reads
      land_gap = 512;
      dec_latency_min = 432;
      dec_latency_max = 432;
      build_throughput_plan(6);
      w_window_start = 20000;
      watchdog = 400000;
    end else if (soft_mode) begin
      build_soft_plan(160);
    end else if (!$test$plusargs("reset") && !$test$plusargs("directed")) begin
      build_random_plan(160);
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if ($test$plusargs("reset")) begin
      run_reset_case();
    end else if ($test$plusargs("directed")) begin
      run_host_error_case();
      run_abort_case();
      run_soft_stop_case();
      run_backpressure_case();
      run_staging_burst_case();
    end else if ($test$plusargs("decoder_stall")) begin
      // the decoders take no job for 3,000 of every 5,000 clocks, so landed slots
      // back up through the decoder queue into the sequencer events
      fork
        forever begin
          repeat (2000) @(posedge clk);
          dec_stall = 1'b1;
          repeat (3000) @(posedge clk);
          dec_stall = 1'b0;
        end
      join_none
      run_plan(watchdog, "plan");
      disable fork;
      check(dec_queue_full > 0, "decoder queue never full");
      $display("decoder queue full in %0d clocks", dec_queue_full);
    end else if ($test$plusargs("assign_wait")) begin
      // descriptor fetches stall for 400 of every 1,400 clocks, so an assign waits far longer than a
      // read's command and address cycles, and its read lands only once the assign is taken
      fork
        forever begin
          repeat (1000) @(posedge clk);
          desc_stall = 1'b1;
          repeat (400) @(posedge clk);
          desc_stall = 1'b0;
        end
      join_none
      run_plan(watchdog, "plan");
      disable fork;
      check(assign_wait_max > 200, $sformatf("longest assign wait %0d clocks", assign_wait_max));
      $display("longest assign wait %0d clocks", assign_wait_max);
    end else begin
      run_plan(watchdog, "plan");
    end
    if (ldpc_mode) begin
      check(ldpc_jobs > 0, "no ldpc job");
      $display("ldpc jobs %0d", ldpc_jobs);
    end
    if (soft_mode) begin
      check(soft_loops > 20 && soft_clean > 5 && soft_failed > 5 && soft_aborts > 5 && soft_aborts_unlanded > 2
            && combine_jobs > 100 && soft_results > 20,
            $sformatf("soft coverage: %0d loops, %0d clean, %0d failed, %0d aborted", soft_loops, soft_clean,
                      soft_failed, soft_aborts));
      $display("%0d soft loops, %0d clean and %0d failed after the soft decode, %0d aborted (%0d before any slot landed), %0d combine jobs, %0d soft results",
               soft_loops, soft_clean, soft_failed, soft_aborts, soft_aborts_unlanded, combine_jobs, soft_results);
    end

    if (throughput_mode) begin
      real utilization;
      int unsigned window_end;
      window_end = (cycle < w_window_end) ? cycle : w_window_end;
      utilization = real'(w_window_beats) / real'(window_end - w_window_start);
      $display("write beats per clock %0.3f (%0d bits of 256), longest tail %0d clocks",
               utilization, int'(utilization * 256.0), tail_max);
      if (capacity_mode) begin
        check(utilization >= 0.95, $sformatf("write path %0.3f beats per clock", utilization));
      end else begin
        check(tail_max < 1000, $sformatf("release tail %0d clocks", tail_max));
      end
    end
    mode = capacity_mode ? " capacity" : throughput_mode ? " throughput" : $test$plusargs("reset") ? " reset"
         : $test$plusargs("directed") ? " directed" : $test$plusargs("decoder_stall") ? " decoder_stall"
         : $test$plusargs("assign_wait") ? " assign_wait" : soft_mode ? " soft" : ldpc_mode ? " ldpc" : "";
    if (failed == 0) begin
      $display("PASS tb_pnf_dmover seed %0d%s", seed, mode);
    end else begin
      $display("FAIL tb_pnf_dmover seed %0d%s", seed, mode);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
