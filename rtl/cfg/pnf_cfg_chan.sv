module pnf_cfg_chan
  import pnf_pkg::*;
  import pnf_cfg_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  // register access from the slave
  input  logic                   bus_chan_req_valid,
  input  logic                   bus_chan_req_write,
  input  logic                   bus_chan_req_bank,
  input  logic                   bus_chan_req_active,
  input  logic [BANK_WORD_W-1:0] bus_chan_req_word,
  input  logic [31:0]            bus_chan_req_wdata,
  output logic                   chan_bus_resp_valid,
  output logic                   chan_bus_resp_error,
  output logic [31:0]            chan_bus_resp_rdata,
  output logic                   chan_bus_init_done,

  // channel configuration
  output logic                              cfg_offline,
  output logic                              cfg_abort,
  output logic             [NUM_CE-1:0]     cfg_ce_enable,
  output logic                              cfg_wp,
  output logic             [EPOCH_W-1:0]    cfg_epoch,
  output pnf_profile_t     [1:0]            cfg_profile,
  output pnf_entry_table_t [1:0]            cfg_entries,
  output logic             [1:0][RETRY_STEP_W-1:0] cfg_retry_len,
  output pnf_ldpc_cfg_t    [1:0]            cfg_ldpc,
  input  logic                              seq_cfg_init_done,
  input  logic             [1:0]            sched_cfg_bank_busy,
  input  logic                              sched_cfg_sweep_busy,

  // sequencer read ports
  input  logic                    seq_cfg_mi_req,
  input  logic                    seq_cfg_mi_bank,
  input  logic [SEQ_PC_W-1:0]     seq_cfg_mi_pc,
  output logic [31:0]             cfg_seq_mi_data,
  input  logic                    seq_cfg_retry_req,
  input  logic                    seq_cfg_retry_soft,
  input  logic                    seq_cfg_retry_bank,
  input  logic [CLUN_W-1:0]       seq_cfg_retry_lun,
  input  logic [RETRY_STEP_W-1:0] seq_cfg_retry_step,
  output logic [31:0]             cfg_seq_retry_data
);

  localparam int unsigned SEQ_RAM_DEPTH = 2 * SEQ_DEPTH;
  localparam int unsigned SEQ_ADDR_W = SEQ_PC_W + 1;
  localparam int unsigned RETRY_ADDR_W = CLUN_W + RETRY_STEP_W;
  localparam int unsigned RETRY_DEPTH = LUNS_PER_CH * RETRY_STEPS;
  localparam int unsigned SOFT_TABLE_ADDR_W = CLUN_W + SOFT_ENTRY_W;
  localparam int unsigned SOFT_DEPTH = LUNS_PER_CH * SOFT_ENTRIES;
  localparam int unsigned INIT_DEPTH = (RETRY_DEPTH > SEQ_RAM_DEPTH) ? RETRY_DEPTH : SEQ_RAM_DEPTH;
  localparam int unsigned INIT_COUNT_W = $clog2(INIT_DEPTH) + 1;

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_ACCESS,
    ST_RAM_DATA,
    ST_COPY,
    ST_RESP
  } pnf_cfg_chan_state_e;

  pnf_cfg_chan_state_e state_q;

  // request latch
  logic                   req_write_q;
  logic                   req_bank_q;
  logic                   req_active_q;
  logic [BANK_WORD_W-1:0] req_word_q;
  logic [31:0]            req_wdata_q;

  // channel registers
  logic                    offline_q;
  logic                    wp_q;
  logic [NUM_CE-1:0]       ce_enable_q;
  logic [EPOCH_W-1:0]      epoch_q;
  logic                    abort_q;
  pnf_profile_t            profile_q [2];
  pnf_entry_table_t        entries_q [2];
  logic [RETRY_STEP_W-1:0] retry_len_q [2];
  pnf_ldpc_cfg_t           ldpc_q [2];

  logic active_bank;
  logic shadow_bank;
  logic shadow_busy;
  logic target_bank;

  // ram ports, both sequence banks in one ram with the bank in the top address bit
  logic                    seq_ram_en;
  logic                    seq_ram_we;
  logic [SEQ_ADDR_W-1:0]   seq_ram_addr;
  logic [31:0]             seq_ram_wdata;
  logic [31:0]             seq_ram_rdata;
  logic                    seq_port_free;
  logic                    retry_ram_we [2];
  logic [RETRY_ADDR_W-1:0] retry_ram_waddr;
  logic [31:0]             retry_ram_wdata;
  logic                    retry_ram_re [2];
  logic [RETRY_ADDR_W-1:0] retry_ram_raddr [2];
  logic [31:0]             retry_ram_rdata [2];
  logic                    retry_rdata_bank_q;
  logic                    retry_rdata_soft_q;
  logic                         soft_ram_we [2];
  logic [SOFT_TABLE_ADDR_W-1:0] soft_ram_waddr;
  logic [31:0]                  soft_ram_wdata;
  logic                         soft_ram_re [2];
  logic [SOFT_TABLE_ADDR_W-1:0] soft_ram_raddr [2];
  logic [31:0]                  soft_ram_rdata [2];
  logic                         seq_retry_lookup;
  logic                         seq_soft_lookup;

  // init and copy
  logic [INIT_COUNT_W-1:0] init_count_q;
  logic                    init_seq_we;
  logic                    init_retry_we;
  logic                    init_soft_we;
  logic [SEQ_PC_W:0]       copy_seq_index_q;
  logic [RETRY_ADDR_W:0]   copy_retry_index_q;
  logic                    copy_seq_read;
  logic                    copy_seq_write;
  logic                    copy_retry_read;
  logic                    copy_soft_read;
  logic                    copy_soft_write_q;
  logic                    copy_seq_fresh_q;
  logic                    copy_seq_held_q;
  logic [31:0]             copy_seq_data_q;
  logic                    copy_retry_write_q;
  logic [SEQ_PC_W-1:0]     copy_seq_waddr_q;
  logic [RETRY_ADDR_W-1:0] copy_retry_waddr_q;
  logic                    copy_done;
  logic                    copy_start;

  // access decode
  pnf_bank_area_e area;
  logic           ram_port_free;
  logic           seq_area;
  logic           soft_area;
  logic           access_error;
  logic           access_ram_read;
  logic           access_ram_wait;
  logic [31:0]    access_rdata;
  logic           ctrl_write;
  logic           commit;

  logic        resp_error_q;
  logic [31:0] resp_rdata_q;

  assign active_bank = epoch_q[0];
  assign shadow_bank = ~epoch_q[0];
  assign shadow_busy = sched_cfg_bank_busy[shadow_bank];
  assign target_bank = req_active_q ? active_bank : shadow_bank;
  assign area = req_bank_q ? bank_area(req_word_q) : BANK_AREA_NONE;
  assign seq_area = (area == BANK_AREA_SEQ);
  assign soft_area = (area == BANK_AREA_SOFT);
  assign seq_retry_lookup = seq_cfg_retry_req && !seq_cfg_retry_soft;
  assign seq_soft_lookup = seq_cfg_retry_req && seq_cfg_retry_soft;

  // The sequencer never fetches in two clocks in a row, so every other user of the table port
  // waits at most one clock.
  assign seq_port_free = !seq_cfg_mi_req;

  // request latch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_write_q <= 1'b0;
      req_bank_q <= 1'b0;
      req_active_q <= 1'b0;
      req_word_q <= '0;
      req_wdata_q <= '0;
    end else if (bus_chan_req_valid && (state_q == ST_IDLE)) begin
      req_write_q <= bus_chan_req_write;
      req_bank_q <= bus_chan_req_bank;
      req_active_q <= bus_chan_req_active;
      req_word_q <= bus_chan_req_word;
      req_wdata_q <= bus_chan_req_wdata;
    end
  end

  // access decode and checks
  always_comb begin
    access_error = 1'b0;
    access_ram_read = 1'b0;
    access_ram_wait = 1'b0;
    access_rdata = '0;
    ctrl_write = 1'b0;
    commit = 1'b0;
    copy_start = 1'b0;
    if (seq_area) begin
      ram_port_free = seq_port_free;
    end else if (soft_area) begin
      ram_port_free = !(seq_soft_lookup && (seq_cfg_retry_bank == target_bank));
    end else begin
      ram_port_free = !(seq_retry_lookup && (seq_cfg_retry_bank == target_bank));
    end

    if (!req_bank_q) begin
      unique case (req_word_q[2:0])
        REG_CH_CTRL: begin
          access_rdata[0] = offline_q;
          access_rdata[1] = wp_q;
          access_rdata[8 +: NUM_CE] = ce_enable_q;
          ctrl_write = req_write_q;
        end
        REG_CH_ABORT: begin
        end
        REG_CH_STATUS: begin
          access_rdata[EPOCH_W-1:0] = epoch_q;
          access_rdata[8] = offline_q;
          access_rdata[9] = shadow_busy;
          access_rdata[10] = sched_cfg_bank_busy[active_bank];
          access_rdata[11] = sched_cfg_sweep_busy;
          access_rdata[12] = seq_cfg_init_done;
          access_error = req_write_q;
        end
        REG_CH_COMMIT: begin
          if (req_write_q && req_wdata_q[0]) begin
            access_error = shadow_busy;
            commit = !shadow_busy;
          end
        end
        REG_CH_COPY: begin
          if (req_write_q && req_wdata_q[0]) begin
            access_error = shadow_busy;
            copy_start = !shadow_busy;
          end
        end
        default: access_error = 1'b1;
      endcase
      if (req_word_q[BANK_WORD_W-1:3] != '0) begin
        access_error = 1'b1;
        ctrl_write = 1'b0;
        commit = 1'b0;
        copy_start = 1'b0;
      end
    end else if (area == BANK_AREA_NONE) begin
      access_error = 1'b1;
    end else if (req_write_q) begin
      access_error = req_active_q || shadow_busy;
      access_ram_wait = seq_area && !access_error && !seq_port_free;
    end else begin
      unique case (area)
        BANK_AREA_PROFILE: begin
          if (req_word_q == BANK_LDPC_CFG) begin
            access_rdata = ldpc_read(ldpc_q[target_bank]);
          end else if (req_word_q == BANK_SOFT_MAG) begin
            access_rdata = 32'(ldpc_q[target_bank].soft_mag);
          end else begin
            access_rdata =
              profile_read(profile_q[target_bank], retry_len_q[target_bank], req_word_q[5:0]);
          end
        end
        BANK_AREA_ENTRY: access_rdata = entry_read(entries_q[target_bank][req_word_q[3:0]]);
        default: begin
          access_ram_read = ram_port_free;
          access_ram_wait = !ram_port_free;
        end
      endcase
    end
  end

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
    end else begin
      unique case (state_q)
        ST_INIT: begin
          if (init_count_q == INIT_COUNT_W'(INIT_DEPTH - 1)) begin
            state_q <= ST_IDLE;
          end
        end
        ST_IDLE: begin
          if (bus_chan_req_valid) begin
            state_q <= ST_ACCESS;
          end
        end
        ST_ACCESS: begin
          if (copy_start) begin
            state_q <= ST_COPY;
          end else if (access_ram_read) begin
            state_q <= ST_RAM_DATA;
          end else if (!access_ram_wait) begin
            state_q <= ST_RESP;
          end
        end
        ST_RAM_DATA: state_q <= ST_RESP;
        ST_COPY: begin
          if (copy_done) begin
            state_q <= ST_RESP;
          end
        end
        ST_RESP: state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_error_q <= 1'b0;
      resp_rdata_q <= '0;
    end else if (state_q == ST_ACCESS) begin
      resp_error_q <= access_error;
      resp_rdata_q <= access_rdata;
    end else if (state_q == ST_RAM_DATA) begin
      resp_rdata_q <= seq_area ? seq_ram_rdata
                    : soft_area ? soft_ram_rdata[target_bank]
                    : retry_ram_rdata[target_bank];
    end
  end

  assign chan_bus_resp_valid = (state_q == ST_RESP);
  assign chan_bus_resp_error = resp_error_q;
  assign chan_bus_resp_rdata = resp_rdata_q;
  assign chan_bus_init_done = (state_q != ST_INIT);

  // channel control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_q <= 1'b0;
      wp_q <= 1'b0;
      ce_enable_q <= '1;
      epoch_q <= '0;
      abort_q <= 1'b0;
    end else begin
      abort_q <= (state_q == ST_ACCESS) && !req_bank_q && req_write_q &&
                 (req_word_q == BANK_WORD_W'(REG_CH_ABORT)) && req_wdata_q[0];
      if ((state_q == ST_ACCESS) && ctrl_write) begin
        offline_q <= req_wdata_q[0];
        wp_q <= req_wdata_q[1];
        ce_enable_q <= req_wdata_q[8 +: NUM_CE];
      end
      if ((state_q == ST_ACCESS) && commit) begin
        epoch_q <= epoch_q + EPOCH_W'(1);
      end
    end
  end

  // banked flops
  logic bank_copy;
  logic bank_write;

  assign bank_copy = (state_q == ST_ACCESS) && copy_start;
  assign bank_write = (state_q == ST_ACCESS) && req_write_q && !access_error && !access_ram_wait;

  // each bank loads from its own flops or from the other bank, never through a bank mux, so
  // synthesis can fold every hold path into the flop enable
  for (genvar b = 0; b < 2; b++) begin : g_bank_flops
    logic copy_here;
    logic write_here;

    assign copy_here = bank_copy && (shadow_bank == 1'(b));
    assign write_here = bank_write && (shadow_bank == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        profile_q[b] <= pnf_seq_default_pkg::default_profile();
        entries_q[b] <= pnf_seq_default_pkg::default_entries();
        retry_len_q[b] <= '0;
        ldpc_q[b] <= LDPC_CFG_RESET;
      end else if (copy_here) begin
        profile_q[b] <= profile_q[1-b];
        entries_q[b] <= entries_q[1-b];
        retry_len_q[b] <= retry_len_q[1-b];
        ldpc_q[b] <= ldpc_q[1-b];
      end else if (write_here) begin
        if (area == BANK_AREA_PROFILE) begin
          if (req_word_q == BANK_RETRY_LEN) begin
            retry_len_q[b] <= req_wdata_q[RETRY_STEP_W-1:0];
          end else if (req_word_q == BANK_LDPC_CFG) begin
            ldpc_q[b] <= '{
              soft_len: soft_len_clamp(req_wdata_q[26:24]),
              soft_mag: ldpc_q[b].soft_mag,
              hard_mag: req_wdata_q[2:0],
              hard_iter_limit: req_wdata_q[13:8],
              soft_iter_limit: req_wdata_q[21:16]
            };
          end else if (req_word_q == BANK_SOFT_MAG) begin
            ldpc_q[b].soft_mag <= req_wdata_q[$bits(pnf_soft_mag_t)-1:0];
          end else begin
            profile_q[b] <=
              profile_write(profile_q[b], req_word_q[5:0], req_wdata_q[TIMEOUT_W-1:0]);
          end
        end else if (area == BANK_AREA_ENTRY) begin
          entries_q[b][req_word_q[3:0]] <=
            entry_write(req_wdata_q[31], req_wdata_q[8], req_wdata_q[SEQ_PC_W-1:0]);
        end
      end
    end
  end

  // reset contents load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
    end else if (state_q == ST_INIT) begin
      init_count_q <= init_count_q + INIT_COUNT_W'(1);
    end
  end

  assign init_seq_we = (state_q == ST_INIT) && (init_count_q < INIT_COUNT_W'(SEQ_RAM_DEPTH));
  assign init_retry_we = (state_q == ST_INIT) && (init_count_q < INIT_COUNT_W'(RETRY_DEPTH));
  assign init_soft_we = (state_q == ST_INIT) && (init_count_q < INIT_COUNT_W'(SOFT_DEPTH));

  // copy engine, active to shadow, in clocks the sequencer leaves free
  // A sequence word takes a read and a write clock on the one port. When a fetch takes the clock
  // after the read, the word is held in copy_seq_data_q, because the fetch replaces the ram output.
  assign copy_seq_write = (state_q == ST_COPY) && seq_port_free
                          && (copy_seq_fresh_q || copy_seq_held_q);
  assign copy_seq_read = (state_q == ST_COPY) && seq_port_free && !copy_seq_fresh_q
                         && !copy_seq_held_q && !copy_seq_index_q[SEQ_PC_W];
  // the soft table is copied in step with the first part of the retry table, so a lookup of
  // either table in the active bank holds both
  assign copy_retry_read = (state_q == ST_COPY) && !copy_retry_index_q[RETRY_ADDR_W] &&
                           !(seq_cfg_retry_req && (seq_cfg_retry_bank == active_bank));
  assign copy_soft_read = copy_retry_read
                          && (copy_retry_index_q < (RETRY_ADDR_W + 1)'(SOFT_DEPTH));
  assign copy_done = copy_seq_index_q[SEQ_PC_W] && copy_retry_index_q[RETRY_ADDR_W] &&
                     !copy_seq_fresh_q && !copy_seq_held_q && !copy_retry_write_q &&
                     !copy_soft_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_seq_index_q <= '0;
      copy_retry_index_q <= '0;
      copy_seq_fresh_q <= 1'b0;
      copy_seq_held_q <= 1'b0;
      copy_retry_write_q <= 1'b0;
      copy_soft_write_q <= 1'b0;
      copy_seq_waddr_q <= '0;
      copy_retry_waddr_q <= '0;
    end else begin
      if (state_q != ST_COPY) begin
        copy_seq_index_q <= '0;
        copy_retry_index_q <= '0;
      end else begin
        if (copy_seq_read) begin
          copy_seq_index_q <= copy_seq_index_q + (SEQ_PC_W + 1)'(1);
        end
        if (copy_retry_read) begin
          copy_retry_index_q <= copy_retry_index_q + (RETRY_ADDR_W + 1)'(1);
        end
      end
      copy_seq_fresh_q <= copy_seq_read;
      copy_seq_held_q <= (copy_seq_held_q || copy_seq_fresh_q) && !copy_seq_write;
      copy_retry_write_q <= copy_retry_read;
      copy_soft_write_q <= copy_soft_read;
      if (copy_seq_read) begin
        copy_seq_waddr_q <= copy_seq_index_q[SEQ_PC_W-1:0];
      end
      if (copy_retry_read) begin
        copy_retry_waddr_q <= copy_retry_index_q[RETRY_ADDR_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_seq_fresh_q && !copy_seq_write) begin
      copy_seq_data_q <= seq_ram_rdata;
    end
  end

  // sequence table port, the sequencer first
  always_comb begin
    seq_ram_en = 1'b0;
    seq_ram_we = 1'b0;
    seq_ram_addr = {seq_cfg_mi_bank, seq_cfg_mi_pc};
    seq_ram_wdata = req_wdata_q;

    if (seq_cfg_mi_req) begin
      seq_ram_en = 1'b1;
    end else if (init_seq_we) begin
      seq_ram_en = 1'b1;
      seq_ram_we = 1'b1;
      seq_ram_addr = init_count_q[SEQ_ADDR_W-1:0];
      seq_ram_wdata = pnf_seq_default_pkg::default_mi(init_count_q[SEQ_PC_W-1:0]);
    end else if (copy_seq_write) begin
      seq_ram_en = 1'b1;
      seq_ram_we = 1'b1;
      seq_ram_addr = {shadow_bank, copy_seq_waddr_q};
      seq_ram_wdata = copy_seq_fresh_q ? seq_ram_rdata : copy_seq_data_q;
    end else if (copy_seq_read) begin
      seq_ram_en = 1'b1;
      seq_ram_addr = {active_bank, copy_seq_index_q[SEQ_PC_W-1:0]};
    end else if ((state_q == ST_ACCESS) && seq_area && req_write_q && !access_error) begin
      seq_ram_en = 1'b1;
      seq_ram_we = 1'b1;
      seq_ram_addr = {shadow_bank, req_word_q[SEQ_PC_W-1:0]};
    end else if ((state_q == ST_ACCESS) && seq_area && access_ram_read) begin
      seq_ram_en = 1'b1;
      seq_ram_addr = {target_bank, req_word_q[SEQ_PC_W-1:0]};
    end
  end

  // retry table write ports
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      retry_ram_we[b] = 1'b0;
    end
    retry_ram_waddr = req_word_q[RETRY_ADDR_W-1:0];
    retry_ram_wdata = req_wdata_q;

    if (state_q == ST_INIT) begin
      retry_ram_waddr = init_count_q[RETRY_ADDR_W-1:0];
      retry_ram_wdata = '0;
      for (int b = 0; b < 2; b++) begin
        retry_ram_we[b] = init_retry_we;
      end
    end else if (state_q == ST_COPY) begin
      retry_ram_waddr = copy_retry_waddr_q;
      retry_ram_wdata = retry_ram_rdata[active_bank];
      retry_ram_we[shadow_bank] = copy_retry_write_q;
    end else if ((state_q == ST_ACCESS) && req_write_q && !access_error) begin
      retry_ram_we[shadow_bank] = (area == BANK_AREA_RETRY);
    end
  end

  // retry table read ports, the sequencer always wins
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      retry_ram_re[b] = seq_retry_lookup && (seq_cfg_retry_bank == 1'(b));
      retry_ram_raddr[b] = {seq_cfg_retry_lun, seq_cfg_retry_step};
    end

    if (copy_retry_read) begin
      retry_ram_re[active_bank] = 1'b1;
      retry_ram_raddr[active_bank] = copy_retry_index_q[RETRY_ADDR_W-1:0];
    end

    if ((state_q == ST_ACCESS) && access_ram_read && (area == BANK_AREA_RETRY)) begin
      retry_ram_re[target_bank] = 1'b1;
      retry_ram_raddr[target_bank] = req_word_q[RETRY_ADDR_W-1:0];
    end
  end

  // soft table write ports
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      soft_ram_we[b] = 1'b0;
    end
    soft_ram_waddr = req_word_q[SOFT_TABLE_ADDR_W-1:0];
    soft_ram_wdata = req_wdata_q;

    if (state_q == ST_INIT) begin
      soft_ram_waddr = init_count_q[SOFT_TABLE_ADDR_W-1:0];
      soft_ram_wdata = '0;
      for (int b = 0; b < 2; b++) begin
        soft_ram_we[b] = init_soft_we;
      end
    end else if (state_q == ST_COPY) begin
      soft_ram_waddr = copy_retry_waddr_q[SOFT_TABLE_ADDR_W-1:0];
      soft_ram_wdata = soft_ram_rdata[active_bank];
      soft_ram_we[shadow_bank] = copy_soft_write_q;
    end else if ((state_q == ST_ACCESS) && req_write_q && !access_error) begin
      soft_ram_we[shadow_bank] = soft_area;
    end
  end

  // soft table read ports, the sequencer always wins
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      soft_ram_re[b] = seq_soft_lookup && (seq_cfg_retry_bank == 1'(b));
      soft_ram_raddr[b] = {seq_cfg_retry_lun, seq_cfg_retry_step[SOFT_ENTRY_W-1:0]};
    end

    if (copy_soft_read) begin
      soft_ram_re[active_bank] = 1'b1;
      soft_ram_raddr[active_bank] = copy_retry_index_q[SOFT_TABLE_ADDR_W-1:0];
    end

    if ((state_q == ST_ACCESS) && access_ram_read && soft_area) begin
      soft_ram_re[target_bank] = 1'b1;
      soft_ram_raddr[target_bank] = req_word_q[SOFT_TABLE_ADDR_W-1:0];
    end
  end

  // lookup data bank and table, one clock behind the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_rdata_bank_q <= 1'b0;
      retry_rdata_soft_q <= 1'b0;
    end else if (seq_cfg_retry_req) begin
      retry_rdata_bank_q <= seq_cfg_retry_bank;
      retry_rdata_soft_q <= seq_cfg_retry_soft;
    end
  end

  assign cfg_seq_mi_data = seq_ram_rdata;
  assign cfg_seq_retry_data = retry_rdata_soft_q ? soft_ram_rdata[retry_rdata_bank_q]
                                                 : retry_ram_rdata[retry_rdata_bank_q];

  pnf_ram_1p #(
    .DEPTH(SEQ_RAM_DEPTH),
    .WIDTH(32)
  ) u_seq_ram (
    .clk      (clk),
    .ram_en   (seq_ram_en),
    .ram_we   (seq_ram_we),
    .ram_addr (seq_ram_addr),
    .ram_wdata(seq_ram_wdata),
    .ram_rdata(seq_ram_rdata)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    pnf_ram_1r1w #(
      .DEPTH(RETRY_DEPTH),
      .WIDTH(32)
    ) u_retry_ram (
      .clk      (clk),
      .ram_we   (retry_ram_we[b]),
      .ram_waddr(retry_ram_waddr),
      .ram_wdata(retry_ram_wdata),
      .ram_re   (retry_ram_re[b]),
      .ram_raddr(retry_ram_raddr[b]),
      .ram_rdata(retry_ram_rdata[b])
    );

    pnf_ram_1r1w #(
      .DEPTH(SOFT_DEPTH),
      .WIDTH(32)
    ) u_soft_ram (
      .clk      (clk),
      .ram_we   (soft_ram_we[b]),
      .ram_waddr(soft_ram_waddr),
      .ram_wdata(soft_ram_wdata),
      .ram_re   (soft_ram_re[b]),
      .ram_raddr(soft_ram_raddr[b]),
      .ram_rdata(soft_ram_rdata[b])
    );

    assign cfg_profile[b] = profile_q[b];
    assign cfg_entries[b] = entries_q[b];
    assign cfg_retry_len[b] = retry_len_q[b];
    assign cfg_ldpc[b] = ldpc_q[b];
  end

  assign cfg_offline = offline_q;
  assign cfg_abort = abort_q;
  assign cfg_ce_enable = ce_enable_q;
  assign cfg_wp = wp_q;
  assign cfg_epoch = epoch_q;

endmodule
