module pnf_sched_retire
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH,
  localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
  input  logic clk,
  input  logic rst_n,

  // event stage register
  input  logic                ev_seq_q,
  input  logic                ev_final_q,
  input  logic                ev_staged_q,
  input  logic [CH_IDX_W-1:0] ev_ch_q,
  input  pnf_seq_evt_e        ev_kind,
  input  pnf_entry_e          ev_entry,
  input  logic [TAG_W-1:0]    ev_tag,
  input  logic [TAG_W-1:0]    ev_final_tag_q,
  input  logic                ev_staged_error_q,
  input  logic                ev_staged_buf_q,
  input  logic                staged_entering,

  // reads ended by their LUN
  input  logic [NUM_LUNS-1:0] lun_finalize,
  input  logic [NUM_LUNS-1:0] lun_pair_finalize,

  // staged programs of the channels
  input  pnf_sched_staged_t [NUM_CH-1:0] staged_q,
  input  logic              [NUM_CH-1:0] staged_drop,
  output logic                           ev_staged_retire,
  output logic                           staged_drop_load,
  output logic              [CH_IDX_W-1:0] staged_drop_ch,

  // table view
  input  logic              [NUM_TAGS-1:0] sweep_candidates,
  input  logic              [NUM_TAGS-1:0] entry_valid,
  input  logic              [NUM_TAGS-1:0] entry_head,
  input  logic              [NUM_TAGS-1:0] entry_marked,
  input  pnf_sched_phase_e  [NUM_TAGS-1:0] entry_phase,
  input  logic [NUM_TAGS-1:0][GLUN_W-1:0]  entry_lun,

  // pick of a failed LUN
  input  logic             commit_fail,
  input  logic [TAG_W-1:0] p3_tag_q,
  output logic             secondary_free,

  // retire register
  output logic             retire_valid,
  output logic [TAG_W-1:0] retire_tag,
  output logic             retire_cmpl_q,

  // completion register
  input  logic      cmpl_sched_ready,
  output logic      cmpl_valid_q,
  output pnf_done_t cmpl_q
);

  // event decode: a read ends with rrm's final, or earlier when the sequencer stops it
  logic             ev_retire;
  logic [TAG_W-1:0] ev_retire_tag;
  logic             ev_cmpl;
  pnf_status_e      ev_cmpl_status;
  logic [TAG_W-1:0] ev_staged_tag;

  // a notice from the other buffer of a staged pair belongs to its second half
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_sched_staged_t ev_staged_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ev_staged_rec = staged_q[ev_ch_q];
  assign ev_staged_tag = (ev_staged_rec.pair_valid && (ev_staged_buf_q != ev_staged_rec.buf_id))
                       ? ev_staged_rec.pair_tag : ev_staged_rec.tag;
  assign ev_staged_retire = ev_staged_q && (ev_staged_error_q || entry_marked[ev_staged_tag]);

  always_comb begin
    ev_retire = 1'b0;
    ev_retire_tag = ev_final_q ? ev_final_tag_q : ev_tag;
    ev_cmpl = 1'b0;
    ev_cmpl_status = ST_ABORTED;
    if (ev_seq_q && (ev_entry inside {EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS, EP_FEATURE, EP_RESET})
        && (ev_kind inside {EVT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT})) begin
      ev_retire = 1'b1;
    end
    if ((|lun_finalize) || (|lun_pair_finalize)) begin
      ev_retire = 1'b1;
    end
    if (ev_staged_q) begin
      ev_retire_tag = ev_staged_tag;
      if (ev_staged_retire) begin
        ev_retire = 1'b1;
        ev_cmpl = 1'b1;
        ev_cmpl_status = ev_staged_error_q ? ST_HOST_ERROR : ST_ABORTED;
      end
    end
  end

  // secondary retires: staged drops, sweep, failed LUNs
  logic             sweep_found;
  logic [TAG_W-1:0] sweep_index;
  logic             sweep_go;
  logic             staged_drop_go;

  always_comb begin
    sweep_found = |sweep_candidates;
    sweep_index = first_set(pnf_pkg::NUM_TAGS'(sweep_candidates));
    staged_drop_go = 1'b0;
    staged_drop_ch = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (staged_drop[c]) begin
        staged_drop_go = 1'b1;
        staged_drop_ch = CH_IDX_W'(c);
      end
    end
  end

  // Secondary retires wait for a clock with the event stage empty, so that they need nothing from the
  // LUNs' event decode, and keep the completion register free for a staged notice entering the stage.
  // They also skip a clock with a retire in the retire register, whose entry still looks swept.
  assign secondary_free = !ev_seq_q && !ev_final_q && !ev_staged_q && !cmpl_valid_q && !staged_entering
                        && !retire_valid;
  assign sweep_go = secondary_free && !staged_drop_go && sweep_found && entry_valid[sweep_index]
                  && entry_head[sweep_index] && entry_marked[sweep_index]
                  && (entry_phase[sweep_index] == PH_QUEUED);

  logic              retire_next_valid;
  logic [TAG_W-1:0]  retire_next_tag;
  logic              retire_next_cmpl;
  pnf_status_e       retire_next_status;
  pnf_status_e       retire_status_q;
  logic              drop_load;

  assign drop_load = secondary_free && staged_drop_go;
  assign staged_drop_load = drop_load && !ev_retire;

  always_comb begin
    retire_next_valid = 1'b0;
    retire_next_tag = '0;
    retire_next_cmpl = 1'b0;
    retire_next_status = ST_ABORTED;
    if (ev_retire) begin
      retire_next_valid = 1'b1;
      retire_next_tag = ev_retire_tag;
      retire_next_cmpl = ev_cmpl;
      retire_next_status = ev_cmpl_status;
    end else if (drop_load) begin
      retire_next_valid = 1'b1;
      retire_next_tag = staged_q[staged_drop_ch].tag;
      retire_next_cmpl = 1'b1;
      retire_next_status = entry_marked[staged_q[staged_drop_ch].tag] ? ST_ABORTED : ST_LUN_FAILED;
    end else if (sweep_go) begin
      retire_next_valid = 1'b1;
      retire_next_tag = sweep_index;
      retire_next_cmpl = 1'b1;
    end else if (commit_fail && !staged_drop_go) begin
      retire_next_valid = 1'b1;
      retire_next_tag = p3_tag_q;
      retire_next_cmpl = 1'b1;
      retire_next_status = ST_LUN_FAILED;
    end
  end

  // retire register: the table, bank count and completion updates follow the decision by a clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
      retire_cmpl_q <= 1'b0;
    end else begin
      retire_valid <= retire_next_valid;
      retire_cmpl_q <= retire_next_valid && retire_next_cmpl;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_next_valid) begin
      retire_tag <= retire_next_tag;
      retire_status_q <= retire_next_status;
    end
  end

  logic      cmpl_load;
  pnf_done_t cmpl_next;

  assign cmpl_load = retire_cmpl_q;

  always_comb begin
    cmpl_next = '0;
    cmpl_next.tag = retire_tag;
    cmpl_next.status = retire_status_q;
    cmpl_next.lun_valid = 1'b1;
    cmpl_next.glun = entry_lun[retire_tag];
  end

  // completion register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmpl_valid_q <= 1'b0;
    end else if (cmpl_load) begin
      cmpl_valid_q <= 1'b1;
    end else if (cmpl_sched_ready) begin
      cmpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmpl_load) begin
      cmpl_q <= cmpl_next;
    end
  end

endmodule
