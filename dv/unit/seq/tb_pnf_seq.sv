module tb_pnf_seq;
  import pnf_pkg::*;
  import pnf_seq_default_pkg::*;

  localparam int unsigned NUM_CE = RING_NUM_CE;
  localparam int unsigned NUM_LUNS = NUM_CE * 2;
  localparam int unsigned REPLY_LATENCY = 3;
  localparam int unsigned BUSY_DELAY = 10;
  localparam longint unsigned WATCHDOG = 3_000_000;

  // nand busy times in clocks
  localparam int unsigned T_R = 1500;
  localparam int unsigned T_PROG = 3000;
  localparam int unsigned T_BERS = 9000;
  localparam int unsigned T_RST = 300;
  localparam int unsigned T_FEAT = 100;
  localparam int unsigned T_SUSP = 200;
  localparam logic [31:0] ID_WORD = 32'hB655_D7EC;

  // extra programs behind the reset contents
  localparam int unsigned PC_RETRY = 40;
  localparam int unsigned PC_SUSPEND = 49;
  localparam int unsigned PC_RESUME = 54;
  localparam int unsigned PC_BAD = 57;

  logic clk;
  logic rst_n;
  longint unsigned now;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    now <= now + 1;
  end

  // dut
  logic                    cfg_init_done;
  pnf_profile_t     [1:0]  cfg_profile;
  pnf_entry_table_t [1:0]  cfg_entries;
  logic [NUM_CE-1:0]       cfg_ce_enable;
  logic                    seq_cfg_mi_req;
  logic                    seq_cfg_mi_bank;
  logic [SEQ_PC_W-1:0]     seq_cfg_mi_pc;
  logic [31:0]             cfg_seq_mi_data;
  logic                    seq_cfg_retry_req;
  logic                    seq_cfg_retry_soft;
  logic                    seq_cfg_retry_bank;
  logic [CLUN_W-1:0]       seq_cfg_retry_lun;
  logic [RETRY_STEP_W-1:0] seq_cfg_retry_step;
  logic [31:0]             cfg_seq_retry_data;
  logic                    seq_init_done;
  logic                    sched_seq_valid;
  logic                    seq_sched_ready;
  pnf_seq_op_t             sched_seq_op;
  logic                    seq_sched_evt_valid;
  logic                    sched_seq_evt_ready;
  pnf_seq_evt_t            seq_sched_evt;
  logic                    seq_dmover_evt_valid;
  logic                    dmover_seq_evt_ready;
  pnf_seq_dm_evt_t         seq_dmover_evt;
  logic                    seq_pbuf_valid;
  logic                    pbuf_seq_ready;
  pnf_pbuf_req_t           seq_pbuf_req;
  logic                    pbuf_seq_rvalid;
  logic [WORD_BITS-1:0]    pbuf_seq_rdata;
  logic                    seq_phy_valid;
  logic                    phy_seq_ready;
  pnf_bus_cyc_t            seq_phy_cyc;
  logic                    phy_seq_rdata_valid;
  logic [DQ_W-1:0]         phy_seq_rdata;
  logic [NUM_CE-1:0]       phy_seq_rb_n;
  logic                    phy_seq_idle;

  pnf_seq #(
    .NUM_CE(NUM_CE)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_init_done       (cfg_init_done),
    .cfg_profile         (cfg_profile),
    .cfg_entries         (cfg_entries),
    .cfg_ce_enable       (cfg_ce_enable),
    .seq_cfg_mi_req      (seq_cfg_mi_req),
    .seq_cfg_mi_bank     (seq_cfg_mi_bank),
    .seq_cfg_mi_pc       (seq_cfg_mi_pc),
    .cfg_seq_mi_data     (cfg_seq_mi_data),
    .seq_cfg_retry_req   (seq_cfg_retry_req),
    .seq_cfg_retry_soft  (seq_cfg_retry_soft),
    .seq_cfg_retry_bank  (seq_cfg_retry_bank),
    .seq_cfg_retry_lun   (seq_cfg_retry_lun),
    .seq_cfg_retry_step  (seq_cfg_retry_step),
    .cfg_seq_retry_data  (cfg_seq_retry_data),
    .seq_init_done       (seq_init_done),
    .sched_seq_valid     (sched_seq_valid),
    .seq_sched_ready     (seq_sched_ready),
    .sched_seq_op        (sched_seq_op),
    .seq_sched_evt_valid (seq_sched_evt_valid),
    .sched_seq_evt_ready (sched_seq_evt_ready),
    .seq_sched_evt       (seq_sched_evt),
    .seq_dmover_evt_valid(seq_dmover_evt_valid),
    .dmover_seq_evt_ready(dmover_seq_evt_ready),
    .seq_dmover_evt      (seq_dmover_evt),
    .seq_pbuf_valid      (seq_pbuf_valid),
    .pbuf_seq_ready      (pbuf_seq_ready),
    .seq_pbuf_req        (seq_pbuf_req),
    .pbuf_seq_rvalid     (pbuf_seq_rvalid),
    .pbuf_seq_rdata      (pbuf_seq_rdata),
    .seq_phy_valid       (seq_phy_valid),
    .phy_seq_ready       (phy_seq_ready),
    .seq_phy_cyc         (seq_phy_cyc),
    .phy_seq_rdata_valid (phy_seq_rdata_valid),
    .phy_seq_rdata       (phy_seq_rdata),
    .phy_seq_rb_n        (phy_seq_rb_n),
    .phy_seq_idle        (phy_seq_idle)
  );

  // results
  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit ok, input string name);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // configuration model
  logic [31:0] mi_table [2][SEQ_DEPTH];

  always @(posedge clk) begin
    if (seq_cfg_mi_req) begin
      cfg_seq_mi_data <= mi_table[seq_cfg_mi_bank][seq_cfg_mi_pc];
    end
    if (seq_cfg_retry_req) begin
      cfg_seq_retry_data <= seq_cfg_retry_soft
                            ? soft_value(seq_cfg_retry_bank, seq_cfg_retry_lun, seq_cfg_retry_step)
                            : retry_value(seq_cfg_retry_bank, seq_cfg_retry_lun, seq_cfg_retry_step);
    end
  end

  function automatic logic [31:0] soft_value(input logic bank, input logic [CLUN_W-1:0] lun,
                                             input logic [RETRY_STEP_W-1:0] step);
    return {8'hC3, 7'd0, bank, 4'd0, lun, 4'd0, step};
  endfunction

  // bus cycles other than idle gaps
  int unsigned bus_cycles = 0;

  always @(posedge clk) begin
    if (seq_phy_valid && phy_seq_ready && (seq_phy_cyc.ctype != CYC_IDLE)) begin
      bus_cycles++;
    end
  end

  function automatic logic [31:0] retry_value(input logic bank, input logic [CLUN_W-1:0] lun,
                                              input logic [RETRY_STEP_W-1:0] step);
    return {8'h5A, 7'd0, bank, 4'd0, lun, 4'd0, step};
  endfunction

  task automatic load_tables();
    for (int b = 0; b < 2; b++) begin
      for (int pc = 0; pc < SEQ_DEPTH; pc++) begin
        mi_table[b][pc] = default_mi(SEQ_PC_W'(pc));
      end
      // retry read
      mi_table[b][PC_RETRY + 0] = mi_feature(8'hEF, 8'h89, FPARAM_RETRY_STEP, 1'b0);
      mi_table[b][PC_RETRY + 1] = mi_wait(TO_FEATURE);
      mi_table[b][PC_RETRY + 2] = mi_cmd(8'h00);
      mi_table[b][PC_RETRY + 3] = mi_addr(ADDR_FULL, 8'h00);
      mi_table[b][PC_RETRY + 4] = mi_cmd(8'h30);
      mi_table[b][PC_RETRY + 5] = mi_wait(TO_READ);
      mi_table[b][PC_RETRY + 6] = mi_dout(DOUT_FAILED);
      mi_table[b][PC_RETRY + 7] = mi_end();
      // suspend and resume
      mi_table[b][PC_SUSPEND + 0] = mi_cmd(8'h61);
      mi_table[b][PC_SUSPEND + 1] = mi_addr(ADDR_ROW, 8'h00);
      mi_table[b][PC_SUSPEND + 2] = mi_wait(TO_SUSPEND);
      mi_table[b][PC_SUSPEND + 3] = mi_poll(1'b1, 1'b0, 1'b1);
      mi_table[b][PC_SUSPEND + 4] = mi_end();
      mi_table[b][PC_RESUME + 0] = mi_cmd(8'hD2);
      mi_table[b][PC_RESUME + 1] = mi_addr(ADDR_ROW, 8'h00);
      mi_table[b][PC_RESUME + 2] = mi_end();
      mi_table[b][PC_BAD] = {4'hF, 28'd0};
      cfg_entries[b] = default_entries();
      cfg_entries[b][EP_RETRY_READ] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_RETRY)};
      cfg_entries[b][EP_SUSPEND] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_SUSPEND)};
      cfg_entries[b][EP_RESUME] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_RESUME)};
      cfg_entries[b][EP_MP_SECOND] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_BAD)};
      // software that gives up the restore, for the invalid-entry case
      cfg_entries[b][EP_RETRY_RESTORE].valid = 1'b0;
      cfg_profile[b] = default_profile();
    end
    // bank 1 has a short read timeout and its own gaps
    cfg_profile[1].timeout[TO_READ] = 24'd4000;
    cfg_profile[1].t_adl = 16'd40;
    cfg_profile[1].t_ccs = 16'd30;
  endtask

  // page buffers
  logic [WORD_BITS-1:0] pbuf_mem [2][BUF_WORDS];
  bit                   pbuf_written [2][BUF_WORDS];
  logic                 rd_stage_valid;
  logic                 rd_stage_buf;
  logic [BUF_ADDR_W-1:0] rd_stage_addr;

  assign pbuf_seq_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_stage_valid <= 1'b0;
      pbuf_seq_rvalid <= 1'b0;
    end else begin
      rd_stage_valid <= seq_pbuf_valid && !seq_pbuf_req.we;
      rd_stage_buf <= seq_pbuf_req.buf_id;
      rd_stage_addr <= seq_pbuf_req.addr;
      pbuf_seq_rvalid <= rd_stage_valid;
      if (rd_stage_valid) begin
        pbuf_seq_rdata <= pbuf_mem[rd_stage_buf][rd_stage_addr];
      end
      if (seq_pbuf_valid && seq_pbuf_req.we) begin
        pbuf_mem[seq_pbuf_req.buf_id][seq_pbuf_req.addr] <= seq_pbuf_req.wdata;
        pbuf_written[seq_pbuf_req.buf_id][seq_pbuf_req.addr] <= 1'b1;
      end
    end
  end

  // event monitors
  pnf_seq_evt_t    evt_log [$];
  pnf_seq_dm_evt_t dm_log [$];
  int unsigned     evt_count [int unsigned];
  int unsigned     evt_op_count [int unsigned];
  int unsigned     dm_errors;
  longint unsigned evt_valid_at [int unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_seq_evt_ready <= 1'b0;
      dmover_seq_evt_ready <= 1'b0;
    end else begin
      sched_seq_evt_ready <= ($urandom_range(99) < 70);
      dmover_seq_evt_ready <= ($urandom_range(99) < 60);
      if (seq_sched_evt_valid && !evt_valid_at.exists({seq_sched_evt.entry, seq_sched_evt.tag})) begin
        evt_valid_at[{seq_sched_evt.entry, seq_sched_evt.tag}] = now;
      end
      if (seq_sched_evt_valid && sched_seq_evt_ready) begin
        evt_log.push_back(seq_sched_evt);
        evt_count[seq_sched_evt.tag] = evt_count.exists(seq_sched_evt.tag)
                                       ? evt_count[seq_sched_evt.tag] + 1 : 1;
        evt_op_count[{seq_sched_evt.entry, seq_sched_evt.tag}] =
            evt_op_count.exists({seq_sched_evt.entry, seq_sched_evt.tag})
            ? evt_op_count[{seq_sched_evt.entry, seq_sched_evt.tag}] + 1 : 1;
      end
      if (seq_dmover_evt_valid && dmover_seq_evt_ready) begin
        dm_log.push_back(seq_dmover_evt);
        if (seq_dmover_evt.kind == DM_SLOT_LANDED) begin
          for (int w = 0; w < WORDS_PER_SLOT; w++) begin
            if (!pbuf_written[seq_dmover_evt.buf_id][WORDS_PER_SLOT*seq_dmover_evt.slot+w]) begin
              dm_errors++;
            end
          end
        end
      end
    end
  end

  // nand responder state
  typedef enum int {
    OUT_NONE,
    OUT_DATA,
    OUT_STATUS,
    OUT_ID
  } out_mode_e;

  typedef enum int {
    BK_NONE,
    BK_READ,
    BK_PROGRAM,
    BK_ERASE,
    BK_RESET,
    BK_FEATURE,
    BK_SUSPEND
  } busy_kind_e;

  logic [31:0]     nand_mem [longint unsigned];
  logic [31:0]     page_reg [NUM_LUNS][BEATS_PER_PAGE];
  int unsigned     column [NUM_LUNS];
  int unsigned     busy_delay [NUM_LUNS];
  int unsigned     busy_len [NUM_LUNS];
  int unsigned     busy_count [NUM_LUNS];
  busy_kind_e      busy_kind [NUM_LUNS];
  bit              stuck [NUM_LUNS];
  bit              hang_next [NUM_LUNS];
  bit              fail_bit [NUM_LUNS];
  bit              fail_next [NUM_LUNS];
  bit              suspended [NUM_LUNS];
  int unsigned     suspend_left [NUM_LUNS];
  busy_kind_e      suspend_kind [NUM_LUNS];
  logic [31:0]     feature [NUM_CE][256];
  bit              wp_n;

  logic [7:0]      cmd [NUM_CE];
  logic [7:0]      addr_bytes [NUM_CE][5];
  int unsigned     addr_need [NUM_CE];
  int unsigned     addr_count [NUM_CE];
  int unsigned     selected [NUM_CE];
  int unsigned     status_lun [NUM_CE];
  out_mode_e       out_mode [NUM_CE];
  bit              din_open [NUM_CE];
  bit              feat_open [NUM_CE];
  int unsigned     pending_lun [NUM_CE];
  logic [ROW_W-1:0] pending_row [NUM_CE];
  logic [COL_W-1:0] pending_col [NUM_CE];

  pnf_cyc_type_e   prev_type;
  int unsigned     prev_idle;
  logic [7:0]      last_cmd_byte;
  bit              need_twb;
  int unsigned     nand_errors;
  bit              trace;
  int unsigned     resets [NUM_CE];
  int unsigned     resel_dout;
  int unsigned     resel_din;
  int unsigned     polls_78;
  int unsigned     suspends_seen;
  int unsigned     resumes_seen;
  longint unsigned cmd_seen_at [NUM_CE];
  longint unsigned twb_end_at [NUM_CE];
  longint unsigned poll_times [NUM_LUNS][$];

  function automatic int unsigned lun_index(input int unsigned ce, input logic [ROW_W-1:0] row);
    return ce * 2 + int'(row[20]);
  endfunction

  function automatic longint unsigned mem_key(input int unsigned l, input logic [ROW_W-1:0] row,
                                              input int unsigned beat);
    return (longint'(l) << 40) | (longint'(row) << 16) | longint'(beat);
  endfunction

  function automatic bit lun_busy(input int unsigned l);
    return (busy_delay[l] != 0) || (busy_count[l] != 0) || stuck[l];
  endfunction

  function automatic logic [7:0] status_of(input int unsigned l);
    logic [7:0] value;
    value = '0;
    value[7] = wp_n;
    value[6] = !lun_busy(l);
    value[2] = suspended[l];
    value[0] = fail_bit[l] && !lun_busy(l);
    return value;
  endfunction

  function automatic void nand_error(input string what);
    nand_errors++;
    $display("%0d nand: %s", now, what);
  endfunction

  function automatic void start_busy(input int unsigned l, input busy_kind_e kind, input int unsigned len);
    busy_kind[l] = kind;
    busy_delay[l] = BUSY_DELAY;
    busy_len[l] = len;
    if (hang_next[l] && (kind == BK_READ)) begin
      hang_next[l] = 1'b0;
      stuck[l] = 1'b1;
    end
  endfunction

  function automatic void check_free(input int unsigned l, input string what);
    if (lun_busy(l)) begin
      nand_error($sformatf("%s to busy lun %0d", what, l));
    end
  endfunction

  function automatic int unsigned gap_of(input pnf_bus_cyc_t cyc, input int which);
    pnf_profile_t p;
    p = cfg_profile[cyc.epoch[0]];
    unique case (which)
      0: return p.t_wb;
      1: return p.t_whr;
      2: return p.t_adl;
      3: return p.t_ccs;
      default: return p.t_rr;
    endcase
  endfunction

  // one bus cycle, applied when the phy takes it
  function automatic logic [31:0] nand_cycle(input pnf_bus_cyc_t cyc);
    int unsigned ce;
    int unsigned l;
    logic [7:0] value;
    logic [31:0] reply;
    ce = cyc.ce;
    value = cyc.data[7:0];
    reply = '0;

    if (need_twb) begin
      need_twb = 1'b0;
      twb_end_at[ce] = now + cyc.idle_count;
      if ((cyc.ctype != CYC_IDLE) || (cyc.idle_count < gap_of(cyc, 0))) begin
        nand_error("no tWB gap after a confirm command");
      end
    end

    unique case (cyc.ctype)
      CYC_CMD: begin
        // a reset may cut an aborted poll's address
        if ((addr_count[ce] < addr_need[ce]) && (value != 8'hFF)) begin
          nand_error($sformatf("command %02h cuts an address of %02h", value, cmd[ce]));
        end
        cmd_seen_at[ce] = now;
        if (trace) begin
          $display("%0d ce %0d cmd %02h epoch %0d", now, ce, value, cyc.epoch);
        end
        last_cmd_byte = value;
        addr_need[ce] = 0;
        addr_count[ce] = 0;
        unique case (value)
          8'h00, 8'h80, 8'h85, 8'h06: begin
            addr_need[ce] = 5;
            din_open[ce] = 1'b0;
          end
          8'h60, 8'h78, 8'h61, 8'hD2: begin
            addr_need[ce] = 3;
          end
          8'h90, 8'hEF: begin
            addr_need[ce] = 1;
            check_free(ce * 2, "target command");
            check_free(ce * 2 + 1, "target command");
          end
          8'h70: begin
            status_lun[ce] = selected[ce];
            out_mode[ce] = OUT_STATUS;
          end
          8'h30: begin
            if (cmd[ce] != 8'h00) begin
              nand_error("30h without 00h");
            end
            l = pending_lun[ce];
            check_free(l, "read confirm");
            for (int b = 0; b < BEATS_PER_PAGE; b++) begin
              longint unsigned key;
              key = mem_key(l, pending_row[ce], b);
              page_reg[l][b] = nand_mem.exists(key) ? nand_mem[key] : 32'hFFFF_FFFF;
            end
            selected[ce] = l;
            column[l] = pending_col[ce] / 4;
            out_mode[ce] = OUT_DATA;
            start_busy(l, BK_READ, T_R);
            need_twb = 1'b1;
          end
          8'h10: begin
            l = selected[ce];
            if (!din_open[ce]) begin
              nand_error("10h without 80h");
            end
            check_free(l, "program confirm");
            if (wp_n) begin
              for (int b = 0; b < BEATS_PER_PAGE; b++) begin
                nand_mem[mem_key(l, pending_row[ce], b)] = page_reg[l][b];
              end
            end
            fail_bit[l] = fail_next[l];
            fail_next[l] = 1'b0;
            din_open[ce] = 1'b0;
            start_busy(l, BK_PROGRAM, wp_n ? T_PROG : 20);
            need_twb = 1'b1;
          end
          8'hD0: begin
            if (cmd[ce] != 8'h60) begin
              nand_error("D0h without 60h");
            end
            l = pending_lun[ce];
            check_free(l, "erase confirm");
            if (wp_n) begin
              longint unsigned keys [$];
              foreach (nand_mem[key]) begin
                if (((key >> 40) == longint'(l))
                    && (((key >> 24) & 16'hFFF) == longint'(pending_row[ce][19:8]))) begin
                  keys.push_back(key);
                end
              end
              foreach (keys[i]) begin
                nand_mem.delete(keys[i]);
              end
            end
            fail_bit[l] = fail_next[l];
            fail_next[l] = 1'b0;
            start_busy(l, BK_ERASE, wp_n ? T_BERS : 20);
            need_twb = 1'b1;
          end
          8'hE0: begin
            if (cmd[ce] != 8'h06) begin
              nand_error("E0h without 06h");
            end
            l = pending_lun[ce];
            check_free(l, "reselect");
            selected[ce] = l;
            column[l] = pending_col[ce] / 4;
            out_mode[ce] = OUT_DATA;
            resel_dout++;
          end
          8'hFF: begin
            resets[ce]++;
            for (int k = 0; k < 2; k++) begin
              stuck[ce*2+k] = 1'b0;
              suspended[ce*2+k] = 1'b0;
              fail_bit[ce*2+k] = 1'b0;
              start_busy(ce * 2 + k, BK_RESET, T_RST);
            end
            out_mode[ce] = OUT_NONE;
            din_open[ce] = 1'b0;
            need_twb = 1'b1;
          end
          default: begin
            nand_error($sformatf("unknown command %02h", value));
          end
        endcase
        if (value inside {8'h00, 8'h80, 8'h85, 8'h06, 8'h60, 8'h78, 8'h61, 8'hD2, 8'h90, 8'hEF}) begin
          cmd[ce] = value;
        end
      end

      CYC_ADDR: begin
        if (addr_count[ce] >= addr_need[ce]) begin
          nand_error($sformatf("extra address cycle after %02h", cmd[ce]));
        end else begin
          addr_bytes[ce][addr_count[ce]] = value;
          addr_count[ce]++;
          if (addr_count[ce] == addr_need[ce]) begin
            logic [ROW_W-1:0] row;
            row = (addr_need[ce] == 5) ? {addr_bytes[ce][4], addr_bytes[ce][3], addr_bytes[ce][2]}
                                       : {addr_bytes[ce][2], addr_bytes[ce][1], addr_bytes[ce][0]};
            l = lun_index(ce, row);
            pending_row[ce] = row;
            pending_lun[ce] = l;
            pending_col[ce] = {addr_bytes[ce][1], addr_bytes[ce][0]};
            unique case (cmd[ce])
              8'h00, 8'h06, 8'h60: begin
                check_free(l, $sformatf("command %02h", cmd[ce]));
              end
              8'h80, 8'h85: begin
                check_free(l, $sformatf("command %02h", cmd[ce]));
                selected[ce] = l;
                column[l] = pending_col[ce] / 4;
                if (cmd[ce] == 8'h80) begin
                  for (int b = 0; b < BEATS_PER_PAGE; b++) begin
                    page_reg[l][b] = 32'hFFFF_FFFF;
                  end
                end else begin
                  resel_din++;
                end
                din_open[ce] = 1'b1;
              end
              8'h78: begin
                status_lun[ce] = l;
                out_mode[ce] = OUT_STATUS;
                polls_78++;
                poll_times[l].push_back(now);
              end
              8'h61: begin
                suspends_seen++;
                if ((busy_count[l] != 0) && (busy_kind[l] inside {BK_ERASE, BK_PROGRAM})) begin
                  suspended[l] = 1'b1;
                  suspend_left[l] = busy_count[l];
                  suspend_kind[l] = busy_kind[l];
                  busy_count[l] = 0;
                  start_busy(l, BK_SUSPEND, T_SUSP);
                end
              end
              8'hD2: begin
                resumes_seen++;
                check_free(l, "resume");
                if (suspended[l]) begin
                  suspended[l] = 1'b0;
                  start_busy(l, suspend_kind[l], suspend_left[l]);
                end
              end
              8'h90: begin
                out_mode[ce] = OUT_ID;
              end
              8'hEF: begin
                feat_open[ce] = 1'b1;
              end
              default: begin
              end
            endcase
          end
        end
      end

      CYC_DIN: begin
        if ((prev_type != CYC_DIN) && ((prev_type != CYC_IDLE) || (prev_idle < gap_of(cyc, 2)))) begin
          nand_error("no tADL gap before data-in");
        end
        if (feat_open[ce]) begin
          feat_open[ce] = 1'b0;
          feature[ce][addr_bytes[ce][0]] = cyc.data;
          start_busy(ce * 2, BK_FEATURE, T_FEAT);
          start_busy(ce * 2 + 1, BK_FEATURE, T_FEAT);
          need_twb = 1'b1;
        end else if (!din_open[ce]) begin
          nand_error("data-in with no program open");
        end else begin
          l = selected[ce];
          check_free(l, "data-in");
          if (column[l] >= BEATS_PER_PAGE) begin
            nand_error("data-in past the page end");
          end else begin
            page_reg[l][column[l]] = cyc.data;
            column[l]++;
          end
        end
      end

      CYC_DOUT: begin
        if (prev_type != CYC_DOUT) begin
          int unsigned need;
          need = (last_cmd_byte == 8'hE0) ? gap_of(cyc, 3)
               : (out_mode[ce] == OUT_ID) ? gap_of(cyc, 1) : gap_of(cyc, 4);
          if ((prev_type != CYC_IDLE) || (prev_idle < need)) begin
            nand_error("missing gap before data-out");
          end
        end
        unique case (out_mode[ce])
          OUT_DATA: begin
            l = selected[ce];
            check_free(l, "data-out");
            if (column[l] >= BEATS_PER_PAGE) begin
              nand_error("data-out past the page end");
            end else begin
              reply = page_reg[l][column[l]];
              column[l]++;
            end
          end
          OUT_STATUS: begin
            reply = {4{status_of(status_lun[ce])}};
          end
          OUT_ID: begin
            reply = ID_WORD;
          end
          default: begin
            nand_error("data-out with nothing to read");
          end
        endcase
      end

      CYC_STAT: begin
        if ((prev_type != CYC_IDLE) || (prev_idle < gap_of(cyc, 1))) begin
          nand_error("no tWHR gap before status");
        end
        if (out_mode[ce] != OUT_STATUS) begin
          nand_error("status cycle without 70h or 78h");
        end
        reply = {4{status_of(status_lun[ce])}};
      end

      CYC_IDLE: begin
        prev_idle = cyc.idle_count;
      end

      default: begin
        nand_error("unknown cycle type");
      end
    endcase
    prev_type = cyc.ctype;
    return reply;
  endfunction

  // phy side: cycle timing, replies, ready/busy
  typedef struct {
    longint unsigned due;
    logic [31:0]     data;
  } reply_t;

  reply_t          replies [$];
  int unsigned     remaining;
  int unsigned     data_beats;

  assign phy_seq_ready = (remaining <= 1);
  assign phy_seq_idle = (remaining == 0);

  function automatic int unsigned cycle_clocks(input pnf_bus_cyc_t cyc);
    pnf_cyc_timing_t t;
    int unsigned sum;
    if (cyc.ctype == CYC_IDLE) begin
      return (cyc.idle_count == 0) ? 1 : cyc.idle_count;
    end
    t = cfg_profile[cyc.epoch[0]].cyc[cyc.ctype];
    sum = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (t[p].count == 0) begin
        break;
      end
      sum += t[p].count;
    end
    return (sum == 0) ? 1 : sum;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      remaining <= 0;
      phy_seq_rdata_valid <= 1'b0;
      phy_seq_rb_n <= '1;
      replies.delete();
    end else begin
      if (seq_phy_valid && phy_seq_ready) begin
        logic [31:0] reply;
        reply_t r;
        remaining <= cycle_clocks(seq_phy_cyc);
        reply = nand_cycle(seq_phy_cyc);
        if ((seq_phy_cyc.ctype == CYC_DOUT) || (seq_phy_cyc.ctype == CYC_STAT)) begin
          r.due = now + REPLY_LATENCY;
          r.data = reply;
          replies.push_back(r);
        end
        if ((seq_phy_cyc.ctype == CYC_DOUT) || (seq_phy_cyc.ctype == CYC_DIN)) begin
          data_beats++;
        end
      end else if (remaining > 0) begin
        remaining <= remaining - 1;
      end

      phy_seq_rdata_valid <= 1'b0;
      if ((replies.size() != 0) && (replies[0].due <= now)) begin
        phy_seq_rdata_valid <= 1'b1;
        phy_seq_rdata <= replies[0].data;
        void'(replies.pop_front());
      end

      // busy timers
      for (int l = 0; l < NUM_LUNS; l++) begin
        if (busy_delay[l] != 0) begin
          busy_delay[l]--;
          if (busy_delay[l] == 0) begin
            busy_count[l] = busy_len[l];
          end
        end else if (busy_count[l] != 0) begin
          busy_count[l]--;
        end
      end
      for (int c = 0; c < NUM_CE; c++) begin
        phy_seq_rb_n[c] <= (busy_count[2*c] == 0) && !stuck[2*c] && (busy_count[2*c+1] == 0) && !stuck[2*c+1];
      end
    end
  end

  // one 78h poll on the bus: command, three addresses, tWHR, status and its reply
  function automatic longint unsigned poll_clocks(input int unsigned bank);
    pnf_bus_cyc_t cyc;
    longint unsigned sum;
    cyc = '0;
    cyc.epoch = EPOCH_W'(bank);
    cyc.ctype = CYC_CMD;
    sum = cycle_clocks(cyc);
    cyc.ctype = CYC_ADDR;
    sum += 3 * cycle_clocks(cyc);
    cyc.ctype = CYC_STAT;
    sum += cycle_clocks(cyc);
    return sum + cfg_profile[bank].t_whr + REPLY_LATENCY;
  endfunction

  // independent keystream of the documented scrambler
  function automatic logic [31:0] seed_of(input logic [ROW_W-1:0] row, input int unsigned slot);
    logic [31:0] s;
    s[31:8] = row ^ 24'h9E3779;
    s[7:4] = 4'(slot);
    s[3:0] = 4'b0001;
    return s;
  endfunction

  function automatic logic [31:0] galois32(input logic [31:0] s);
    logic [31:0] v;
    v = s;
    repeat (32) begin
      if (v[0]) begin
        v = (v >> 1) ^ 32'hE000_0200;
      end else begin
        v = v >> 1;
      end
    end
    return v;
  endfunction

  // expected raw beat of a page as it sits in the array
  function automatic logic [31:0] buffer_beat(input int unsigned b, input int unsigned beat);
    return pbuf_mem[b][beat / BEATS_PER_WORD][(beat % BEATS_PER_WORD)*32+:32];
  endfunction

  // op helpers
  function automatic pnf_seq_op_t make_op(input int unsigned tag, input pnf_entry_e entry,
                                          input int unsigned ce, input int unsigned lun,
                                          input int unsigned block, input int unsigned page);
    pnf_seq_op_t op;
    op = '0;
    op.tag = TAG_W'(tag);
    op.entry = entry;
    op.lun = CLUN_W'(ce * 2 + lun);
    op.block = BLOCK_W'(block);
    op.page = PAGE_W'(page);
    op.slot_mask = '1;
    return op;
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input int unsigned lun, input int unsigned block,
                                               input int unsigned page);
    return ROW_W'((lun << 20) | (block << 8) | page);
  endfunction

  task automatic send_op(input pnf_seq_op_t op);
    @(negedge clk);
    sched_seq_valid = 1'b1;
    sched_seq_op = op;
    while (!seq_sched_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    sched_seq_valid = 1'b0;
  endtask

  function automatic int find_evt(input int unsigned tag);
    foreach (evt_log[i]) begin
      if (evt_log[i].tag == TAG_W'(tag)) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic wait_evt(input int unsigned tag, output pnf_seq_evt_t evt);
    while (find_evt(tag) < 0) begin
      @(posedge clk);
    end
    evt = evt_log[find_evt(tag)];
  endtask

  function automatic int unsigned landed_mask(input int unsigned tag);
    int unsigned m;
    m = 0;
    foreach (dm_log[i]) begin
      if ((dm_log[i].tag == TAG_W'(tag)) && (dm_log[i].kind == DM_SLOT_LANDED)) begin
        m |= (1 << dm_log[i].slot);
      end
    end
    return m;
  endfunction

  // landed events of a tag with the soft flags given, against all its landed events
  function automatic bit landed_flags(input int unsigned tag, input bit soft_step, input bit strobe0);
    int unsigned landed;
    landed = 0;
    foreach (dm_log[i]) begin
      if ((dm_log[i].tag == TAG_W'(tag)) && (dm_log[i].kind == DM_SLOT_LANDED)) begin
        landed++;
        if ((dm_log[i].soft_step !== soft_step) || (dm_log[i].strobe0 !== strobe0)) begin
          return 1'b0;
        end
      end
    end
    return landed != 0;
  endfunction

  function automatic int dm_abort_status(input int unsigned tag);
    foreach (dm_log[i]) begin
      if ((dm_log[i].tag == TAG_W'(tag)) && (dm_log[i].kind == DM_DOUT_ABORT)) begin
        return int'(dm_log[i].status);
      end
    end
    return -1;
  endfunction

  task automatic fill_buffer(input int unsigned b, input int unsigned seed);
    for (int w = 0; w < BUF_WORDS; w++) begin
      for (int k = 0; k < 8; k++) begin
        pbuf_mem[b][w][k*32+:32] = $urandom(seed + w * 8 + k);
      end
      pbuf_written[b][w] = 1'b0;
    end
  endtask

  task automatic clear_buffer(input int unsigned b);
    for (int w = 0; w < BUF_WORDS; w++) begin
      pbuf_mem[b][w] = {8{32'hDEAD_BEEF}};
      pbuf_written[b][w] = 1'b0;
    end
  endtask

  function automatic logic [31:0] page_word(input int unsigned l, input logic [ROW_W-1:0] row,
                                            input int unsigned beat);
    longint unsigned key;
    key = mem_key(l, row, beat);
    return nand_mem.exists(key) ? nand_mem[key] : 32'hFFFF_FFFF;
  endfunction

  // compares one buffer with a page, descrambled or raw
  function automatic int unsigned compare_page(input int unsigned b, input int unsigned l,
                                               input logic [ROW_W-1:0] row, input bit scrambled,
                                               input int unsigned slot_mask);
    int unsigned bad;
    logic [31:0] ks;
    bad = 0;
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      ks = galois32(seed_of(row, s));
      for (int j = 0; j < BEATS_PER_SLOT; j++) begin
        int unsigned beat;
        logic [31:0] want;
        beat = s * BEATS_PER_SLOT + j;
        want = page_word(l, row, beat) ^ (scrambled ? ks : 32'h0);
        if (slot_mask[s] && (buffer_beat(b, beat) != want)) begin
          bad++;
        end
        if (!slot_mask[s] && (buffer_beat(b, beat) != 32'hDEAD_BEEF)) begin
          bad++;
        end
        ks = galois32(ks);
      end
    end
    return bad;
  endfunction

  function automatic void preload_page(input int unsigned l, input logic [ROW_W-1:0] row,
                                       input int unsigned seed);
    for (int beat = 0; beat < BEATS_PER_PAGE; beat++) begin
      nand_mem[mem_key(l, row, beat)] = $urandom(seed + beat);
    end
  endfunction

  // tests
  pnf_seq_evt_t evt;
  pnf_seq_evt_t evt2;
  pnf_seq_evt_t evt3;
  int unsigned  tag_next;
  int unsigned  bad;
  bit           ok;
  longint unsigned worst_wait;

  initial begin
    rst_n = 1'b0;
    now = 0;
    cfg_init_done = 1'b0;
    cfg_ce_enable = 8'b1111_1011;
    sched_seq_valid = 1'b0;
    sched_seq_op = '0;
    wp_n = 1'b1;
    tag_next = 1;
    worst_wait = 0;
    for (int c = 0; c < NUM_CE; c++) begin
      cmd_seen_at[c] = 0;
    end
    load_tables();
    for (int l = 0; l < NUM_LUNS; l++) begin
      busy_delay[l] = 0;
      busy_count[l] = 0;
      stuck[l] = 0;
    end
    void'($urandom(7));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    check((seed_of('0, 0) == 32'h9E37_7901) && (galois32(seed_of('0, 0)) == 32'h6ED2_1D8E)
          && (galois32(galois32(seed_of('0, 0))) == 32'hBEF7_3DD3), "keystream model matches the example");

    // ready stays low until the init resets have run
    repeat (20) @(posedge clk);
    check(!seq_sched_ready && !seq_init_done, "ready low before cfg_init_done");
    cfg_init_done = 1'b1;
    while (!seq_init_done) begin
      @(posedge clk);
    end
    ok = 1'b1;
    for (int c = 0; c < NUM_CE; c++) begin
      if (resets[c] != ((c == 2) ? 0 : 1)) begin
        ok = 1'b0;
      end
    end
    check(ok, "init resets every enabled ce once");
    check(evt_log.size() == 0, "init resets raise no events");

    // program then read back, scrambled
    begin
      pnf_seq_op_t op;
      logic [ROW_W-1:0] row;
      fill_buffer(0, 1000);
      op = make_op(tag_next, EP_PROGRAM, 0, 0, 12, 3);
      op.scramble = 1'b1;
      op.buf_id = 1'b0;
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS) && (evt.nand_status == 8'hC0),
            "program completes with success");
      row = row_of(0, 12, 3);
      bad = 0;
      for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
        logic [31:0] ks;
        ks = galois32(seed_of(row, s));
        for (int j = 0; j < BEATS_PER_SLOT; j++) begin
          int unsigned beat;
          beat = s * BEATS_PER_SLOT + j;
          if (page_word(0, row, beat) != (buffer_beat(0, beat) ^ ks)) begin
            bad++;
          end
          ks = galois32(ks);
        end
      end
      check(bad == 0, "programmed page holds the scrambled data");
      tag_next++;

      clear_buffer(1);
      op = make_op(tag_next, EP_READ, 0, 0, 12, 3);
      op.scramble = 1'b1;
      op.buf_id = 1'b1;
      send_op(op);
      wait_evt(tag_next, evt);
      check(evt.kind == EVT_DOUT_DONE, "read ends with EVT_DOUT_DONE");
      bad = 0;
      for (int beat = 0; beat < BEATS_PER_PAGE; beat++) begin
        if (buffer_beat(1, beat) != buffer_beat(0, beat)) begin
          bad++;
        end
      end
      check(bad == 0, "scrambled read returns the programmed data");
      check(landed_mask(tag_next) == 32'hFFFF, "read lands all 16 slots");
      tag_next++;
    end

    // plain read and program on several luns at once, with preemption
    begin
      pnf_seq_op_t op;
      int unsigned read_tag [2];
      int unsigned first_resel;
      first_resel = resel_dout;
      preload_page(6, row_of(0, 40, 1), 2000);
      preload_page(7, row_of(1, 41, 2), 3000);
      clear_buffer(0);
      clear_buffer(1);
      fork
        begin
          op = make_op(tag_next, EP_READ, 3, 0, 40, 1);
          op.buf_id = 1'b0;
          read_tag[0] = tag_next;
          tag_next++;
          send_op(op);
          op = make_op(tag_next, EP_READ, 3, 1, 41, 2);
          op.buf_id = 1'b1;
          read_tag[1] = tag_next;
          tag_next++;
          send_op(op);
          repeat (2200) @(posedge clk);
          for (int k = 0; k < 4; k++) begin
            longint unsigned sent_at;
            op = make_op(tag_next, (k % 2 == 0) ? EP_ERASE : EP_READ_STATUS, 4 + k / 2, k % 2, 7, 0);
            tag_next++;
            send_op(op);
            sent_at = now;
            while (cmd_seen_at[4+k/2] < sent_at) begin
              @(posedge clk);
            end
            if (cmd_seen_at[4+k/2] - sent_at > worst_wait) begin
              worst_wait = cmd_seen_at[4+k/2] - sent_at;
            end
            repeat (300) @(posedge clk);
          end
        end
      join
      wait_evt(read_tag[0], evt);
      wait_evt(read_tag[1], evt2);
      check((evt.kind == EVT_DOUT_DONE) && (evt2.kind == EVT_DOUT_DONE), "two reads on one ce finish");
      check(compare_page(0, 6, row_of(0, 40, 1), 1'b0, 16'hFFFF) == 0, "lun 0 data after preemption");
      check(compare_page(1, 7, row_of(1, 41, 2), 1'b0, 16'hFFFF) == 0, "lun 1 data after preemption");
      check(resel_dout > first_resel, "data-out was resumed with 06h-E0h");
      check(worst_wait <= 300, $sformatf("commands get the bus within a chunk (worst %0d clocks)", worst_wait));
      for (int k = tag_next - 4; k < tag_next; k++) begin
        wait_evt(k, evt3);
      end
    end

    // erase, status and failures
    begin
      pnf_seq_op_t op;
      op = make_op(tag_next, EP_ERASE, 1, 1, 12, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS), "erase succeeds");
      tag_next++;

      fail_next[3] = 1'b1;
      op = make_op(tag_next, EP_ERASE, 1, 1, 13, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.status == ST_ERASE_FAIL) && evt.nand_status[0], "erase failure reported");
      tag_next++;

      fail_next[3] = 1'b1;
      fill_buffer(0, 5000);
      op = make_op(tag_next, EP_PROGRAM, 1, 1, 14, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check(evt.status == ST_PROGRAM_FAIL, "program failure reported");
      tag_next++;

      wp_n = 1'b0;
      op = make_op(tag_next, EP_ERASE, 1, 1, 15, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check(evt.status == ST_WRITE_PROTECTED, "write protect reported");
      wp_n = 1'b1;
      tag_next++;

      op = make_op(tag_next, EP_READ_ID, 5, 0, 0, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_DONE) && (evt.result == ID_WORD), "read id result");
      tag_next++;

      op = make_op(tag_next, EP_READ_STATUS, 5, 1, 0, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_DONE) && (evt.result == 32'hC0) && (evt.nand_status == 8'hC0),
            "read status result");
      tag_next++;

      op = make_op(tag_next, EP_RETRY_RESTORE, 5, 1, 0, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_INVALID), "invalid entry ends with INVALID");
      tag_next++;

      op = make_op(tag_next, EP_MP_SECOND, 5, 1, 0, 0);
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_INVALID), "undefined microinstruction ends with INVALID");
      tag_next++;
    end

    // read on a ce whose other lun is busy: 78h polls, then reselect
    begin
      pnf_seq_op_t op;
      int unsigned polls_before;
      int unsigned erase_tag;
      polls_before = polls_78;
      preload_page(14, row_of(0, 9, 9), 7000);
      clear_buffer(1);
      op = make_op(tag_next, EP_ERASE, 7, 1, 30, 0);
      erase_tag = tag_next;
      tag_next++;
      send_op(op);
      repeat (100) @(posedge clk);
      op = make_op(tag_next, EP_READ, 7, 0, 9, 9);
      op.buf_id = 1'b1;
      send_op(op);
      wait_evt(tag_next, evt);
      check(evt.kind == EVT_DOUT_DONE, "read beside an erasing lun finishes");
      check(polls_78 > polls_before, "busy mate forces 78h polling");
      check(compare_page(1, 14, row_of(0, 9, 9), 1'b0, 16'hFFFF) == 0, "polled read data");
      tag_next++;
      wait_evt(erase_tag, evt);
      check(evt.status == ST_SUCCESS, "erase beside the read succeeds");
    end

    // retry read of three slots with the retry entry as feature
    begin
      pnf_seq_op_t op;
      preload_page(2, row_of(0, 70, 5), 9000);
      clear_buffer(0);
      op = make_op(tag_next, EP_RETRY_READ, 1, 0, 70, 5);
      op.retry_step = 4'd3;
      op.slot_mask = 16'b0100_0000_1000_0110;
      op.buf_id = 1'b0;
      send_op(op);
      wait_evt(tag_next, evt);
      check(evt.kind == EVT_DOUT_DONE, "retry read finishes");
      check(compare_page(0, 2, row_of(0, 70, 5), 1'b0, 16'b0100_0000_1000_0110) == 0,
            "retry read fills only the masked slots");
      check(landed_mask(tag_next) == 32'b0100_0000_1000_0110, "retry read lands only the masked slots");
      check(feature[1][8'h89] == retry_value(1'b0, 4'd2, 4'd3), "retry entry written as feature");
      check(landed_flags(tag_next, 1'b0, 1'b0), "retry read lands slots without the soft flags");
      tag_next++;
    end

    // soft steps 0 and 2: the soft entry as feature, and the flags on every landed slot
    for (int step = 0; step <= 2; step += 2) begin
      pnf_seq_op_t op;
      preload_page(3, row_of(1, 71, 6), 9100 + step);
      clear_buffer(1);
      op = make_op(tag_next, EP_RETRY_READ, 1, 1, 71, 6);
      op.retry_step = RETRY_STEP_W'(step);
      op.soft_step = 1'b1;
      op.slot_mask = 16'b1000_0000_0011_0000;
      op.buf_id = 1'b1;
      send_op(op);
      wait_evt(tag_next, evt);
      check(evt.kind == EVT_DOUT_DONE, $sformatf("soft step %0d finishes", step));
      check(feature[1][8'h89] == soft_value(1'b0, 4'd3, RETRY_STEP_W'(step)),
            $sformatf("soft step %0d writes its soft entry as feature", step));
      check(compare_page(1, 3, row_of(1, 71, 6), 1'b0, 16'b1000_0000_0011_0000) == 0,
            $sformatf("soft step %0d fills only the failed slots", step));
      check(landed_mask(tag_next) == 32'b1000_0000_0011_0000,
            $sformatf("soft step %0d lands only the failed slots", step));
      check(landed_flags(tag_next, 1'b1, step == 0),
            $sformatf("soft step %0d lands every slot with soft_step and strobe0 = %0d", step, step == 0));
      tag_next++;
    end

    // withdrawn soft step 0: no bus cycle, the abort to both sides at once
    for (int timeout = 0; timeout < 2; timeout++) begin
      pnf_seq_op_t op;
      int unsigned cycles_before;
      longint unsigned sent_at;
      repeat (200) @(posedge clk);
      cycles_before = bus_cycles;
      op = make_op(tag_next, EP_RETRY_READ, 3, 0, 72, 1);
      op.retry_step = '0;
      op.soft_step = 1'b1;
      op.withdraw = 1'b1;
      op.withdraw_timeout = 1'(timeout);
      op.slot_mask = 16'b0000_0000_0000_0101;
      op.buf_id = 1'b0;
      sent_at = now;
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_RESET_ABORT) && (evt.entry == EP_RETRY_READ)
            && (evt.status == (timeout ? ST_TIMEOUT : ST_ABORTED_BY_RESET)),
            timeout ? "withdrawn soft step ends with EVT_RESET_ABORT and TIMEOUT"
                    : "withdrawn soft step ends with EVT_RESET_ABORT and ABORTED_BY_RESET");
      check(dm_abort_status(tag_next) == int'(timeout ? ST_TIMEOUT : ST_ABORTED_BY_RESET),
            "withdrawn soft step aborts its data-out with the same status");
      check(landed_mask(tag_next) == 0, "withdrawn soft step lands no slot");
      check(bus_cycles == cycles_before, "withdrawn soft step sends no bus cycle");
      check(now - sent_at < 40, $sformatf("withdrawn soft step ends at once (%0d clocks)", now - sent_at));
      tag_next++;
    end

    // busy timeout, then the automatic die reset
    begin
      pnf_seq_op_t op;
      int unsigned read_tag;
      hang_next[8] = 1'b1;
      op = make_op(tag_next, EP_READ, 4, 0, 3, 3);
      op.epoch = 8'd1;
      read_tag = tag_next;
      send_op(op);
      wait_evt(tag_next, evt);
      check((evt.kind == EVT_TIMEOUT) && (evt.status == ST_TIMEOUT), "stuck read times out");
      repeat (20) @(posedge clk);
      check(dm_abort_status(read_tag) == int'(ST_TIMEOUT), "timed-out read aborts its data-out");
      op = make_op(tag_next, EP_LUN_RESET, 4, 0, 0, 0);
      op.epoch = 8'd1;
      send_op(op);
      tag_next++;
      while (evt_count[read_tag] < 2) begin
        @(posedge clk);
      end
      evt = evt_log[evt_log.size() - 1];
      check((evt.entry == EP_LUN_RESET) && (evt.kind == EVT_DONE) && !stuck[8], "die reset clears the hang");
    end

    // busy timeout counted through 78h polls while the ce mate erases
    begin
      pnf_seq_op_t     op;
      int unsigned     erase_tag;
      int unsigned     read_tag;
      longint unsigned started;
      longint unsigned ended;
      longint unsigned period;
      longint unsigned limit;
      int unsigned     polls;
      op = make_op(tag_next, EP_ERASE, 5, 1, 60, 0);
      erase_tag = tag_next;
      tag_next++;
      send_op(op);
      repeat (200) @(posedge clk);
      hang_next[10] = 1'b1;
      poll_times[10].delete();
      op = make_op(tag_next, EP_READ, 5, 0, 61, 0);
      op.epoch = 8'd1;
      read_tag = tag_next;
      send_op(op);
      wait_evt(read_tag, evt);
      started = twb_end_at[5];
      ended = evt_valid_at[{EP_READ, TAG_W'(read_tag)}];
      polls = poll_times[10].size();
      period = 0;
      for (int i = 1; i < polls; i++) begin
        if (poll_times[10][i] - poll_times[10][i-1] > period) begin
          period = poll_times[10][i] - poll_times[10][i-1];
        end
      end
      limit = started + cfg_profile[1].timeout[TO_READ] + cfg_profile[1].poll_interval + poll_clocks(1);
      $display("timeout under polls: %0d polls %0d clocks apart at most, event %0d clocks after the wait began",
               polls, period, ended - started);
      check((evt.kind == EVT_TIMEOUT) && (polls >= 10) && busy_count[11] != 0,
            "read beside an erasing mate times out while polling");
      check((ended >= started + cfg_profile[1].timeout[TO_READ]) && (ended <= limit),
            $sformatf("timeout counted through the polls (%0d clocks, limit %0d)", ended - started, limit - started));

      op = make_op(read_tag, EP_LUN_RESET, 5, 0, 0, 0);
      op.epoch = 8'd1;
      send_op(op);
      tag_next++;
      while (evt_count[read_tag] < 2) begin
        @(posedge clk);
      end
      wait_evt(erase_tag, evt2);
      check((evt2.kind == EVT_RESET_ABORT) && !stuck[10], "die reset clears the hang and stops the mate's erase");
    end

    // reset in mid data-out, with a program on the other lun
    begin
      pnf_seq_op_t op;
      int unsigned read_tag;
      int unsigned prog_tag;
      int unsigned reset_tag;
      preload_page(12, row_of(0, 5, 5), 11000);
      fill_buffer(1, 12000);
      op = make_op(tag_next, EP_PROGRAM, 6, 1, 6, 6);
      op.buf_id = 1'b1;
      prog_tag = tag_next;
      tag_next++;
      send_op(op);
      repeat (400) @(posedge clk);
      op = make_op(tag_next, EP_READ, 6, 0, 5, 5);
      op.buf_id = 1'b0;
      read_tag = tag_next;
      tag_next++;
      send_op(op);
      while (!(seq_phy_valid && (seq_phy_cyc.ctype == CYC_DOUT) && (seq_phy_cyc.ce == 3'd6))) begin
        @(posedge clk);
      end
      repeat (500) @(posedge clk);
      op = make_op(tag_next, EP_RESET, 6, 0, 0, 0);
      reset_tag = tag_next;
      tag_next++;
      send_op(op);
      wait_evt(read_tag, evt);
      wait_evt(prog_tag, evt2);
      wait_evt(reset_tag, evt3);
      check((evt.kind == EVT_RESET_ABORT) && (evt.status == ST_ABORTED_BY_RESET), "reset aborts the read");
      check(evt2.kind == EVT_RESET_ABORT, "target reset aborts the program on the other lun");
      check((evt3.kind == EVT_DONE) && (evt3.status == ST_SUCCESS), "reset op completes");
      check(find_evt(reset_tag) > find_evt(read_tag), "aborts come before the reset completes");
      repeat (20) @(posedge clk);
      check(dm_abort_status(read_tag) == int'(ST_ABORTED_BY_RESET), "reset aborts the read's data-out");
      check(resets[6] == 2, "reset reached the ce");
    end

    // suspend an erase for a read, then resume it
    begin
      pnf_seq_op_t op;
      int unsigned erase_tag;
      int unsigned read_tag;
      trace = 1'b1;
      preload_page(0, row_of(0, 2, 2), 13000);
      clear_buffer(0);
      op = make_op(tag_next, EP_ERASE, 0, 0, 50, 0);
      erase_tag = tag_next;
      tag_next++;
      send_op(op);
      repeat (1000) @(posedge clk);
      op = make_op(erase_tag, EP_SUSPEND, 0, 0, 50, 0);
      send_op(op);
      while (evt_log.size() == 0 || evt_log[evt_log.size() - 1].entry != EP_SUSPEND) begin
        @(posedge clk);
      end
      evt = evt_log[evt_log.size() - 1];
      check((evt.kind == EVT_SUSPENDED) && (evt.tag == TAG_W'(erase_tag)), "erase suspended");
      op = make_op(tag_next, EP_READ, 0, 0, 2, 2);
      op.buf_id = 1'b0;
      read_tag = tag_next;
      tag_next++;
      send_op(op);
      wait_evt(read_tag, evt);
      check(evt.kind == EVT_DOUT_DONE, "read runs during the suspension");
      check(compare_page(0, 0, row_of(0, 2, 2), 1'b0, 16'hFFFF) == 0, "read data during the suspension");
      op = make_op(erase_tag, EP_RESUME, 0, 0, 50, 0);
      send_op(op);
      while (evt_count[erase_tag] < 3) begin
        @(posedge clk);
      end
      evt = evt_log[evt_log.size() - 1];
      check((evt.entry == EP_ERASE) && (evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS),
            "resumed erase completes");
      check((suspends_seen == 1) && (resumes_seen == 1), $sformatf("one suspend and one resume on the bus (%0d %0d)", suspends_seen, resumes_seen));
      trace = 1'b0;
    end

    // suspend that arrives after the op has finished
    begin
      pnf_seq_op_t op;
      int unsigned prog_tag;
      fill_buffer(1, 15000);
      op = make_op(tag_next, EP_PROGRAM, 0, 1, 51, 0);
      op.buf_id = 1'b1;
      prog_tag = tag_next;
      tag_next++;
      send_op(op);
      while (!(busy_count[1] != 0)) begin
        @(posedge clk);
      end
      while (busy_count[1] > 2) begin
        @(posedge clk);
      end
      op = make_op(prog_tag, EP_SUSPEND, 0, 1, 51, 0);
      send_op(op);
      while (evt_count[prog_tag] < 2) begin
        @(posedge clk);
      end
      ok = 1'b0;
      foreach (evt_log[i]) begin
        if ((evt_log[i].tag == TAG_W'(prog_tag)) && (evt_log[i].entry == EP_SUSPEND)
            && (evt_log[i].kind == EVT_NOT_SUSPENDED)) begin
          ok = 1'b1;
        end
      end
      check(ok, "late suspend reports not suspended");
      ok = 1'b0;
      foreach (evt_log[i]) begin
        if ((evt_log[i].tag == TAG_W'(prog_tag)) && (evt_log[i].entry == EP_PROGRAM)
            && (evt_log[i].kind == EVT_DONE) && (evt_log[i].status == ST_SUCCESS)) begin
          ok = 1'b1;
        end
      end
      check(ok, "program still completes once");
    end

    // suspend that reaches the sequencer after the op's last status read, with a read behind it
    begin
      pnf_seq_op_t op;
      int unsigned erase_tag;
      int unsigned read_tag;
      int unsigned suspends_before;
      op = make_op(tag_next, EP_ERASE, 0, 0, 52, 0);
      erase_tag = tag_next;
      tag_next++;
      send_op(op);
      while (!evt_count.exists(erase_tag)) begin
        @(posedge clk);
      end
      suspends_before = suspends_seen;
      op = make_op(erase_tag, EP_SUSPEND, 0, 0, 52, 0);
      send_op(op);
      preload_page(0, row_of(0, 3, 1), 13100);
      clear_buffer(0);
      op = make_op(tag_next, EP_READ, 0, 0, 3, 1);
      op.buf_id = 1'b0;
      read_tag = tag_next;
      tag_next++;
      send_op(op);
      wait_evt(read_tag, evt);
      check(evt.kind == EVT_DOUT_DONE, "read behind a late suspend runs");
      check(compare_page(0, 0, row_of(0, 3, 1), 1'b0, 16'hFFFF) == 0, "read data behind a late suspend");
      check(evt_count[erase_tag] == 2, "late suspend reports once");
      ok = 1'b0;
      foreach (evt_log[i]) begin
        if ((evt_log[i].tag == TAG_W'(erase_tag)) && (evt_log[i].entry == EP_SUSPEND)
            && (evt_log[i].kind == EVT_NOT_SUSPENDED) && (evt_log[i].status == ST_SUCCESS)) begin
          ok = 1'b1;
        end
      end
      check(ok, "suspend after the last status read reports not suspended with SUCCESS");
      check(suspends_seen == suspends_before, "suspend after the last status read sends no bus cycle");
    end

    repeat (2000) @(posedge clk);
    check(nand_errors == 0, $sformatf("nand responder saw no protocol error (%0d)", nand_errors));
    check(dm_errors == 0, "slots land only after their words are written");
    ok = 1'b1;
    foreach (evt_op_count[key]) begin
      if (evt_op_count[key] != 1) begin
        ok = 1'b0;
        $display("entry %0d tag %0d has %0d events", key >> TAG_W, key % NUM_TAGS, evt_op_count[key]);
      end
    end
    check(ok, "every op has exactly one terminal event");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    wait (now == WATCHDOG);
    $display("FAIL watchdog at %0d clocks", now);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
