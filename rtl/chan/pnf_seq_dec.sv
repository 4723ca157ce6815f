module pnf_seq_dec
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
  import pnf_seq_default_pkg::*;
(
  input  pnf_mi_op_e          dec_op_code,
  input  logic [23:0]         dec_arg,
  input  pnf_entry_e          dec_entry,
  input  logic                dec_pair,
  input  logic                dec_second,
  input  logic [ROW_W-1:0]    dec_row,
  input  logic [7:0]          dec_feat_addr,
  input  logic [31:0]         dec_feat_param,
  input  pnf_seq_ctx_dyn_t    dec_dyn_in,
  input  pnf_seq_seg_t        dec_seg_in,
  input  pnf_seq_rel_t        dec_rel_in,
  input  logic                dec_resel_in,
  input  logic [SEQ_PC_W-1:0] dec_ret_pc,
  input  logic                dec_din,
  input  logic                dec_lun,
  input  logic                dec_yield,
  input  logic [15:0]         dec_t_wb,
  input  logic [15:0]         dec_t_whr,
  input  logic [15:0]         dec_t_adl,
  input  logic [15:0]         dec_t_ccs,
  input  logic [TIMEOUT_W-1:0] dec_timeout,
  input  pnf_status_e         dec_op_status,
  input  pnf_seq_evt_e        dec_end_kind,
  input  logic [15:0]         dec_wait_interval,
  input  logic                dec_retry,
  output pnf_exec_state_e     dec_state,
  output pnf_seq_ctx_dyn_t    dec_dyn,
  output pnf_seq_seg_t        dec_seg,
  output pnf_seq_rel_t        dec_rel,
  output logic                dec_resel
);

  logic            resume;
  logic            result_read;
  logic            delay_zero;
  logic            operand;
  logic [7:0]      feat_addr;
  pnf_seq_seg_t    addr_seg;
  logic            addr_positions;
  logic            pair_branch;

  assign resume = (dec_entry == EP_RESUME);
  assign result_read = (dec_op_code == MI_DOUT) && (dec_arg[9:8] == DOUT_RESULT);
  assign delay_zero = (dec_arg[15:0] == '0);
  assign operand = (dec_arg[17:16] == FPARAM_OPERAND);
  assign feat_addr = operand ? dec_feat_addr : dec_arg[15:8];
  assign pair_branch = dec_pair && dec_arg[MI_PAIR_BRANCH];

  // address modes
  always_comb begin
    addr_seg = dec_seg_in;
    addr_seg.after_addr = X_NEXT;
    addr_positions = 1'b0;
    unique case (pnf_addr_mode_e'(dec_arg[9:8]))
      ADDR_FULL: begin
        addr_seg.addr = {dec_row, column_of(dec_dyn_in.pos)};
        addr_seg.addr_left = 3'd5;
        addr_positions = 1'b1;
      end
      ADDR_ROW: begin
        addr_seg.addr = 40'(dec_row);
        addr_seg.addr_left = 3'd3;
      end
      ADDR_LITERAL: begin
        addr_seg.addr = 40'(dec_arg[7:0]);
        addr_seg.addr_left = 3'd1;
      end
      default: begin
        addr_seg.addr = 40'(column_of(dec_dyn_in.pos));
        addr_seg.addr_left = 3'd2;
        addr_positions = 1'b1;
      end
    endcase
  end

  always_comb begin
    dec_state = X_RELEASE;
    dec_dyn = dec_dyn_in;
    dec_seg = dec_seg_in;
    dec_rel = dec_rel_in;
    dec_resel = dec_resel_in;

    case (dec_op_code)
      // the end of a reselect preamble returns to its transfer
      MI_END: begin
        dec_resel = 1'b0;
        dec_dyn.positioned = dec_dyn_in.positioned || dec_resel_in;
        dec_dyn.pc = dec_resel_in ? dec_ret_pc : dec_dyn_in.pc;
        dec_dyn.result = (!dec_resel_in && (dec_entry == EP_READ_STATUS))
                         ? 32'(dec_dyn_in.nand_status) : dec_dyn_in.result;
        dec_seg.gap = dec_resel_in ? (dec_din ? dec_t_adl : dec_t_ccs) : dec_t_wb;
        dec_seg.after_gap = dec_resel_in ? X_DATA : X_DRAIN;
        dec_rel.state = dec_resel_in ? dec_rel_in.state : CTX_DONE;
        dec_rel.kind = dec_resel_in ? dec_rel_in.kind : dec_end_kind;
        dec_rel.status = dec_resel_in ? dec_rel_in.status : dec_op_status;
        // the parked op must not see r/b# before the resumed array is busy
        dec_state = (dec_resel_in || resume) ? X_GAP : X_RELEASE;
      end

      // a pair sends the alternate byte and continues at the pair program counter
      MI_CMD: begin
        dec_seg.cmd = pair_branch ? dec_arg[15:8] : dec_arg[7:0];
        dec_seg.after_cmd = pair_branch ? X_FETCH : X_NEXT;
        dec_dyn.pc = pair_branch ? dec_arg[MI_PAIR_PC_LSB+:SEQ_PC_W] : dec_dyn_in.pc;
        dec_state = X_CMD;
      end

      MI_ADDR: begin
        dec_seg = addr_seg;
        dec_dyn.positioned = dec_dyn_in.positioned || addr_positions;
        dec_dyn.plane = addr_positions ? dec_second : dec_dyn_in.plane;
        dec_state = X_ADDR;
      end

      // waiting short segments go before the first chunk
      MI_DIN, MI_DOUT: begin
        dec_seg.gap = result_read ? dec_t_whr : dec_seg_in.gap;
        dec_seg.after_gap = result_read ? X_RESULT : dec_seg_in.after_gap;
        dec_dyn.long_req = dec_dyn_in.long_req || (!result_read && dec_yield);
        dec_rel.state = (!result_read && dec_yield) ? CTX_RUN : dec_rel_in.state;
        dec_state = result_read ? X_GAP : (dec_yield ? X_RELEASE : X_DATA_START);
      end

      // a read out of its array time waits for the page on the bus instead of cutting it
      MI_WAIT_READY: begin
        dec_dyn.long_req = (dec_entry == EP_READ) || (dec_entry == EP_RETRY_READ);
        dec_rel.state = CTX_WAIT_RDY;
        dec_rel.timeout_load = 1'b1;
        dec_rel.timeout = dec_timeout;
        dec_rel.interval = dec_wait_interval;
        dec_dyn.pc = dec_dyn_in.pc + 1'b1;
        dec_seg.gap = dec_t_wb;
        dec_seg.after_gap = X_DRAIN;
        dec_state = X_GAP;
      end

      MI_STATUS_POLL: begin
        dec_seg.cmd = dec_arg[0] ? NAND_LUN_STATUS : NAND_STATUS;
        dec_seg.addr = 40'(dec_row);
        dec_seg.addr_left = 3'd3;
        dec_seg.after_cmd = dec_arg[0] ? X_ADDR : X_GAP;
        dec_seg.after_addr = X_GAP;
        dec_seg.gap = dec_t_whr;
        dec_seg.after_gap = X_STAT;
        dec_state = X_CMD;
      end

      MI_FEATURE_WRITE: begin
        dec_seg.cmd = dec_arg[7:0];
        dec_seg.param = operand ? dec_feat_param : '0;
        dec_seg.addr = dec_arg[18] ? {24'd0, feat_addr, 7'd0, dec_lun} : 40'(feat_addr);
        dec_seg.addr_left = dec_arg[18] ? 3'd2 : 3'd1;
        dec_seg.after_cmd = X_ADDR;
        dec_seg.after_addr = X_GAP;
        dec_seg.gap = dec_t_adl;
        dec_seg.after_gap = X_PARAM;
        dec_state = dec_retry ? X_RETRY : X_CMD;
      end

      MI_DELAY: begin
        dec_rel.state = delay_zero ? dec_rel_in.state : CTX_DELAY;
        dec_rel.interval = delay_zero ? dec_rel_in.interval : dec_arg[15:0];
        dec_dyn.pc = delay_zero ? dec_dyn_in.pc : (dec_dyn_in.pc + 1'b1);
        dec_state = delay_zero ? X_NEXT : X_RELEASE;
      end

      default: begin
        dec_rel.state = CTX_DONE;
        dec_rel.kind = EVT_DONE;
        dec_rel.status = ST_INVALID;
      end
    endcase
  end

endmodule
