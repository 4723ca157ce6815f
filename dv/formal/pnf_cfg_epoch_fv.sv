module pnf_cfg_epoch_fv
  import pnf_pkg::*;
#(
  parameter bit CHECK_BANKS = 1'b1,
  parameter bit CHECK_TRANSFERS = 1'b1,
  localparam int unsigned NUM_CH = 2,
  localparam int unsigned NUM_CE = 1,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input logic clk,
  input logic rst_n,

  input logic                   s_axil_awvalid,
  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input logic [2:0]             s_axil_awprot,
  input logic                   s_axil_wvalid,
  input logic [31:0]            s_axil_wdata,
  input logic [3:0]             s_axil_wstrb,
  input logic                   s_axil_bready,
  input logic                   s_axil_arvalid,
  input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input logic [2:0]             s_axil_arprot,
  input logic                   s_axil_rready,

  input logic [15:0] ring_cfg_sq_head,
  input logic [15:0] ring_cfg_cq_tail,
  input logic        fe_cfg_irq_status,
  input logic [8:0]  fe_cfg_tags_free,

  input logic [NUM_CH-1:0]                   seq_cfg_init_done,
  input logic [NUM_CH-1:0]                   seq_cfg_mi_req,
  input logic [NUM_CH-1:0]                   seq_cfg_mi_bank,
  input logic [NUM_CH-1:0][SEQ_PC_W-1:0]     seq_cfg_mi_pc,
  input logic [NUM_CH-1:0]                   seq_cfg_retry_req,
  input logic [NUM_CH-1:0]                   seq_cfg_retry_soft,
  input logic [NUM_CH-1:0]                   seq_cfg_retry_bank,
  input logic [NUM_CH-1:0][CLUN_W-1:0]       seq_cfg_retry_lun,
  input logic [NUM_CH-1:0][RETRY_STEP_W-1:0] seq_cfg_retry_step,

  input logic [NUM_CH-1:0][1:0] sched_cfg_bank_busy,
  input logic [NUM_CH-1:0]      sched_cfg_sweep_busy,

  input logic [NUM_LUNS-1:0]       sched_cfg_lun_failed,
  input logic [NUM_LUNS-1:0][15:0] cmpl_cfg_err_count,
  input logic [NUM_LUNS-1:0][15:0] cmpl_cfg_soft_count
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // encodings of the channel unit's states
  localparam logic [2:0] CHAN_INIT = 3'd0;
  localparam logic [2:0] CHAN_COPY = 3'd4;

  // one reset clock, then free running
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic                   s_axil_bvalid;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_arready;
  logic                   s_axil_rvalid;
  logic [31:0]            s_axil_rdata;
  logic [1:0]             s_axil_rresp;
  logic                   cfg_init_done;
  pnf_ring_cfg_t          cfg_ring;
  logic                   cfg_sq_doorbell_valid;
  logic [15:0]            cfg_sq_doorbell_tail;
  logic                   cfg_cq_doorbell_valid;
  logic [15:0]            cfg_cq_doorbell_head;
  pnf_irq_cfg_t           cfg_irq;
  logic                   cfg_irq_clear;

  logic             [NUM_CH-1:0]                     cfg_ch_offline;
  logic             [NUM_CH-1:0]                     cfg_ch_abort;
  logic             [NUM_CH-1:0][NUM_CE-1:0]         cfg_ch_ce_enable;
  logic             [NUM_CH-1:0]                     cfg_ch_wp;
  logic             [NUM_CH-1:0][EPOCH_W-1:0]        cfg_ch_epoch;
  pnf_profile_t     [NUM_CH-1:0][1:0]                cfg_ch_profile;
  pnf_entry_table_t [NUM_CH-1:0][1:0]                cfg_ch_entries;
  logic             [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len;
  logic             [NUM_CH-1:0][31:0]               cfg_seq_mi_data;
  logic             [NUM_CH-1:0][31:0]               cfg_seq_retry_data;
  pnf_lun_limits_t  [NUM_LUNS-1:0]                   cfg_lun_limits;
  logic             [NUM_LUNS-1:0]                   cfg_lun_clear_failed;

  pnf_cfg #(
    .NUM_CH(NUM_CH),
    .NUM_CE(NUM_CE)
  ) u_cfg (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awprot        (s_axil_awprot),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arprot        (s_axil_arprot),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .cfg_init_done        (cfg_init_done),
    .cfg_ring             (cfg_ring),
    .cfg_sq_doorbell_valid(cfg_sq_doorbell_valid),
    .cfg_sq_doorbell_tail (cfg_sq_doorbell_tail),
    .cfg_cq_doorbell_valid(cfg_cq_doorbell_valid),
    .cfg_cq_doorbell_head (cfg_cq_doorbell_head),
    .ring_cfg_sq_head     (ring_cfg_sq_head),
    .ring_cfg_cq_tail     (ring_cfg_cq_tail),
    .cfg_irq              (cfg_irq),
    .cfg_irq_clear        (cfg_irq_clear),
    .fe_cfg_irq_status    (fe_cfg_irq_status),
    .fe_cfg_tags_free     (fe_cfg_tags_free),
    .cfg_ch_offline       (cfg_ch_offline),
    .cfg_ch_abort         (cfg_ch_abort),
    .cfg_ch_ce_enable     (cfg_ch_ce_enable),
    .cfg_ch_wp            (cfg_ch_wp),
    .cfg_ch_epoch         (cfg_ch_epoch),
    .cfg_ch_profile       (cfg_ch_profile),
    .cfg_ch_entries       (cfg_ch_entries),
    .cfg_ch_retry_len     (cfg_ch_retry_len),
    .seq_cfg_init_done    (seq_cfg_init_done),
    .seq_cfg_mi_req       (seq_cfg_mi_req),
    .seq_cfg_mi_bank      (seq_cfg_mi_bank),
    .seq_cfg_mi_pc        (seq_cfg_mi_pc),
    .cfg_seq_mi_data      (cfg_seq_mi_data),
    .seq_cfg_retry_req    (seq_cfg_retry_req),
    .seq_cfg_retry_soft   (seq_cfg_retry_soft),
    .seq_cfg_retry_bank   (seq_cfg_retry_bank),
    .seq_cfg_retry_lun    (seq_cfg_retry_lun),
    .seq_cfg_retry_step   (seq_cfg_retry_step),
    .cfg_seq_retry_data   (cfg_seq_retry_data),
    .sched_cfg_bank_busy  (sched_cfg_bank_busy),
    .sched_cfg_sweep_busy (sched_cfg_sweep_busy),
    .cfg_lun_limits       (cfg_lun_limits),
    .cfg_lun_clear_failed (cfg_lun_clear_failed),
    .sched_cfg_lun_failed (sched_cfg_lun_failed),
    .cmpl_cfg_err_count   (cmpl_cfg_err_count),
    .cmpl_cfg_soft_count  (cmpl_cfg_soft_count)
  );

  // write in flight, with its address and data once accepted
  logic                   aw_taken;
  logic                   w_taken;
  logic                   b_taken;
  logic                   write_open_q;
  logic                   aw_seen_q;
  logic                   w_seen_q;
  logic [AXIL_ADDR_W-1:0] write_addr_q;
  logic [31:0]            write_data_q;

  assign aw_taken = s_axil_awvalid && s_axil_awready;
  assign w_taken = s_axil_wvalid && s_axil_wready;
  assign b_taken = s_axil_bvalid && s_axil_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= 1'b0;
      aw_seen_q <= 1'b0;
      w_seen_q <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
    end else begin
      if (b_taken) begin
        write_open_q <= 1'b0;
        aw_seen_q <= 1'b0;
        w_seen_q <= 1'b0;
      end else begin
        if (aw_taken || w_taken) begin
          write_open_q <= 1'b1;
        end
        if (aw_taken) begin
          aw_seen_q <= 1'b1;
          write_addr_q <= s_axil_awaddr;
        end
        if (w_taken) begin
          w_seen_q <= 1'b1;
          write_data_q <= s_axil_wdata;
        end
      end
    end
  end

  // last clock's epochs, busy flags and banks
  logic [NUM_CH-1:0][EPOCH_W-1:0]             epoch_past_q;
  logic [NUM_CH-1:0][1:0]                     busy_past_q;
  pnf_profile_t     [NUM_CH-1:0][1:0]         profile_past_q;
  pnf_entry_table_t [NUM_CH-1:0][1:0]         entries_past_q;
  logic [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0]   retry_len_past_q;
  logic [NUM_CH-1:0][1:0]                     ram_write;
  logic [NUM_CH-1:0][1:0]                     ram_write_past_q;
  logic                                       init_done_past_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ram_write
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign ram_write[c][b] = (u_cfg.g_chan[c].u_chan.seq_ram_en && u_cfg.g_chan[c].u_chan.seq_ram_we
                                && (u_cfg.g_chan[c].u_chan.seq_ram_addr[SEQ_PC_W] == 1'(b)))
                             || u_cfg.g_chan[c].u_chan.retry_ram_we[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_past_q <= '0;
      busy_past_q <= '0;
      ram_write_past_q <= '0;
      init_done_past_q <= 1'b0;
    end else begin
      epoch_past_q <= cfg_ch_epoch;
      busy_past_q <= sched_cfg_bank_busy;
      ram_write_past_q <= ram_write;
      init_done_past_q <= cfg_init_done;
    end
  end

  always_ff @(posedge clk) begin
    profile_past_q <= cfg_ch_profile;
    entries_past_q <= cfg_ch_entries;
    retry_len_past_q <= cfg_ch_retry_len;
  end

  // The scheduler counts a new op against the bank of the epoch it read in the clock of its commit,
  // so a bank's busy flag can only rise one clock after that bank was active.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_busy_rule
    for (genvar b = 0; b < 2; b++) begin : g_bank
      always_comb begin
        if (rst_n && started_q) begin
          assume (!sched_cfg_bank_busy[c][b] || busy_past_q[c][b] || (epoch_past_q[c][0] == 1'(b)));
        end
      end
    end
  end

  // per channel: the write's kind, busy history and epoch changes
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    localparam logic [AXIL_ADDR_W-1:0] CTRL_BASE = AXIL_ADDR_W'(32'h0_1000 + 32'h20 * c);

    logic commit_write;
    logic copy_write;
    logic shadow_write;
    logic shadow_busy;
    logic busy_always_q;
    logic epoch_moved;
    logic epoch_moved_q;
    logic shadow_past;

    assign commit_write = write_open_q && aw_seen_q && w_seen_q && write_data_q[0]
                        && (write_addr_q[19:2] == (CTRL_BASE[19:2] + 18'h3));
    assign copy_write = write_open_q && aw_seen_q && w_seen_q && write_data_q[0]
                      && (write_addr_q[19:2] == (CTRL_BASE[19:2] + 18'h4));
    assign shadow_write = write_open_q && aw_seen_q && (write_addr_q[19:16] == 4'h1)
                        && (write_addr_q[15:13] == 3'(c)) && !write_addr_q[12];
    assign shadow_busy = sched_cfg_bank_busy[c][!cfg_ch_epoch[c][0]];
    assign epoch_moved = cfg_ch_epoch[c] != epoch_past_q[c];
    assign shadow_past = !epoch_past_q[c][0];

    // busy through the whole write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_always_q <= 1'b0;
        epoch_moved_q <= 1'b0;
      end else begin
        if (!write_open_q) begin
          busy_always_q <= shadow_busy;
          epoch_moved_q <= 1'b0;
        end else begin
          busy_always_q <= busy_always_q && shadow_busy;
          epoch_moved_q <= epoch_moved_q || epoch_moved;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && started_q && CHECK_TRANSFERS) begin
        // the epoch moves by one, only under an accepted commit of its own channel, once per write
        assert (!epoch_moved || (commit_write && !epoch_moved_q
                                 && (cfg_ch_epoch[c] == epoch_past_q[c] + EPOCH_W'(1))));

        // a commit answers okay exactly when it moved the epoch
        assert (!(b_taken && commit_write) || ((s_axil_bresp == RESP_OKAY) == epoch_moved_q));

        // commit, copy and shadow writes against a busy shadow bank are refused
        assert (!(b_taken && (commit_write || copy_write || shadow_write) && busy_always_q)
                || (s_axil_bresp == RESP_SLVERR));


      end
    end

    // helpers that make the bank properties inductive: a copy runs only against a free shadow bank,
    // and the reset contents are loaded once
    logic [2:0] chan_state;

    assign chan_state = u_cfg.g_chan[c].u_chan.state_q;

    always_ff @(posedge clk) begin
      if (rst_n && started_q && CHECK_BANKS) begin
        assert ((chan_state != CHAN_COPY) || !shadow_busy);
        assert (!cfg_init_done || (chan_state != CHAN_INIT));
        assert (!init_done_past_q || cfg_init_done);
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic frozen;
      logic active_past;

      assign active_past = init_done_past_q && (epoch_past_q[c][0] == 1'(b));
      assign frozen = (cfg_ch_profile[c][b] == profile_past_q[c][b])
                    && (cfg_ch_entries[c][b] == entries_past_q[c][b])
                    && (cfg_ch_retry_len[c][b] == retry_len_past_q[c][b]);

      always_ff @(posedge clk) begin
        if (rst_n && started_q && CHECK_BANKS) begin
          // nothing moves the epoch while the shadow bank is busy
          assert (!(busy_past_q[c][b] && (1'(b) == shadow_past)) || !epoch_moved);

          // once the reset contents are in, a bank that an op uses and the active bank never change
          assert (!(init_done_past_q && busy_past_q[c][b]) || (frozen && !ram_write_past_q[c][b]));
          assert (!active_past || (frozen && !ram_write_past_q[c][b]));
        end
      end
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      cover (b_taken && g_ch[1].commit_write && (s_axil_bresp == RESP_OKAY));
      cover (b_taken && g_ch[0].commit_write && (s_axil_bresp == RESP_SLVERR));
      cover (b_taken && g_ch[0].copy_write && (s_axil_bresp == RESP_SLVERR));
      cover (g_ch[1].chan_state == CHAN_COPY);
    end
  end

  logic unused;
  assign unused = ^{s_axil_rvalid, s_axil_rdata, s_axil_rresp, s_axil_arready, cfg_ring, cfg_sq_doorbell_valid, cfg_sq_doorbell_tail, cfg_cq_doorbell_valid,
                    cfg_cq_doorbell_head, cfg_irq, cfg_irq_clear, cfg_ch_offline, cfg_ch_abort,
                    cfg_ch_ce_enable, cfg_ch_wp, cfg_seq_mi_data, cfg_seq_retry_data, cfg_lun_limits,
                    cfg_lun_clear_failed};

endmodule
