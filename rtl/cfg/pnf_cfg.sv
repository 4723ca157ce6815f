module pnf_cfg
  import pnf_pkg::*;
  import pnf_cfg_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_CE = RING_NUM_CE,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input  logic clk,
  input  logic rst_n,

  // axi4-lite slave
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic [2:0]             s_axil_awprot,
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  input  logic [31:0]            s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  output logic [1:0]             s_axil_bresp,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic [2:0]             s_axil_arprot,
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [31:0]            s_axil_rdata,
  output logic [1:0]             s_axil_rresp,

  // global
  output logic          cfg_init_done,
  output pnf_ring_cfg_t cfg_ring,
  output logic          cfg_sq_doorbell_valid,
  output logic [15:0]   cfg_sq_doorbell_tail,
  output logic          cfg_cq_doorbell_valid,
  output logic [15:0]   cfg_cq_doorbell_head,
  input  logic [15:0]   ring_cfg_sq_head,
  input  logic [15:0]   ring_cfg_cq_tail,
  output pnf_irq_cfg_t  cfg_irq,
  output logic          cfg_irq_clear,
  input  logic          fe_cfg_irq_status,
  input  logic [8:0]    fe_cfg_tags_free,

  // per channel
  output logic             [NUM_CH-1:0]                   cfg_ch_offline,
  output logic             [NUM_CH-1:0]                   cfg_ch_abort,
  output logic             [NUM_CH-1:0][NUM_CE-1:0]       cfg_ch_ce_enable,
  output logic             [NUM_CH-1:0]                   cfg_ch_wp,
  output logic             [NUM_CH-1:0][EPOCH_W-1:0]      cfg_ch_epoch,
  output pnf_profile_t     [NUM_CH-1:0][1:0]              cfg_ch_profile,
  output pnf_entry_table_t [NUM_CH-1:0][1:0]              cfg_ch_entries,
  output logic             [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len,
  output pnf_ldpc_cfg_t    [NUM_CH-1:0][1:0]                   cfg_ch_ldpc,
  input  logic             [NUM_CH-1:0]                   seq_cfg_init_done,

  // sequence table read ports, data one clock after the request
  input  logic [NUM_CH-1:0]               seq_cfg_mi_req,
  input  logic [NUM_CH-1:0]               seq_cfg_mi_bank,
  input  logic [NUM_CH-1:0][SEQ_PC_W-1:0] seq_cfg_mi_pc,
  output logic [NUM_CH-1:0][31:0]         cfg_seq_mi_data,

  // retry table read ports, data one clock after the request
  input  logic [NUM_CH-1:0]                   seq_cfg_retry_req,
  input  logic [NUM_CH-1:0]                   seq_cfg_retry_soft,
  input  logic [NUM_CH-1:0]                   seq_cfg_retry_bank,
  input  logic [NUM_CH-1:0][CLUN_W-1:0]       seq_cfg_retry_lun,
  input  logic [NUM_CH-1:0][RETRY_STEP_W-1:0] seq_cfg_retry_step,
  output logic [NUM_CH-1:0][31:0]             cfg_seq_retry_data,

  // bank occupancy
  input  logic [NUM_CH-1:0][1:0] sched_cfg_bank_busy,
  input  logic [NUM_CH-1:0]      sched_cfg_sweep_busy,

  // per lun, indexed by {channel, ce, lun}
  output pnf_lun_limits_t [NUM_LUNS-1:0]       cfg_lun_limits,
  output logic            [NUM_LUNS-1:0]       cfg_lun_clear_failed,
  input  logic            [NUM_LUNS-1:0]       sched_cfg_lun_failed,
  input  logic            [NUM_LUNS-1:0][15:0] cmpl_cfg_err_count,
  input  logic            [NUM_LUNS-1:0][15:0] cmpl_cfg_soft_count
);

  localparam int unsigned LUN_IDX_W = $clog2(NUM_LUNS);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_EXEC,
    ST_CHAN,
    ST_BRESP,
    ST_RRESP
  } pnf_cfg_state_e;

  pnf_cfg_state_e state_q;

  // held transfers
  logic                   aw_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                   w_held_q;
  logic [31:0]            w_data_q;
  logic                   ar_held_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic                   op_write_q;
  logic [AXIL_ADDR_W-1:0] op_addr_q;
  logic                   last_write_q;
  logic                   start_write;
  logic                   start_read;

  logic [1:0]  resp_q;
  logic [31:0] rdata_q;
  logic        init_done_q;

  // global registers
  logic [HADDR_W-1:0] sq_base_q;
  logic [15:0]        sq_size_q;
  logic [15:0]        sq_tail_q;
  logic [HADDR_W-1:0] cq_base_q;
  logic [15:0]        cq_size_q;
  logic [15:0]        cq_head_q;
  logic               ring_locked_q;
  logic               irq_enable_q;
  logic [7:0]         irq_threshold_q;
  logic [15:0]        irq_timer_q;
  logic               sq_doorbell_q;
  logic               cq_doorbell_q;
  logic               irq_clear_q;

  pnf_lun_limits_t [NUM_LUNS-1:0] lun_limits_q;
  logic            [NUM_LUNS-1:0] lun_clear_q;

  // address decode of the current operation
  logic                   is_global;
  logic                   is_chan_ctrl;
  logic                   is_lun;
  logic                   is_bank;
  logic [CH_W-1:0]        dec_ch;
  logic [LUN_IDX_W-1:0]   dec_glun;
  logic [5:0]             dec_global_word;
  logic [1:0]             dec_lun_word;
  logic [BANK_WORD_W-1:0] dec_chan_word;
  logic                   chan_target;

  // local access result
  logic        local_error;
  logic [31:0] local_rdata;
  logic        wr_sq_base_lo;
  logic        wr_sq_base_hi;
  logic        wr_sq_size;
  logic        wr_sq_tail;
  logic        wr_cq_base_lo;
  logic        wr_cq_base_hi;
  logic        wr_cq_size;
  logic        wr_cq_head;
  logic        wr_irq_ctrl;
  logic        wr_irq_timer;
  logic        wr_irq_clear;
  logic        wr_lun_limits;
  logic        wr_lun_clear;
  logic        size_ok;
  logic        all_seq_init_done;

  // channel units
  logic [NUM_CH-1:0]       chan_req_valid;
  logic [NUM_CH-1:0]       chan_resp_valid;
  logic [NUM_CH-1:0]       chan_resp_error;
  logic [NUM_CH-1:0][31:0] chan_resp_rdata;
  logic [NUM_CH-1:0]       chan_init_done;
  logic                    any_chan_resp;
  logic                    chan_error;
  logic [31:0]             chan_rdata;

  // slave handshakes
  assign s_axil_awready = init_done_q && !aw_held_q;
  assign s_axil_wready = init_done_q && !w_held_q;
  assign s_axil_arready = init_done_q && !ar_held_q;
  assign s_axil_bvalid = (state_q == ST_BRESP);
  assign s_axil_bresp = resp_q;
  assign s_axil_rvalid = (state_q == ST_RRESP);
  assign s_axil_rresp = resp_q;
  assign s_axil_rdata = rdata_q;

  // reads and writes alternate when both wait
  assign start_write = aw_held_q && w_held_q && !(ar_held_q && last_write_q);
  assign start_read = ar_held_q && !start_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q <= 1'b0;
      w_data_q <= '0;
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end else if (s_axil_bvalid && s_axil_bready) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
      end else if (s_axil_bvalid && s_axil_bready) begin
        w_held_q <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end else if (s_axil_rvalid && s_axil_rready) begin
        ar_held_q <= 1'b0;
      end
    end
  end

  // operation sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      op_write_q <= 1'b0;
      op_addr_q <= '0;
      last_write_q <= 1'b0;
      resp_q <= RESP_OKAY;
      rdata_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_write || start_read) begin
            state_q <= ST_EXEC;
            op_write_q <= start_write;
            op_addr_q <= start_write ? aw_addr_q : ar_addr_q;
            last_write_q <= start_write;
          end
        end
        ST_EXEC: begin
          if (chan_target) begin
            state_q <= ST_CHAN;
          end else begin
            state_q <= op_write_q ? ST_BRESP : ST_RRESP;
            resp_q <= local_error ? RESP_SLVERR : RESP_OKAY;
            rdata_q <= (op_write_q || local_error) ? '0 : local_rdata;
          end
        end
        ST_CHAN: begin
          if (any_chan_resp) begin
            state_q <= op_write_q ? ST_BRESP : ST_RRESP;
            resp_q <= chan_error ? RESP_SLVERR : RESP_OKAY;
            rdata_q <= (op_write_q || chan_error) ? '0 : chan_rdata;
          end
        end
        ST_BRESP: begin
          if (s_axil_bready) begin
            state_q <= ST_IDLE;
          end
        end
        ST_RRESP: begin
          if (s_axil_rready) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // address decode
  always_comb begin
    is_global = (op_addr_q[19:12] == REGION_GLOBAL) && (op_addr_q[11:8] == '0);
    is_chan_ctrl = (op_addr_q[19:12] == REGION_CHAN) && (op_addr_q[11:8] == '0) &&
                   (32'(op_addr_q[7:5]) < NUM_CH);
    is_lun = (op_addr_q[19:12] == REGION_LUN) && !op_addr_q[11] &&
             (32'(op_addr_q[10:4]) < NUM_LUNS);
    is_bank = (op_addr_q[19:16] == REGION_BANK) && (32'(op_addr_q[15:13]) < NUM_CH);
    dec_ch = is_bank ? op_addr_q[15:13] : op_addr_q[7:5];
    dec_glun = op_addr_q[4 +: LUN_IDX_W];
    dec_global_word = op_addr_q[7:2];
    dec_lun_word = op_addr_q[3:2];
    dec_chan_word = is_bank ? op_addr_q[11:2] : BANK_WORD_W'(op_addr_q[4:2]);
    chan_target = is_chan_ctrl || is_bank;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan_req
    assign chan_req_valid[ch] = (state_q == ST_EXEC) && chan_target && (dec_ch == CH_W'(ch));
  end

  assign all_seq_init_done = &seq_cfg_init_done;
  assign size_ok = (w_data_q[31:16] == '0) && (w_data_q[15:0] >= RING_SIZE_MIN) &&
                   (w_data_q[15:0] <= RING_SIZE_MAX);

  // global and lun registers
  always_comb begin
    local_error = 1'b0;
    local_rdata = '0;
    wr_sq_base_lo = 1'b0;
    wr_sq_base_hi = 1'b0;
    wr_sq_size = 1'b0;
    wr_sq_tail = 1'b0;
    wr_cq_base_lo = 1'b0;
    wr_cq_base_hi = 1'b0;
    wr_cq_size = 1'b0;
    wr_cq_head = 1'b0;
    wr_irq_ctrl = 1'b0;
    wr_irq_timer = 1'b0;
    wr_irq_clear = 1'b0;
    wr_lun_limits = 1'b0;
    wr_lun_clear = 1'b0;

    if (is_global) begin
      unique case (dec_global_word)
        REG_ID: begin
          local_rdata = CFG_ID_VALUE;
          local_error = op_write_q;
        end
        REG_GEOMETRY: begin
          local_rdata[7:0] = 8'(NUM_CH);
          local_rdata[15:8] = 8'(NUM_CE);
          local_rdata[23:16] = 8'(LUNS_PER_CE);
          local_error = op_write_q;
        end
        REG_GLOBAL_STATUS: begin
          local_rdata[0] = init_done_q;
          local_rdata[1] = all_seq_init_done;
          local_rdata[2] = ring_cfg_sq_head[RING_PTR_W];
          local_rdata[3] = ring_cfg_cq_tail[RING_PTR_W];
          local_rdata[24:16] = fe_cfg_tags_free;
          local_error = op_write_q;
        end
        REG_SQ_BASE_LO: begin
          local_rdata = sq_base_q[31:0];
          local_error = op_write_q && ring_locked_q;
          wr_sq_base_lo = op_write_q && !ring_locked_q;
        end
        REG_SQ_BASE_HI: begin
          local_rdata = sq_base_q[63:32];
          local_error = op_write_q && ring_locked_q;
          wr_sq_base_hi = op_write_q && !ring_locked_q;
        end
        REG_SQ_SIZE: begin
          local_rdata[15:0] = sq_size_q;
          local_error = op_write_q && (ring_locked_q || !size_ok);
          wr_sq_size = op_write_q && !ring_locked_q && size_ok;
        end
        REG_SQ_TAIL: begin
          local_rdata[15:0] = sq_tail_q;
          local_error = op_write_q && (w_data_q >= 32'(sq_size_q));
          wr_sq_tail = op_write_q && (w_data_q < 32'(sq_size_q));
        end
        REG_SQ_HEAD: begin
          local_rdata[RING_PTR_W-1:0] = ring_cfg_sq_head[RING_PTR_W-1:0];
          local_error = op_write_q;
        end
        REG_CQ_BASE_LO: begin
          local_rdata = cq_base_q[31:0];
          local_error = op_write_q && ring_locked_q;
          wr_cq_base_lo = op_write_q && !ring_locked_q;
        end
        REG_CQ_BASE_HI: begin
          local_rdata = cq_base_q[63:32];
          local_error = op_write_q && ring_locked_q;
          wr_cq_base_hi = op_write_q && !ring_locked_q;
        end
        REG_CQ_SIZE: begin
          local_rdata[15:0] = cq_size_q;
          local_error = op_write_q && (ring_locked_q || !size_ok);
          wr_cq_size = op_write_q && !ring_locked_q && size_ok;
        end
        REG_CQ_HEAD: begin
          local_rdata[15:0] = cq_head_q;
          local_error = op_write_q && (w_data_q >= 32'(cq_size_q));
          wr_cq_head = op_write_q && (w_data_q < 32'(cq_size_q));
        end
        REG_CQ_TAIL: begin
          local_rdata[RING_PTR_W-1:0] = ring_cfg_cq_tail[RING_PTR_W-1:0];
          local_error = op_write_q;
        end
        REG_IRQ_CTRL: begin
          local_rdata[0] = irq_enable_q;
          local_rdata[15:8] = irq_threshold_q;
          wr_irq_ctrl = op_write_q;
        end
        REG_IRQ_TIMER: begin
          local_rdata[15:0] = irq_timer_q;
          wr_irq_timer = op_write_q;
        end
        REG_IRQ_STATUS: begin
          local_rdata[0] = fe_cfg_irq_status;
          wr_irq_clear = op_write_q && w_data_q[0];
        end
        default: local_error = 1'b1;
      endcase
    end else if (is_lun) begin
      unique case (dec_lun_word)
        REG_LUN_LIMITS: begin
          local_rdata[2:0] = lun_limits_q[dec_glun].suspend_limit;
          local_rdata[6:4] = lun_limits_q[dec_glun].reads_per_suspend;
          local_rdata[11:8] = lun_limits_q[dec_glun].bypass_limit;
          wr_lun_limits = op_write_q;
        end
        REG_LUN_STATUS: begin
          local_rdata[15:0] = cmpl_cfg_err_count[dec_glun];
          local_rdata[16] = sched_cfg_lun_failed[dec_glun];
          local_error = op_write_q;
        end
        REG_LUN_CLEAR: begin
          wr_lun_clear = op_write_q && w_data_q[0];
        end
        REG_LUN_SOFT: begin
          local_rdata[15:0] = cmpl_cfg_soft_count[dec_glun];
          local_error = op_write_q;
        end
        default: local_error = 1'b1;
      endcase
    end else begin
      local_error = 1'b1;
    end
  end

  // global register updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_base_q <= '0;
      sq_size_q <= '0;
      sq_tail_q <= '0;
      cq_base_q <= '0;
      cq_size_q <= '0;
      cq_head_q <= '0;
      ring_locked_q <= 1'b0;
      irq_enable_q <= 1'b0;
      irq_threshold_q <= '0;
      irq_timer_q <= '0;
      sq_doorbell_q <= 1'b0;
      cq_doorbell_q <= 1'b0;
      irq_clear_q <= 1'b0;
    end else begin
      sq_doorbell_q <= 1'b0;
      cq_doorbell_q <= 1'b0;
      irq_clear_q <= 1'b0;
      if (state_q == ST_EXEC) begin
        if (wr_sq_base_lo) begin
          sq_base_q[31:0] <= {w_data_q[31:6], 6'd0};
        end
        if (wr_sq_base_hi) begin
          sq_base_q[63:32] <= w_data_q;
        end
        if (wr_sq_size) begin
          sq_size_q <= w_data_q[15:0];
        end
        if (wr_sq_tail) begin
          sq_tail_q <= w_data_q[15:0];
          sq_doorbell_q <= 1'b1;
          ring_locked_q <= 1'b1;
        end
        if (wr_cq_base_lo) begin
          cq_base_q[31:0] <= {w_data_q[31:4], 4'd0};
        end
        if (wr_cq_base_hi) begin
          cq_base_q[63:32] <= w_data_q;
        end
        if (wr_cq_size) begin
          cq_size_q <= w_data_q[15:0];
        end
        if (wr_cq_head) begin
          cq_head_q <= w_data_q[15:0];
          cq_doorbell_q <= 1'b1;
        end
        if (wr_irq_ctrl) begin
          irq_enable_q <= w_data_q[0];
          irq_threshold_q <= w_data_q[15:8];
        end
        if (wr_irq_timer) begin
          irq_timer_q <= w_data_q[15:0];
        end
        if (wr_irq_clear) begin
          irq_clear_q <= 1'b1;
        end
      end
    end
  end

  // lun registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_LUNS; i++) begin
        lun_limits_q[i] <= LUN_LIMITS_RESET;
      end
      lun_clear_q <= '0;
    end else begin
      lun_clear_q <= '0;
      if ((state_q == ST_EXEC) && wr_lun_limits) begin
        lun_limits_q[dec_glun] <= '{
          suspend_limit: w_data_q[2:0],
          reads_per_suspend: w_data_q[6:4],
          bypass_limit: w_data_q[11:8]
        };
      end
      if ((state_q == ST_EXEC) && wr_lun_clear) begin
        lun_clear_q[dec_glun] <= 1'b1;
      end
    end
  end

  // init done once every channel has its reset contents
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (&chan_init_done) begin
      init_done_q <= 1'b1;
    end
  end

  // channel response mux
  always_comb begin
    any_chan_resp = |chan_resp_valid;
    chan_error = 1'b0;
    chan_rdata = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (chan_resp_valid[ch]) begin
        chan_error = chan_resp_error[ch];
        chan_rdata = chan_resp_rdata[ch];
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    pnf_cfg_chan #(
      .NUM_CE(NUM_CE)
    ) u_chan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bus_chan_req_valid  (chan_req_valid[ch]),
      .bus_chan_req_write  (op_write_q),
      .bus_chan_req_bank   (is_bank),
      .bus_chan_req_active (op_addr_q[12]),
      .bus_chan_req_word   (dec_chan_word),
      .bus_chan_req_wdata  (w_data_q),
      .chan_bus_resp_valid (chan_resp_valid[ch]),
      .chan_bus_resp_error (chan_resp_error[ch]),
      .chan_bus_resp_rdata (chan_resp_rdata[ch]),
      .chan_bus_init_done  (chan_init_done[ch]),
      .cfg_offline         (cfg_ch_offline[ch]),
      .cfg_abort           (cfg_ch_abort[ch]),
      .cfg_ce_enable       (cfg_ch_ce_enable[ch]),
      .cfg_wp              (cfg_ch_wp[ch]),
      .cfg_epoch           (cfg_ch_epoch[ch]),
      .cfg_profile         (cfg_ch_profile[ch]),
      .cfg_entries         (cfg_ch_entries[ch]),
      .cfg_retry_len       (cfg_ch_retry_len[ch]),
      .cfg_ldpc            (cfg_ch_ldpc[ch]),
      .seq_cfg_init_done   (seq_cfg_init_done[ch]),
      .sched_cfg_bank_busy (sched_cfg_bank_busy[ch]),
      .sched_cfg_sweep_busy(sched_cfg_sweep_busy[ch]),
      .seq_cfg_mi_req      (seq_cfg_mi_req[ch]),
      .seq_cfg_mi_bank     (seq_cfg_mi_bank[ch]),
      .seq_cfg_mi_pc       (seq_cfg_mi_pc[ch]),
      .cfg_seq_mi_data     (cfg_seq_mi_data[ch]),
      .seq_cfg_retry_req   (seq_cfg_retry_req[ch]),
      .seq_cfg_retry_soft  (seq_cfg_retry_soft[ch]),
      .seq_cfg_retry_bank  (seq_cfg_retry_bank[ch]),
      .seq_cfg_retry_lun   (seq_cfg_retry_lun[ch]),
      .seq_cfg_retry_step  (seq_cfg_retry_step[ch]),
      .cfg_seq_retry_data  (cfg_seq_retry_data[ch])
    );
  end

  // outputs
  assign cfg_init_done = init_done_q;
  assign cfg_ring = '{sq_base: sq_base_q, sq_size: sq_size_q, cq_base: cq_base_q, cq_size: cq_size_q};
  assign cfg_sq_doorbell_valid = sq_doorbell_q;
  assign cfg_sq_doorbell_tail = sq_tail_q;
  assign cfg_cq_doorbell_valid = cq_doorbell_q;
  assign cfg_cq_doorbell_head = cq_head_q;
  assign cfg_irq = '{enable: irq_enable_q, count_threshold: irq_threshold_q, timer: irq_timer_q};
  assign cfg_irq_clear = irq_clear_q;
  assign cfg_lun_limits = lun_limits_q;
  assign cfg_lun_clear_failed = lun_clear_q;

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, aw_addr_q[1:0],
                           op_addr_q[1:0]};

endmodule
