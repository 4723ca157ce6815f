package pnf_top_regs_pkg;

  // global registers
  localparam logic [19:0] REG_ID = 20'h00000;
  localparam logic [19:0] REG_GEOMETRY = 20'h00004;
  localparam logic [19:0] REG_GLOBAL_STATUS = 20'h00008;
  localparam logic [19:0] REG_SQ_BASE_LO = 20'h00010;
  localparam logic [19:0] REG_SQ_BASE_HI = 20'h00014;
  localparam logic [19:0] REG_SQ_SIZE = 20'h00018;
  localparam logic [19:0] REG_SQ_TAIL = 20'h0001C;
  localparam logic [19:0] REG_SQ_HEAD = 20'h00020;
  localparam logic [19:0] REG_CQ_BASE_LO = 20'h00030;
  localparam logic [19:0] REG_CQ_BASE_HI = 20'h00034;
  localparam logic [19:0] REG_CQ_SIZE = 20'h00038;
  localparam logic [19:0] REG_CQ_HEAD = 20'h0003C;
  localparam logic [19:0] REG_CQ_TAIL = 20'h00040;
  localparam logic [19:0] REG_IRQ_CTRL = 20'h00050;
  localparam logic [19:0] REG_IRQ_TIMER = 20'h00054;
  localparam logic [19:0] REG_IRQ_STATUS = 20'h00058;

  localparam int unsigned GLOBAL_STATUS_CFG_INIT = 0;
  localparam int unsigned GLOBAL_STATUS_CH_INIT = 1;
  localparam int unsigned GLOBAL_STATUS_SQ_ERROR = 2;
  localparam int unsigned GLOBAL_STATUS_CQ_ERROR = 3;

  localparam logic [31:0] ID_VALUE = 32'h504E_0100;
  localparam logic [31:0] GEOMETRY_RING = 32'h0002_0808;

  // channel control
  localparam logic [19:0] CH_BASE = 20'h01000;
  localparam logic [19:0] CH_STRIDE = 20'h00020;
  localparam logic [19:0] CH_CTRL = 20'h00;
  localparam logic [19:0] CH_ABORT = 20'h04;
  localparam logic [19:0] CH_STATUS = 20'h08;
  localparam logic [19:0] CH_COMMIT = 20'h0C;
  localparam logic [19:0] CH_COPY = 20'h10;

  localparam int unsigned CH_CTRL_OFFLINE = 0;
  localparam int unsigned CH_CTRL_WP = 1;
  localparam int unsigned CH_STATUS_OFFLINE = 8;
  localparam int unsigned CH_STATUS_SHADOW_BUSY = 9;
  localparam int unsigned CH_STATUS_ACTIVE_BUSY = 10;
  localparam int unsigned CH_STATUS_SWEEP_BUSY = 11;
  localparam int unsigned CH_STATUS_SEQ_INIT = 12;

  // lun registers
  localparam logic [19:0] LUN_BASE = 20'h04000;
  localparam logic [19:0] LUN_STRIDE = 20'h00010;
  localparam logic [19:0] LUN_LIMITS = 20'h0;
  localparam logic [19:0] LUN_STATUS = 20'h4;
  localparam logic [19:0] LUN_CLEAR = 20'h8;

  localparam int unsigned LUN_STATUS_FAILED = 16;

  // banked configuration
  localparam logic [19:0] BANK_BASE = 20'h10000;
  localparam logic [19:0] BANK_STRIDE = 20'h02000;
  localparam logic [19:0] BANK_ACTIVE = 20'h01000;
  localparam logic [19:0] BANK_T_WB = 20'h050;
  localparam logic [19:0] BANK_T_WHR = 20'h054;
  localparam logic [19:0] BANK_T_ADL = 20'h058;
  localparam logic [19:0] BANK_T_CCS = 20'h05C;
  localparam logic [19:0] BANK_T_RR = 20'h060;
  localparam logic [19:0] BANK_POLL = 20'h064;
  localparam logic [19:0] BANK_ADDR_FORMAT = 20'h068;
  localparam logic [19:0] BANK_SUSP_BIT = 20'h06C;
  localparam logic [19:0] BANK_RETRY_LEN = 20'h070;
  localparam logic [19:0] BANK_TIMEOUT = 20'h080;
  localparam logic [19:0] BANK_ENTRY = 20'h100;
  localparam logic [19:0] BANK_SEQ = 20'h200;
  localparam logic [19:0] BANK_RETRY = 20'h800;

  function automatic logic [19:0] ch_reg(int unsigned ch, logic [19:0] offset);
    return CH_BASE + CH_STRIDE * 20'(ch) + offset;
  endfunction

  function automatic logic [19:0] lun_reg(int unsigned ch, int unsigned ce, int unsigned lun, logic [19:0] offset);
    return LUN_BASE + LUN_STRIDE * 20'(16 * ch + 2 * ce + lun) + offset;
  endfunction

  function automatic logic [19:0] shadow_reg(int unsigned ch, logic [19:0] offset);
    return BANK_BASE + BANK_STRIDE * 20'(ch) + offset;
  endfunction

  function automatic logic [19:0] active_reg(int unsigned ch, logic [19:0] offset);
    return BANK_BASE + BANK_STRIDE * 20'(ch) + BANK_ACTIVE + offset;
  endfunction

  function automatic logic [19:0] phase_reg(int unsigned cycle_type, int unsigned phase);
    return 20'h10 * 20'(cycle_type) + 20'h4 * 20'(phase);
  endfunction

  // microinstructions as the sequence table section encodes them
  function automatic logic [31:0] mi(int unsigned opcode, logic [27:0] argument);
    return {4'(opcode), argument};
  endfunction

  // reset contents of the sequence table, typed from the specification
  function automatic logic [31:0] reset_mi(int unsigned pc);
    case (pc)
      0: return mi(1, 28'h00);
      1: return mi(2, 28'h000);
      2: return mi(1, 28'hA9_3230);
      3: return mi(5, 28'd0);
      4: return mi(4, 28'h2000);
      5: return mi(0, 0);
      6: return mi(1, 28'h80);
      7: return mi(2, 28'h000);
      8: return mi(3, 0);
      9: return mi(1, 28'hAD_1110);
      10: return mi(5, 28'd1);
      11: return mi(6, 28'h2007);
      12: return mi(0, 0);
      13: return mi(1, 28'h60);
      14: return mi(2, 28'h100);
      15: return mi(1, 28'hB2_60D0);
      16: return mi(5, 28'd2);
      17: return mi(6, 28'h2007);
      18: return mi(0, 0);
      19: return mi(1, 28'h90);
      20: return mi(2, 28'h200);
      21: return mi(4, 28'h200);
      22: return mi(0, 0);
      23: return mi(6, 28'b101);
      24: return mi(0, 0);
      25: return mi(1, 28'hFF);
      26: return mi(5, 28'd3);
      27: return mi(0, 0);
      28: return mi(1, 28'h06);
      29: return mi(2, 28'h000);
      30: return mi(1, 28'hE0);
      31: return mi(0, 0);
      32: return mi(1, 28'h85);
      33: return mi(2, 28'h000);
      34: return mi(0, 0);
      35: return mi(7, 28'h000EF);
      36: return mi(5, 28'd4);
      37: return mi(0, 0);
      38: return mi(1, 28'hFF);
      39: return mi(5, 28'd3);
      41: return mi(5, 28'd0);
      42: return mi(1, 28'h00);
      43: return mi(2, 28'h1000);
      44: return mi(1, 28'h83_3030);
      45: return mi(5, 28'd1);
      46: return mi(1, 28'h80);
      47: return mi(2, 28'h1000);
      48: return mi(3, 28'h1000);
      49: return mi(1, 28'h8A_1010);
      50: return mi(2, 28'h1100);
      51: return mi(1, 28'h90_D0D0);
      117: return mi(7, 28'h1_89EF);
      118: return mi(5, 28'd4);
      119: return mi(1, 28'h00);
      120: return mi(2, 28'h000);
      121: return mi(1, 28'h30);
      122: return mi(5, 28'd0);
      123: return mi(4, 28'h100);
      125: return mi(7, 28'h2_89EF);
      126: return mi(5, 28'd4);
      default: return mi(0, 0);
    endcase
  endfunction

  // reset entry table: valid bit 31, target scope bit 8, program counter 6:0
  function automatic logic [31:0] reset_entry(int unsigned ep);
    case (ep)
      0: return 32'h8000_0000;
      1: return 32'h8000_0006;
      2: return 32'h8000_000D;
      3: return 32'h8000_0113;
      4: return 32'h8000_0017;
      5: return 32'h8000_0119;
      8: return 32'h8000_0175;
      9: return 32'h8000_0029;
      11: return 32'h8000_0123;
      12: return 32'h8000_001C;
      13: return 32'h8000_0020;
      14: return 32'h8000_017D;
      15: return 32'h8000_0126;
      default: return 32'h0;
    endcase
  endfunction

  // reset profile: phase registers hold the vector in 13:8 and the count in 7:0
  function automatic logic [31:0] reset_phase(int unsigned cycle_type, int unsigned phase);
    case ({4'(cycle_type), 4'(phase)})
      8'h00: return 32'h3304;
      8'h01: return 32'h3B03;
      8'h10: return 32'h3504;
      8'h11: return 32'h3D03;
      8'h20: return 32'h3901;
      8'h30: return 32'h0901;
      8'h40: return 32'h0904;
      8'h41: return 32'h1903;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] reset_timeout(int unsigned to_class);
    case (to_class)
      0: return 100_000;
      1: return 400_000;
      2: return 4_000_000;
      3: return 400_000;
      4: return 10_000;
      5: return 100_000;
      6: return 100_000;
      default: return 10_000;
    endcase
  endfunction

endpackage
