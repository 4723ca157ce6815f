package pnf_cfg_pkg;

  import pnf_pkg::*;

  localparam logic [31:0] CFG_ID_VALUE = 32'h504E_0100;

  // address regions, byte address bits 19:12
  localparam logic [7:0] REGION_GLOBAL = 8'h00;
  localparam logic [7:0] REGION_CHAN = 8'h01;
  localparam logic [7:0] REGION_LUN = 8'h04;
  localparam logic [3:0] REGION_BANK = 4'h1;

  // global registers, word index
  localparam logic [5:0] REG_ID = 6'h00;
  localparam logic [5:0] REG_GEOMETRY = 6'h01;
  localparam logic [5:0] REG_GLOBAL_STATUS = 6'h02;
  localparam logic [5:0] REG_SQ_BASE_LO = 6'h04;
  localparam logic [5:0] REG_SQ_BASE_HI = 6'h05;
  localparam logic [5:0] REG_SQ_SIZE = 6'h06;
  localparam logic [5:0] REG_SQ_TAIL = 6'h07;
  localparam logic [5:0] REG_SQ_HEAD = 6'h08;
  localparam logic [5:0] REG_CQ_BASE_LO = 6'h0C;
  localparam logic [5:0] REG_CQ_BASE_HI = 6'h0D;
  localparam logic [5:0] REG_CQ_SIZE = 6'h0E;
  localparam logic [5:0] REG_CQ_HEAD = 6'h0F;
  localparam logic [5:0] REG_CQ_TAIL = 6'h10;
  localparam logic [5:0] REG_IRQ_CTRL = 6'h14;
  localparam logic [5:0] REG_IRQ_TIMER = 6'h15;
  localparam logic [5:0] REG_IRQ_STATUS = 6'h16;

  // ring limits
  localparam int unsigned RING_PTR_W = 15;
  localparam logic [15:0] RING_SIZE_MIN = 16'd2;
  localparam logic [15:0] RING_SIZE_MAX = 16'h8000;

  // channel control registers, word index
  localparam logic [2:0] REG_CH_CTRL = 3'd0;
  localparam logic [2:0] REG_CH_ABORT = 3'd1;
  localparam logic [2:0] REG_CH_STATUS = 3'd2;
  localparam logic [2:0] REG_CH_COMMIT = 3'd3;
  localparam logic [2:0] REG_CH_COPY = 3'd4;

  // lun registers, word index
  localparam logic [1:0] REG_LUN_LIMITS = 2'd0;
  localparam logic [1:0] REG_LUN_STATUS = 2'd1;
  localparam logic [1:0] REG_LUN_CLEAR = 2'd2;
  localparam logic [1:0] REG_LUN_SOFT = 2'd3;

  localparam pnf_lun_limits_t LUN_LIMITS_RESET = '{
    suspend_limit: 3'd3,
    reads_per_suspend: 3'd2,
    bypass_limit: 4'd4
  };

  // bank window, word index bits 9:0
  localparam int unsigned BANK_WORD_W = 10;
  localparam logic [9:0] BANK_PHASE_LAST = 10'h013;
  localparam logic [9:0] BANK_T_WB = 10'h014;
  localparam logic [9:0] BANK_T_WHR = 10'h015;
  localparam logic [9:0] BANK_T_ADL = 10'h016;
  localparam logic [9:0] BANK_T_CCS = 10'h017;
  localparam logic [9:0] BANK_T_RR = 10'h018;
  localparam logic [9:0] BANK_POLL_INTERVAL = 10'h019;
  localparam logic [9:0] BANK_ADDR_FORMAT = 10'h01A;
  localparam logic [9:0] BANK_SUSP_BIT = 10'h01B;
  localparam logic [9:0] BANK_RETRY_LEN = 10'h01C;
  localparam logic [9:0] BANK_LDPC_CFG = 10'h01D;
  localparam logic [9:0] BANK_SOFT_MAG = 10'h01E;
  localparam logic [9:0] BANK_TIMEOUT_FIRST = 10'h020;
  localparam logic [9:0] BANK_ENTRY_FIRST = 10'h040;
  localparam logic [9:0] BANK_SEQ_FIRST = 10'h080;
  localparam logic [9:0] BANK_RETRY_FIRST = 10'h200;
  localparam logic [9:0] BANK_SOFT_FIRST = 10'h300;

  typedef enum logic [2:0] {
    BANK_AREA_PROFILE = 3'd0,
    BANK_AREA_ENTRY   = 3'd1,
    BANK_AREA_SEQ     = 3'd2,
    BANK_AREA_RETRY   = 3'd3,
    BANK_AREA_SOFT    = 3'd4,
    BANK_AREA_NONE    = 3'd5
  } pnf_bank_area_e;

  function automatic pnf_bank_area_e bank_area(input logic [BANK_WORD_W-1:0] word);
    pnf_bank_area_e area;
    if (word <= BANK_SOFT_MAG) begin
      area = BANK_AREA_PROFILE;
    end else if (word[9:3] == BANK_TIMEOUT_FIRST[9:3]) begin
      area = BANK_AREA_PROFILE;
    end else if (word[9:4] == BANK_ENTRY_FIRST[9:4]) begin
      area = BANK_AREA_ENTRY;
    end else if (word[9:7] == BANK_SEQ_FIRST[9:7]) begin
      area = BANK_AREA_SEQ;
    end else if (word[9:8] == BANK_RETRY_FIRST[9:8]) begin
      area = BANK_AREA_RETRY;
    end else if (word[9:7] == BANK_SOFT_FIRST[9:7]) begin
      area = BANK_AREA_SOFT;
    end else begin
      area = BANK_AREA_NONE;
    end
    return area;
  endfunction

  // profile words, retry length included
  function automatic logic [31:0] profile_read(
    input pnf_profile_t profile, input logic [RETRY_STEP_W-1:0] retry_len, input logic [5:0] word);
    logic [31:0] data;
    data = '0;
    if (word <= BANK_PHASE_LAST[5:0]) begin
      data[13:0] = profile.cyc[word[4:2]][word[1:0]];
    end else if (word[5:3] == BANK_TIMEOUT_FIRST[5:3]) begin
      data[TIMEOUT_W-1:0] = profile.timeout[word[2:0]];
    end else begin
      unique case (word)
        BANK_T_WB[5:0]: data[15:0] = profile.t_wb;
        BANK_T_WHR[5:0]: data[15:0] = profile.t_whr;
        BANK_T_ADL[5:0]: data[15:0] = profile.t_adl;
        BANK_T_CCS[5:0]: data[15:0] = profile.t_ccs;
        BANK_T_RR[5:0]: data[15:0] = profile.t_rr;
        BANK_POLL_INTERVAL[5:0]: data[15:0] = profile.poll_interval;
        BANK_ADDR_FORMAT[5:0]: begin
          data[3:0] = profile.page_bits;
          data[12:8] = profile.block_bits;
        end
        BANK_SUSP_BIT[5:0]: data[2:0] = profile.susp_bit;
        BANK_RETRY_LEN[5:0]: data[RETRY_STEP_W-1:0] = retry_len;
        default: data = '0;
      endcase
    end
    return data;
  endfunction

  function automatic pnf_profile_t profile_write(
    input pnf_profile_t profile, input logic [5:0] word, input logic [TIMEOUT_W-1:0] data);
    pnf_profile_t result;
    result = profile;
    if (word <= BANK_PHASE_LAST[5:0]) begin
      result.cyc[word[4:2]][word[1:0]] = data[13:0];
    end else if (word[5:3] == BANK_TIMEOUT_FIRST[5:3]) begin
      result.timeout[word[2:0]] = data[TIMEOUT_W-1:0];
    end else begin
      unique case (word)
        BANK_T_WB[5:0]: result.t_wb = data[15:0];
        BANK_T_WHR[5:0]: result.t_whr = data[15:0];
        BANK_T_ADL[5:0]: result.t_adl = data[15:0];
        BANK_T_CCS[5:0]: result.t_ccs = data[15:0];
        BANK_T_RR[5:0]: result.t_rr = data[15:0];
        BANK_POLL_INTERVAL[5:0]: result.poll_interval = data[15:0];
        BANK_ADDR_FORMAT[5:0]: begin
          result.page_bits = data[3:0];
          result.block_bits = data[12:8];
        end
        BANK_SUSP_BIT[5:0]: result.susp_bit = data[2:0];
        default: result = profile;
      endcase
    end
    return result;
  endfunction

  // ldpc settings, hard limit at the 99th-percentile count of the design load
  localparam pnf_ldpc_cfg_t LDPC_CFG_RESET = '{
    soft_len: 3'd0,
    soft_mag: {3'd1, 3'd2, 3'd3, 3'd4, 3'd5, 3'd6, 3'd7},
    hard_mag: 3'd4,
    hard_iter_limit: 6'd10,
    soft_iter_limit: 6'd40
  };

  // the magnitude table reads through a register of its own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] ldpc_read(input pnf_ldpc_cfg_t settings);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] data;
    data = '0;
    data[2:0] = settings.hard_mag;
    data[13:8] = settings.hard_iter_limit;
    data[21:16] = settings.soft_iter_limit;
    data[26:24] = settings.soft_len;
    return data;
  endfunction

  // a strobe count above the table is stored as the largest one
  function automatic logic [SOFT_LEN_W-1:0] soft_len_clamp(input logic [SOFT_LEN_W-1:0] value);
    return (value > SOFT_LEN_W'(SOFT_LEN_MAX)) ? SOFT_LEN_W'(SOFT_LEN_MAX) : value;
  endfunction

  function automatic logic [31:0] entry_read(input pnf_entry_t entry);
    logic [31:0] data;
    data = '0;
    data[SEQ_PC_W-1:0] = entry.pc;
    data[8] = entry.target_scope;
    data[31] = entry.valid;
    return data;
  endfunction

  function automatic pnf_entry_t entry_write(input logic valid, input logic target_scope,
                                             input logic [SEQ_PC_W-1:0] pc);
    pnf_entry_t entry;
    entry.valid = valid;
    entry.target_scope = target_scope;
    entry.pc = pc;
    return entry;
  endfunction

endpackage
