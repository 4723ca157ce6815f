package pnf_seq_default_pkg;

  import pnf_pkg::*;

  // entry program counters of the reset contents
  localparam logic [SEQ_PC_W-1:0] PC_READ = 7'd0;
  localparam logic [SEQ_PC_W-1:0] PC_PROGRAM = 7'd6;
  localparam logic [SEQ_PC_W-1:0] PC_ERASE = 7'd13;
  localparam logic [SEQ_PC_W-1:0] PC_READ_ID = 7'd19;
  localparam logic [SEQ_PC_W-1:0] PC_READ_STATUS = 7'd23;
  localparam logic [SEQ_PC_W-1:0] PC_RESET = 7'd25;
  localparam logic [SEQ_PC_W-1:0] PC_RESEL_DOUT = 7'd28;
  localparam logic [SEQ_PC_W-1:0] PC_RESEL_DIN = 7'd32;
  localparam logic [SEQ_PC_W-1:0] PC_FEATURE = 7'd35;
  localparam logic [SEQ_PC_W-1:0] PC_LUN_RESET = 7'd38;
  localparam logic [SEQ_PC_W-1:0] PC_READ_PAIR = 7'd41;
  localparam logic [SEQ_PC_W-1:0] PC_PROGRAM_PAIR = 7'd45;
  localparam logic [SEQ_PC_W-1:0] PC_ERASE_PAIR = 7'd50;
  localparam logic [SEQ_PC_W-1:0] PC_RETRY_READ = 7'd117;
  localparam logic [SEQ_PC_W-1:0] PC_RETRY_RESTORE = 7'd125;

  // read offset feature of the retry programs
  localparam logic [7:0] RETRY_FEATURE = 8'h89;

  // plane field, argument bits 13:12 of ADDR, DIN, DOUT and STATUS_POLL
  typedef enum logic [1:0] {
    PLANE_FIRST  = 2'd0,
    PLANE_SECOND = 2'd1,
    PLANE_EACH   = 2'd2
  } pnf_plane_sel_e;

  localparam int unsigned MI_PLANE_LSB = 12;
  localparam int unsigned MI_PAIR_PC_LSB = 16;
  localparam int unsigned MI_PAIR_BRANCH = 23;

  function automatic logic [31:0] mi_cmd(input logic [7:0] cmd_byte);
    return {MI_CMD, 20'd0, cmd_byte};
  endfunction

  // a pair sends pair_byte instead and goes on at pair_pc
  function automatic logic [31:0] mi_cmd_pair(
    input logic [7:0] cmd_byte, input logic [7:0] pair_byte, input logic [SEQ_PC_W-1:0] pair_pc);
    return {MI_CMD, 4'd0, 1'b1, pair_pc, pair_byte, cmd_byte};
  endfunction

  function automatic logic [31:0] mi_addr(input pnf_addr_mode_e mode, input logic [7:0] literal,
                                          input pnf_plane_sel_e plane = PLANE_FIRST);
    return {MI_ADDR, 14'd0, plane, 2'd0, mode, literal};
  endfunction

  function automatic logic [31:0] mi_din(input pnf_plane_sel_e plane = PLANE_FIRST);
    return {MI_DIN, 14'd0, plane, 12'd0};
  endfunction

  function automatic logic [31:0] mi_dout(input pnf_dout_dest_e dest,
                                          input pnf_plane_sel_e plane = PLANE_FIRST);
    return {MI_DOUT, 14'd0, plane, 2'd0, dest, 8'd0};
  endfunction

  function automatic logic [31:0] mi_wait(input pnf_to_class_e to_class);
    return {MI_WAIT_READY, 25'd0, to_class};
  endfunction

  function automatic logic [31:0] mi_poll(input logic lun_addr, input logic loop,
                                          input logic record,
                                          input pnf_plane_sel_e plane = PLANE_FIRST);
    return {MI_STATUS_POLL, 14'd0, plane, 9'd0, record, loop, lun_addr};
  endfunction

  function automatic logic [31:0] mi_feature(input logic [7:0] cmd_byte,
                                             input logic [7:0] feat_addr,
                                             input pnf_fparam_src_e source, input logic lun_cycle);
    return {MI_FEATURE_WRITE, 9'd0, lun_cycle, source, feat_addr, cmd_byte};
  endfunction

  function automatic logic [31:0] mi_end();
    return {MI_END, 28'd0};
  endfunction

  function automatic logic [31:0] default_mi(input logic [SEQ_PC_W-1:0] pc);
    logic [31:0] word;
    unique case (pc)
      // read
      7'd0: word = mi_cmd(8'h00);
      7'd1: word = mi_addr(ADDR_FULL, 8'h00);
      7'd2: word = mi_cmd_pair(8'h30, 8'h32, PC_READ_PAIR);
      7'd3: word = mi_wait(TO_READ);
      7'd4: word = mi_dout(DOUT_PAGE, PLANE_EACH);
      7'd5: word = mi_end();
      // program
      7'd6: word = mi_cmd(8'h80);
      7'd7: word = mi_addr(ADDR_FULL, 8'h00);
      7'd8: word = mi_din();
      7'd9: word = mi_cmd_pair(8'h10, 8'h11, PC_PROGRAM_PAIR);
      7'd10: word = mi_wait(TO_PROGRAM);
      7'd11: word = mi_poll(1'b1, 1'b1, 1'b1, PLANE_EACH);
      7'd12: word = mi_end();
      // erase
      7'd13: word = mi_cmd(8'h60);
      7'd14: word = mi_addr(ADDR_ROW, 8'h00);
      7'd15: word = mi_cmd_pair(8'hD0, 8'h60, PC_ERASE_PAIR);
      7'd16: word = mi_wait(TO_ERASE);
      7'd17: word = mi_poll(1'b1, 1'b1, 1'b1, PLANE_EACH);
      7'd18: word = mi_end();
      // read id
      7'd19: word = mi_cmd(8'h90);
      7'd20: word = mi_addr(ADDR_LITERAL, 8'h00);
      7'd21: word = mi_dout(DOUT_RESULT);
      7'd22: word = mi_end();
      // read status
      7'd23: word = mi_poll(1'b1, 1'b0, 1'b1);
      7'd24: word = mi_end();
      // reset
      7'd25: word = mi_cmd(8'hFF);
      7'd26: word = mi_wait(TO_RESET);
      7'd27: word = mi_end();
      // reselect for data-out
      7'd28: word = mi_cmd(8'h06);
      7'd29: word = mi_addr(ADDR_FULL, 8'h00);
      7'd30: word = mi_cmd(8'hE0);
      7'd31: word = mi_end();
      // reselect for data-in
      7'd32: word = mi_cmd(8'h85);
      7'd33: word = mi_addr(ADDR_FULL, 8'h00);
      7'd34: word = mi_end();
      // set features
      7'd35: word = mi_feature(8'hEF, 8'h00, FPARAM_OPERAND, 1'b0);
      7'd36: word = mi_wait(TO_FEATURE);
      7'd37: word = mi_end();
      // automatic die reset
      7'd38: word = mi_cmd(8'hFF);
      7'd39: word = mi_wait(TO_RESET);
      // second plane of a read pair, back into the read at its wait
      7'd41: word = mi_wait(TO_READ);
      7'd42: word = mi_cmd(8'h00);
      7'd43: word = mi_addr(ADDR_FULL, 8'h00, PLANE_SECOND);
      7'd44: word = mi_cmd_pair(8'h30, 8'h30, PC_READ + 7'd3);
      // second plane of a program pair
      7'd45: word = mi_wait(TO_PROGRAM);
      7'd46: word = mi_cmd(8'h80);
      7'd47: word = mi_addr(ADDR_FULL, 8'h00, PLANE_SECOND);
      7'd48: word = mi_din(PLANE_SECOND);
      7'd49: word = mi_cmd_pair(8'h10, 8'h10, PC_PROGRAM + 7'd4);
      // second plane of an erase pair
      7'd50: word = mi_addr(ADDR_ROW, 8'h00, PLANE_SECOND);
      7'd51: word = mi_cmd_pair(8'hD0, 8'hD0, PC_ERASE + 7'd3);
      // retry step: read offset from the lun's retry entry, read, failed slots only
      7'd117: word = mi_feature(8'hEF, RETRY_FEATURE, FPARAM_RETRY_STEP, 1'b0);
      7'd118: word = mi_wait(TO_FEATURE);
      7'd119: word = mi_cmd(8'h00);
      7'd120: word = mi_addr(ADDR_FULL, 8'h00);
      7'd121: word = mi_cmd(8'h30);
      7'd122: word = mi_wait(TO_READ);
      7'd123: word = mi_dout(DOUT_FAILED);
      7'd124: word = mi_end();
      // restore of retry entry 0
      7'd125: word = mi_feature(8'hEF, RETRY_FEATURE, FPARAM_RETRY_FIRST, 1'b0);
      7'd126: word = mi_wait(TO_FEATURE);
      7'd127: word = mi_end();
      default: word = mi_end();
    endcase
    return word;
  endfunction

  function automatic pnf_entry_table_t default_entries();
    pnf_entry_table_t table_out;
    table_out = '0;
    table_out[EP_READ] = '{valid: 1'b1, target_scope: 1'b0, pc: PC_READ};
    table_out[EP_PROGRAM] = '{valid: 1'b1, target_scope: 1'b0, pc: PC_PROGRAM};
    table_out[EP_ERASE] = '{valid: 1'b1, target_scope: 1'b0, pc: PC_ERASE};
    table_out[EP_READ_ID] = '{valid: 1'b1, target_scope: 1'b1, pc: PC_READ_ID};
    table_out[EP_READ_STATUS] = '{valid: 1'b1, target_scope: 1'b0, pc: PC_READ_STATUS};
    table_out[EP_RESET] = '{valid: 1'b1, target_scope: 1'b1, pc: PC_RESET};
    table_out[EP_RESEL_DOUT] = '{valid: 1'b1, target_scope: 1'b0, pc: PC_RESEL_DOUT};
    table_out[EP_RESEL_DIN] = '{valid: 1'b1, target_scope: 1'b0, pc: PC_RESEL_DIN};
    table_out[EP_MP_FIRST] = '{valid: 1'b1, target_scope: 1'b0, pc: PC_READ_PAIR};
    table_out[EP_FEATURE] = '{valid: 1'b1, target_scope: 1'b1, pc: PC_FEATURE};
    table_out[EP_LUN_RESET] = '{valid: 1'b1, target_scope: 1'b1, pc: PC_LUN_RESET};
    table_out[EP_RETRY_READ] = '{valid: 1'b1, target_scope: 1'b1, pc: PC_RETRY_READ};
    table_out[EP_RETRY_RESTORE] = '{valid: 1'b1, target_scope: 1'b1, pc: PC_RETRY_RESTORE};
    return table_out;
  endfunction

  function automatic pnf_phase_t phase(input logic [VEC_W-1:0] vec, input logic [7:0] count);
    return '{vec: vec, count: count};
  endfunction

  // control vector bits: dq_oe, re_n, we_n, ale, cle, ce
  function automatic pnf_profile_t default_profile();
    pnf_profile_t profile;
    profile = '0;
    profile.cyc[CYC_CMD][0] = phase(6'b110011, 8'd4);
    profile.cyc[CYC_CMD][1] = phase(6'b111011, 8'd3);
    profile.cyc[CYC_ADDR][0] = phase(6'b110101, 8'd4);
    profile.cyc[CYC_ADDR][1] = phase(6'b111101, 8'd3);
    profile.cyc[CYC_DIN][0] = phase(6'b111001, 8'd1);
    profile.cyc[CYC_DOUT][0] = phase(6'b001001, 8'd1);
    profile.cyc[CYC_STAT][0] = phase(6'b001001, 8'd4);
    profile.cyc[CYC_STAT][1] = phase(6'b011001, 8'd3);
    profile.t_wb = 16'd32;
    profile.t_whr = 16'd20;
    profile.t_adl = 16'd24;
    profile.t_ccs = 16'd24;
    profile.t_rr = 16'd8;
    profile.poll_interval = 16'd32;
    profile.timeout[TO_READ] = 24'd100_000;
    profile.timeout[TO_PROGRAM] = 24'd400_000;
    profile.timeout[TO_ERASE] = 24'd4_000_000;
    profile.timeout[TO_RESET] = 24'd400_000;
    profile.timeout[TO_FEATURE] = 24'd10_000;
    profile.timeout[TO_SUSPEND] = 24'd100_000;
    profile.timeout[TO_RESUME] = 24'd100_000;
    profile.timeout[TO_STATUS] = 24'd10_000;
    profile.susp_bit = 3'd2;
    profile.page_bits = 4'd8;
    profile.block_bits = 5'd12;
    return profile;
  endfunction

endpackage
