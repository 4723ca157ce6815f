`timescale 1ns / 1ps

module tb_pnf_stream_if;

  import pnf_pkg::*;
  import pnf_dmover_pkg::*;

  localparam int unsigned MAX_PAGES = 8;
  localparam int unsigned NUM_IDS = 1 << HMEM_ID_W;
  localparam int unsigned DESC_BITS = $bits(pnf_desc_t);
  localparam int unsigned CQE_BITS = $bits(pnf_cqe_t);
  localparam int unsigned TUSER_W = TAG_W + 1 + SLOT_W;
  localparam int unsigned PAGE_BEATS = 513;
  localparam int unsigned DATA_BURSTS = 4;
  localparam int unsigned BURST_WORDS = 128;
  localparam int unsigned TIMEOUT = 200000;

  logic clk;
  logic rst_n;
  logic cfg_init_done;

  logic                 s_cmd_tvalid;
  logic                 s_cmd_tready;
  logic [DESC_BITS-1:0] s_cmd_tdata;
  logic                 s_wdata_tvalid;
  logic                 s_wdata_tready;
  logic [WORD_BITS-1:0] s_wdata_tdata;
  logic                 s_wdata_tlast;
  logic                 m_rdata_tvalid;
  logic                 m_rdata_tready;
  logic [WORD_BITS-1:0] m_rdata_tdata;
  logic [TUSER_W-1:0]   m_rdata_tuser;
  logic                 m_rdata_tlast;
  logic                 m_cmpl_tvalid;
  logic                 m_cmpl_tready;
  logic [CQE_BITS-1:0]  m_cmpl_tdata;

  logic            host_fe_desc_valid;
  logic            fe_host_desc_ready;
  pnf_desc_t       host_fe_desc;
  logic            fe_host_cqe_valid;
  logic            host_fe_cqe_ready;
  pnf_cqe_t        fe_host_cqe;
  logic             host_fe_free_valid;
  logic [TAG_W-1:0] host_fe_free_tag;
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

  pnf_stream_if #(
    .MAX_PAGES(MAX_PAGES)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_init_done       (cfg_init_done),
    .s_cmd_tvalid        (s_cmd_tvalid),
    .s_cmd_tready        (s_cmd_tready),
    .s_cmd_tdata         (s_cmd_tdata),
    .s_wdata_tvalid      (s_wdata_tvalid),
    .s_wdata_tready      (s_wdata_tready),
    .s_wdata_tdata       (s_wdata_tdata),
    .s_wdata_tlast       (s_wdata_tlast),
    .m_rdata_tvalid      (m_rdata_tvalid),
    .m_rdata_tready      (m_rdata_tready),
    .m_rdata_tdata       (m_rdata_tdata),
    .m_rdata_tuser       (m_rdata_tuser),
    .m_rdata_tlast       (m_rdata_tlast),
    .m_cmpl_tvalid       (m_cmpl_tvalid),
    .m_cmpl_tready       (m_cmpl_tready),
    .m_cmpl_tdata        (m_cmpl_tdata),
    .host_fe_desc_valid  (host_fe_desc_valid),
    .fe_host_desc_ready  (fe_host_desc_ready),
    .host_fe_desc        (host_fe_desc),
    .fe_host_cqe_valid   (fe_host_cqe_valid),
    .host_fe_cqe_ready   (host_fe_cqe_ready),
    .fe_host_cqe         (fe_host_cqe),
    .host_fe_free_valid(host_fe_free_valid),
    .host_fe_free_tag    (host_fe_free_tag),
    .dmover_hmem_ar_valid(dmover_hmem_ar_valid),
    .hmem_dmover_ar_ready(hmem_dmover_ar_ready),
    .dmover_hmem_ar      (dmover_hmem_ar),
    .hmem_dmover_r_valid (hmem_dmover_r_valid),
    .dmover_hmem_r_ready (dmover_hmem_r_ready),
    .hmem_dmover_r       (hmem_dmover_r),
    .dmover_hmem_aw_valid(dmover_hmem_aw_valid),
    .hmem_dmover_aw_ready(hmem_dmover_aw_ready),
    .dmover_hmem_aw      (dmover_hmem_aw),
    .dmover_hmem_w_valid (dmover_hmem_w_valid),
    .hmem_dmover_w_ready (hmem_dmover_w_ready),
    .dmover_hmem_w       (dmover_hmem_w),
    .hmem_dmover_b_valid (hmem_dmover_b_valid),
    .dmover_hmem_b_ready (dmover_hmem_b_ready),
    .hmem_dmover_b       (hmem_dmover_b)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint unsigned clock_count = 0;
  always @(posedge clk) clock_count <= clock_count + 1;

  // test bookkeeping
  int passed;
  int failed;
  int errors;
  string test_name;

  function automatic void error(string what);
    errors++;
    if (errors <= 10) begin
      $display("%0t %s: %s", $time, test_name, what);
    end
  endfunction

  // data patterns
  // Page data depends on the page's place in request order, so that the
  // host can offer a page before it has seen its request.
  function automatic logic [WORD_BITS-1:0] page_word(int index, int word);
    logic [WORD_BITS-1:0] value;
    for (int lane = 0; lane < 8; lane++) begin
      value[32*lane+:32] = 32'(index) * 32'h9E37_79B9 ^ 32'(word) * 32'h85EB_CA6B ^ 32'(lane);
    end
    return value;
  endfunction

  function automatic logic [WORD_BITS-1:0] read_word(int tag, int slot, int beat);
    logic [WORD_BITS-1:0] value;
    for (int lane = 0; lane < 8; lane++) begin
      value[32*lane+:32] = 32'(tag) * 32'hC2B2_AE35 ^ 32'(slot * 64 + beat) * 32'h27D4_EB2F
                           ^ 32'(lane + 100);
    end
    return value;
  endfunction

  // knobs
  int ready_percent;
  int valid_percent;
  bit host_eager;
  bit ar_data_first;

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // host: commands
  pnf_desc_t cmd_queue[$];
  pnf_desc_t cmd_expect[$];
  int        cmds_taken;

  always @(posedge clk) begin
    if (s_cmd_tvalid && s_cmd_tready) begin
      cmd_queue.pop_front();
      cmds_taken++;
    end
    if (s_cmd_tvalid && !s_cmd_tready) begin
      // hold the offer
    end else if (cmd_queue.size() != 0 && chance(valid_percent)) begin
      s_cmd_tvalid <= 1'b1;
      s_cmd_tdata <= cmd_queue[0];
    end else begin
      s_cmd_tvalid <= 1'b0;
    end
    if (s_cmd_tready && !cfg_init_done) begin
      error("s_cmd ready before the configuration load");
    end
  end

  // host: write data
  int host_pages[$];
  int host_beat;
  int host_next_index;
  int pages_sent;
  longint unsigned page_first_clock;
  int page_span_worst;
  int page_spans;

  always @(posedge clk) begin
    int index;
    if (s_wdata_tvalid && s_wdata_tready) begin
      if (host_beat == 0) begin
        page_first_clock = clock_count;
      end
      if (host_beat == PAGE_BEATS - 1) begin
        // the first page of a run waits for its bursts, so it is not counted
        if (pages_sent != 0 && int'(clock_count - page_first_clock) + 1 > page_span_worst) begin
          page_span_worst = int'(clock_count - page_first_clock) + 1;
        end
        page_spans++;
        host_beat = 0;
        host_next_index++;
        pages_sent++;
        if (host_pages.size() != 0) begin
          void'(host_pages.pop_front());
        end
      end else begin
        host_beat++;
      end
    end
    if (s_wdata_tvalid && !s_wdata_tready) begin
      // hold the offer
    end else if ((host_pages.size() != 0 || host_eager) && chance(valid_percent)) begin
      index = host_next_index;
      s_wdata_tvalid <= 1'b1;
      s_wdata_tdata <= page_word(index, host_beat);
      s_wdata_tlast <= (host_beat == PAGE_BEATS - 1);
    end else begin
      s_wdata_tvalid <= 1'b0;
    end
  end

  // host: completion stream
  int        request_index[NUM_TAGS];
  int        request_cid[NUM_TAGS];
  int        requests_seen;
  int        request_order[$];
  pnf_cqe_t  cqe_expect[$];
  int        cqes_seen;

  always @(posedge clk) begin
    pnf_cqe_t entry;
    m_cmpl_tready <= chance(ready_percent);
    if (m_cmpl_tvalid && m_cmpl_tready) begin
      entry = pnf_cqe_t'(m_cmpl_tdata);
      if (entry.status == ST_DATA_REQUEST) begin
        if (entry.cid != 16'(request_cid[entry.tag])) begin
          error($sformatf("data request for tag %0d has cid %0h", entry.tag, entry.cid));
        end
        if ({entry.retry_steps, entry.max_corrected, entry.fail_map, entry.info,
             entry.sq_head, entry.phase} != '0) begin
          error("data request with a nonzero field");
        end
        request_index[entry.tag] = requests_seen;
        request_order.push_back(entry.tag);
        requests_seen++;
        host_pages.push_back(entry.tag);
      end else begin
        if (!host_fe_cqe_ready) begin
          error("completion transferred without the front end's handshake");
        end
        if (cqe_expect.size() == 0) begin
          error("unexpected completion");
        end else begin
          if (entry != cqe_expect[0]) begin
            error($sformatf("completion %0d differs", cqes_seen));
          end
          void'(cqe_expect.pop_front());
        end
        cqes_seen++;
      end
    end
  end

  // front end model
  pnf_cqe_t fe_cqe_queue[$];

  always @(posedge clk or negedge rst_n) begin
    pnf_desc_t want;
    if (!rst_n) begin
      fe_host_desc_ready <= 1'b0;
      fe_host_cqe_valid <= 1'b0;
      fe_host_cqe <= '0;
    end else begin
      fe_host_desc_ready <= cfg_init_done && chance(ready_percent);
      if (host_fe_desc_valid && fe_host_desc_ready) begin
        if (cmd_expect.size() == 0) begin
          error("descriptor that was never sent");
        end else begin
          want = cmd_expect.pop_front();
          want.data_ptr = '0;
          want.meta_ptr = '0;
          want.sg_count = '0;
          want.flags[FLAG_SG] = 1'b0;
          if (host_fe_desc != want) begin
            error("descriptor differs from the one sent, or its pointers were not cleared");
          end
        end
      end
      if (fe_host_cqe_valid && host_fe_cqe_ready) begin
        fe_host_cqe_valid <= 1'b0;
      end
      if (!(fe_host_cqe_valid && !host_fe_cqe_ready) && fe_cqe_queue.size() != 0
          && chance(valid_percent)) begin
        fe_host_cqe_valid <= 1'b1;
        fe_host_cqe <= fe_cqe_queue[0];
        cqe_expect.push_back(fe_cqe_queue.pop_front());
      end
    end
  end

  // data mover model: program reads
  typedef struct {
    bit valid;
    int tag;
    int cid;
    int issued;
    int open;
    int words;
  } program_t;

  program_t program_slots[MAX_PAGES];
  int       program_queue[$];
  int       programs_done;
  bit       r_id_busy[NUM_IDS];
  int       r_id_slot[NUM_IDS];
  int       r_id_word[NUM_IDS];
  bit       r_id_meta[NUM_IDS];
  int       ar_rr;
  int       ar_prefer;

  function automatic int free_r_id();
    for (int id = 0; id < NUM_IDS; id++) begin
      if (!r_id_busy[id]) begin
        return id;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int id;
    int slot;
    int pick;
    if (!rst_n) begin
      dmover_hmem_ar_valid <= 1'b0;
      dmover_hmem_ar <= '0;
      dmover_hmem_r_ready <= 1'b0;
      for (int i = 0; i < NUM_IDS; i++) begin
        r_id_busy[i] = 1'b0;
      end
      for (int s = 0; s < MAX_PAGES; s++) begin
        program_slots[s].valid = 1'b0;
      end
      ar_rr = 0;
    end else begin
      // read data
      if (hmem_dmover_r_valid && dmover_hmem_r_ready) begin
        id = hmem_dmover_r.id;
        slot = r_id_slot[id];
        if (!r_id_busy[id]) begin
          error($sformatf("read data on idle id %0d", id));
        end else if (hmem_dmover_r.resp != 2'b00) begin
          error("read response not OKAY");
        end else if (hmem_dmover_r.data
                     !== page_word(request_index[program_slots[slot].tag], r_id_word[id])) begin
          error($sformatf("tag %0d word %0d has wrong data", program_slots[slot].tag, r_id_word[id]));
        end
        if (r_id_meta[id] && program_slots[slot].words != PAGE_WORDS) begin
          error("metadata beat before the page data");
        end
        if (!r_id_meta[id]) begin
          program_slots[slot].words++;
        end
        r_id_word[id]++;
        if (hmem_dmover_r.last) begin
          r_id_busy[id] = 1'b0;
          program_slots[slot].open--;
          if (r_id_meta[id]) begin
            program_slots[slot].valid = 1'b0;
            programs_done++;
          end
        end
      end
      dmover_hmem_r_ready <= chance(ready_percent);

      // new programs take free buffers
      for (int s = 0; s < MAX_PAGES; s++) begin
        if (!program_slots[s].valid && program_queue.size() != 0) begin
          program_slots[s] = '{valid: 1'b1, tag: program_queue[0], cid: request_cid[program_queue[0]],
                               issued: 0, open: 0, words: 0};
          void'(program_queue.pop_front());
        end
      end

      // read addresses, one buffer at a time round robin, at most four open each
      if (dmover_hmem_ar_valid && hmem_dmover_ar_ready) begin
        dmover_hmem_ar_valid <= 1'b0;
      end
      if (!(dmover_hmem_ar_valid && !hmem_dmover_ar_ready) && chance(valid_percent)) begin
        pick = -1;
        if (ar_prefer >= 0 && program_slots[ar_prefer].valid && program_slots[ar_prefer].issued != 0
            && program_slots[ar_prefer].issued <= DATA_BURSTS
            && program_slots[ar_prefer].open < STREAM_RD_LIMIT) begin
          pick = ar_prefer;
        end
        for (int step = 0; step < MAX_PAGES; step++) begin
          slot = (ar_rr + step) % MAX_PAGES;
          if (pick < 0 && program_slots[slot].valid && program_slots[slot].issued <= DATA_BURSTS
              && program_slots[slot].open < STREAM_RD_LIMIT) begin
            pick = slot;
          end
        end
        id = free_r_id();
        if (pick >= 0 && id >= 0) begin
          ar_rr = (pick + 1) % MAX_PAGES;
          r_id_busy[id] = 1'b1;
          r_id_slot[id] = pick;
          r_id_meta[id] = (program_slots[pick].issued == 0);
          r_id_word[id] = r_id_meta[id] ? PAGE_WORDS : (program_slots[pick].issued - 1) * BURST_WORDS;
          dmover_hmem_ar_valid <= 1'b1;
          dmover_hmem_ar <= '{
            addr: stream_addr(TAG_W'(program_slots[pick].tag), CID_W'(program_slots[pick].cid),
                              r_id_meta[id]) + (r_id_meta[id] ? 64'd0 : 64'(r_id_word[id]) * 32),
            len: r_id_meta[id] ? 8'd0 : 8'(BURST_WORDS - 1),
            id: HMEM_ID_W'(id)
          };
          program_slots[pick].issued++;
          program_slots[pick].open++;
        end
      end
    end
  end

  // data mover model: read data writes
  typedef struct {
    int tag;
    int slot;
    bit meta;
    int id;
  } packet_t;

  typedef struct {
    int tag;
    int cid;
    logic [15:0] fail_map;
  } read_t;

  read_t   read_queue[$];
  packet_t packet_expect[$];
  int      reads_done;
  bit      w_id_busy[NUM_IDS];
  bit      w_id_taken[NUM_IDS];
  bit      w_id_meta[NUM_IDS];
  int      w_read_slot;
  int      w_beat;
  int      w_len;
  bit      w_active;
  packet_t w_packet;

  function automatic int free_w_id();
    for (int id = 0; id < NUM_IDS; id++) begin
      if (!w_id_busy[id]) begin
        return id;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int id;
    if (!rst_n) begin
      dmover_hmem_aw_valid <= 1'b0;
      dmover_hmem_aw <= '0;
      dmover_hmem_w_valid <= 1'b0;
      dmover_hmem_w <= '0;
      dmover_hmem_b_ready <= 1'b0;
      w_active = 1'b0;
      w_read_slot = 0;
      for (int i = 0; i < NUM_IDS; i++) begin
        w_id_busy[i] = 1'b0;
        w_id_taken[i] = 1'b0;
      end
    end else begin
      // responses only after the host took the last beat
      if (hmem_dmover_b_valid && dmover_hmem_b_ready) begin
        id = hmem_dmover_b.id;
        if (!w_id_busy[id] || !w_id_taken[id]) begin
          error($sformatf("write response for id %0d before its last beat was taken", id));
        end
        if (w_id_meta[id]) begin
          reads_done++;
        end
        w_id_busy[id] = 1'b0;
        w_id_taken[id] = 1'b0;
      end
      dmover_hmem_b_ready <= chance(ready_percent);

      if (dmover_hmem_aw_valid && hmem_dmover_aw_ready) begin
        dmover_hmem_aw_valid <= 1'b0;
      end
      if (dmover_hmem_w_valid && hmem_dmover_w_ready) begin
        dmover_hmem_w_valid <= 1'b0;
        if (w_beat == w_len) begin
          w_active = 1'b0;
        end
        w_beat++;
      end

      // next packet: address and first beat may go out in the same clock
      if (!w_active && !(dmover_hmem_aw_valid && !hmem_dmover_aw_ready) && read_queue.size() != 0) begin
        id = free_w_id();
        while (w_read_slot < SLOTS_PER_PAGE && read_queue[0].fail_map[w_read_slot]) begin
          w_read_slot++;
        end
        if (id >= 0 && chance(valid_percent)) begin
          w_packet = '{tag: read_queue[0].tag, slot: w_read_slot, meta: (w_read_slot == SLOTS_PER_PAGE),
                       id: id};
          w_id_busy[id] = 1'b1;
          w_id_meta[id] = w_packet.meta;
          w_active = 1'b1;
          w_beat = 0;
          w_len = w_packet.meta ? 0 : DATA_WORDS_PER_SLOT - 1;
          dmover_hmem_aw_valid <= 1'b1;
          dmover_hmem_aw <= '{
            addr: stream_addr(TAG_W'(read_queue[0].tag), CID_W'(read_queue[0].cid), w_packet.meta)
                  + (w_packet.meta ? 64'd0 : 64'(w_read_slot) * 1024),
            len: 8'(w_len),
            id: HMEM_ID_W'(id)
          };
          packet_expect.push_back(w_packet);
          if (w_packet.meta) begin
            void'(read_queue.pop_front());
            w_read_slot = 0;
          end else begin
            w_read_slot++;
          end
        end
      end
      if (w_active && !(dmover_hmem_w_valid && !hmem_dmover_w_ready) && chance(valid_percent)) begin
        dmover_hmem_w_valid <= 1'b1;
        dmover_hmem_w <= '{
          data: read_word(w_packet.tag, w_packet.meta ? SLOTS_PER_PAGE : w_packet.slot, w_beat),
          strb: '1,
          last: (w_beat == w_len)
        };
      end
    end
  end

  // host: read data
  int rdata_beat;
  int packets_seen;

  always @(posedge clk) begin
    packet_t want;
    m_rdata_tready <= chance(ready_percent);
    if (m_rdata_tvalid && m_rdata_tready) begin
      if (packet_expect.size() == 0) begin
        error("read data with no packet outstanding");
      end else begin
        want = packet_expect[0];
        if (m_rdata_tuser != {SLOT_W'(want.meta ? 0 : want.slot), want.meta, TAG_W'(want.tag)}) begin
          error($sformatf("tuser %0h, expected tag %0d slot %0d meta %0d", m_rdata_tuser, want.tag,
                          want.slot, want.meta));
        end
        if (m_rdata_tdata !== read_word(want.tag, want.meta ? SLOTS_PER_PAGE : want.slot, rdata_beat)) begin
          error($sformatf("read data of tag %0d slot %0d beat %0d", want.tag, want.slot, rdata_beat));
        end
        if (m_rdata_tlast != (rdata_beat == (want.meta ? 0 : DATA_WORDS_PER_SLOT - 1))) begin
          error("tlast on the wrong beat");
        end
        if (m_rdata_tlast) begin
          w_id_taken[want.id] = 1'b1;
          void'(packet_expect.pop_front());
          packets_seen++;
          rdata_beat = 0;
        end else begin
          rdata_beat++;
        end
      end
    end
  end

  // traffic
  int next_tag;
  int next_cid;

  task automatic add_commands(int count);
    pnf_desc_t desc;
    for (int i = 0; i < count; i++) begin
      for (int word = 0; word < 16; word++) begin
        desc[32*word+:32] = $urandom;
      end
      cmd_queue.push_back(desc);
      cmd_expect.push_back(desc);
    end
  endtask

  task automatic add_programs(int count);
    for (int i = 0; i < count; i++) begin
      request_cid[next_tag] = next_cid;
      program_queue.push_back(next_tag);
      next_tag = (next_tag + 1) % NUM_TAGS;
      next_cid = (next_cid + 7) % 65536;
    end
  endtask

  task automatic add_reads(int count);
    for (int i = 0; i < count; i++) begin
      read_queue.push_back('{tag: next_tag, cid: next_cid,
                             fail_map: chance(30) ? 16'($urandom) : 16'h0000});
      next_tag = (next_tag + 1) % NUM_TAGS;
      next_cid = (next_cid + 7) % 65536;
    end
  endtask

  task automatic add_completions(int count);
    pnf_cqe_t entry;
    for (int i = 0; i < count; i++) begin
      entry = pnf_cqe_t'({$urandom, $urandom, $urandom, $urandom});
      entry.status = 4'($urandom_range(11));
      fe_cqe_queue.push_back(entry);
    end
  endtask

  function automatic bit traffic_idle();
    return cmd_queue.size() == 0 && cmd_expect.size() == 0 && program_queue.size() == 0
           && programs_done == requests_seen && pages_sent == requests_seen
           && read_queue.size() == 0 && packet_expect.size() == 0 && !w_active
           && fe_cqe_queue.size() == 0 && cqe_expect.size() == 0 && !s_cmd_tvalid;
  endfunction

  task automatic wait_idle(int programs, int reads);
    int clocks;
    clocks = 0;
    while (clocks < TIMEOUT && !(traffic_idle() && programs_done >= programs && reads_done >= reads)) begin
      @(posedge clk);
      clocks++;
    end
    if (clocks >= TIMEOUT) begin
      error($sformatf("timeout: %0d of %0d programs, %0d of %0d reads, %0d pages sent",
                      programs_done, programs, reads_done, reads, pages_sent));
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic clear_counts();
    programs_done = 0;
    reads_done = 0;
    requests_seen = 0;
    pages_sent = 0;
    cmds_taken = 0;
    cqes_seen = 0;
    packets_seen = 0;
    host_beat = 0;
    host_next_index = 0;
    rdata_beat = 0;
    host_pages.delete();
    request_order.delete();
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
    errors = 0;
  endtask

  // reset with every model cleared, then cfg_init_done after a few clocks
  task automatic apply_reset(int init_delay);
    @(negedge clk);
    rst_n = 1'b0;
    cfg_init_done = 1'b0;
    cmd_queue.delete();
    cmd_expect.delete();
    program_queue.delete();
    read_queue.delete();
    packet_expect.delete();
    fe_cqe_queue.delete();
    cqe_expect.delete();
    s_cmd_tvalid = 1'b0;
    s_wdata_tvalid = 1'b0;
    clear_counts();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        repeat (init_delay) @(posedge clk);
        @(negedge clk);
        cfg_init_done = 1'b1;
      end
    join_none
  endtask

  // every stream port closed while in reset
  always @(posedge clk) begin
    if (!rst_n && (s_cmd_tready || s_wdata_tready || m_rdata_tvalid || m_cmpl_tvalid)) begin
      error("a stream port is open in reset");
    end
  end

  task automatic test_commands();
    test_name = "commands";
    apply_reset(5);
    ready_percent = 60;
    valid_percent = 70;
    add_commands(60);
    wait_idle(0, 0);
    if (cmds_taken != 60) begin
      error($sformatf("%0d of 60 descriptors taken", cmds_taken));
    end
    finish_test();
  endtask

  // with the front end always ready, s_cmd takes one descriptor per clock,
  // and with it stalled, exactly two wait inside the block
  task automatic test_command_rate();
    int start_taken;
    test_name = "command_rate";
    apply_reset(5);
    ready_percent = 100;
    valid_percent = 100;
    add_commands(200);
    while (cmds_taken < 10) begin
      @(posedge clk);
    end
    start_taken = cmds_taken;
    repeat (100) @(posedge clk);
    if (cmds_taken - start_taken != 100) begin
      error($sformatf("%0d descriptors in 100 clocks", cmds_taken - start_taken));
    end
    ready_percent = 0;
    repeat (50) @(posedge clk);
    start_taken = cmds_taken;
    repeat (50) @(posedge clk);
    if (cmds_taken != start_taken || s_cmd_tready || cmd_expect.size() != cmd_queue.size() + 2) begin
      error($sformatf("%0d descriptors inside the block with the front end stalled, expected 2",
                      cmd_expect.size() - cmd_queue.size()));
    end
    ready_percent = 100;
    wait_idle(0, 0);
    if (cmds_taken != 200) begin
      error($sformatf("%0d of 200 descriptors taken", cmds_taken));
    end
    finish_test();
  endtask

  // with every port at full rate a page of 513 beats crosses s_wdata in
  // 514 clocks, because each burst starts in the clock the one before ends
  // and only the change of page costs a clock
  task automatic test_wdata_rate();
    test_name = "wdata_rate";
    apply_reset(5);
    ready_percent = 100;
    valid_percent = 100;
    page_span_worst = 0;
    page_spans = 0;
    add_programs(12);
    wait_idle(12, 0);
    if (page_spans != 12 || page_span_worst > PAGE_BEATS + 1) begin
      error($sformatf("a page took %0d clocks on s_wdata over %0d pages, limit %0d", page_span_worst, page_spans,
                      PAGE_BEATS + 1));
    end
    $display("wdata_rate: worst page %0d clocks for %0d beats", page_span_worst, PAGE_BEATS);
    finish_test();
  endtask

  task automatic test_programs();
    test_name = "programs";
    apply_reset(5);
    ready_percent = 70;
    valid_percent = 80;
    add_programs(40);
    wait_idle(40, 0);
    finish_test();
  endtask

  // B's metadata read comes first, then A's, then A's data reads take the
  // open places before any of B's, while the host sends B's page first
  task automatic test_review();
    int tag_a;
    int tag_b;
    test_name = "review_order";
    apply_reset(5);
    ready_percent = 100;
    valid_percent = 100;
    ar_prefer = 1;
    tag_b = next_tag;
    tag_a = next_tag + 1;
    add_programs(2);
    wait_idle(2, 0);
    ar_prefer = -1;
    if (request_order.size() != 2 || request_order[0] != tag_b || request_order[1] != tag_a) begin
      error("requests not in the order of the metadata reads");
    end
    finish_test();
  endtask

  task automatic test_reads();
    test_name = "reads";
    apply_reset(5);
    ready_percent = 60;
    valid_percent = 75;
    add_reads(40);
    wait_idle(0, 40);
    finish_test();
  endtask

  task automatic test_mixed(string name, int percent);
    test_name = name;
    apply_reset(5);
    ready_percent = percent;
    valid_percent = percent;
    add_commands(30);
    add_programs(30);
    add_reads(30);
    add_completions(60);
    wait_idle(30, 30);
    if (cqes_seen != 60) begin
      error($sformatf("%0d of 60 completions seen", cqes_seen));
    end
    finish_test();
  endtask

  // reset in mid-traffic, then an offer on every port in the first clock
  task automatic test_reset();
    int first_tag;
    test_name = "reset_mid_traffic";
    apply_reset(5);
    ready_percent = 70;
    valid_percent = 80;
    add_commands(20);
    add_programs(20);
    add_reads(20);
    add_completions(20);
    repeat ($urandom_range(3000, 1500)) @(posedge clk);
    if (pages_sent == 0 || packets_seen == 0) begin
      error("no traffic before the reset");
    end

    // reset with everything still offered
    @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    cfg_init_done = 1'b0;
    host_eager = 1'b1;
    ready_percent = 100;
    valid_percent = 100;
    @(negedge clk);
    cmd_queue.delete();
    cmd_expect.delete();
    program_queue.delete();
    read_queue.delete();
    packet_expect.delete();
    fe_cqe_queue.delete();
    cqe_expect.delete();
    clear_counts();
    first_tag = next_tag;
    add_commands(1);
    add_programs(1);
    add_reads(1);
    add_completions(1);
    s_cmd_tvalid = 1'b1;
    s_cmd_tdata = cmd_queue[0];
    s_wdata_tvalid = 1'b1;
    s_wdata_tdata = page_word(0, 0);
    s_wdata_tlast = 1'b0;
    m_rdata_tready = 1'b1;
    m_cmpl_tready = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        repeat (20) @(posedge clk);
        @(negedge clk);
        cfg_init_done = 1'b1;
      end
    join_none

    // first clock after reset
    @(posedge clk);
    if (s_cmd_tready || s_wdata_tready) begin
      error("s_cmd or s_wdata took a transfer in the first clock");
    end
    if (m_rdata_tvalid || m_cmpl_tvalid) begin
      error("m_rdata or m_cmpl offered data left from before the reset");
    end
    host_eager = 1'b0;
    ready_percent = 70;
    valid_percent = 80;
    wait_idle(1, 1);
    if (cmds_taken != 1 || cqes_seen != 1 || request_order.size() != 1 || request_order[0] != first_tag) begin
      error("a transfer offered in the first clock was lost");
    end
    add_commands(20);
    add_programs(20);
    add_reads(20);
    add_completions(20);
    wait_idle(21, 21);
    finish_test();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    errors = 0;
    next_tag = 0;
    next_cid = 16'h100;
    host_eager = 1'b0;
    ar_prefer = -1;
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    cfg_init_done = 1'b0;
    s_cmd_tvalid = 1'b0;
    s_cmd_tdata = '0;
    s_wdata_tvalid = 1'b0;
    s_wdata_tdata = '0;
    s_wdata_tlast = 1'b0;
    m_rdata_tready = 1'b0;
    m_cmpl_tready = 1'b0;

    test_commands();
    test_command_rate();
    test_wdata_rate();
    test_programs();
    test_review();
    test_reads();
    test_mixed("mixed_backpressure", 50);
    test_mixed("mixed_full_rate", 100);
    test_reset();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
