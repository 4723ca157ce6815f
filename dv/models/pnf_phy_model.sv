module pnf_phy_model
  import pnf_pkg::*;
  import pnf_nand_model_pkg::*;
#(
  parameter int unsigned NUM_CE = RING_NUM_CE,
  parameter int unsigned LATENCY = 4,
  parameter int unsigned CHANNEL = 0
) (
  input  logic clk,
  input  logic rst_n,

  input  logic [NUM_CE-1:0]  phy_ce_n,
  input  logic               phy_cle,
  input  logic               phy_ale,
  input  logic               phy_we_n,
  input  logic               phy_re_n,
  input  logic               phy_wp_n,
  input  logic               phy_dq_oe,
  input  logic [DQ_W-1:0]    phy_dq_out,
  input  logic               phy_dq_out_valid,
  output logic [DQ_W-1:0]    phy_dq_in,
  output logic               phy_dq_in_valid,
  output logic [NUM_CE-1:0]  phy_rb_n,
  input  logic [EPOCH_W-1:0] phy_epoch,
  input  pnf_cyc_type_e      phy_cyc_type,
  input  logic [1:0]         phy_phase,
  input  logic               phy_phase_start
);

  localparam logic [VEC_W-1:0] IDLE_VEC = VEC_W'((1 << VEC_CE) | (1 << VEC_WE_N) | (1 << VEC_RE_N));

  typedef struct {
    longint unsigned due;
    logic [DQ_W-1:0] data;
  } reply_t;

  pnf_nand_target target [NUM_CE];
  pnf_nand_times  times;
  pnf_profile_t   profiles [int unsigned];
  bit             missing_reported [int unsigned];

  longint unsigned now;
  int unsigned     errors;
  int unsigned     count_errors;
  int unsigned     vector_errors;
  int unsigned     epoch_errors;
  int unsigned     gap_errors;
  longint unsigned din_beats;
  longint unsigned dout_beats;
  longint unsigned data_clocks;
  bit              trace;

  // data-out per chip enable and epoch, and cycles whose phase counts were checked
  longint unsigned ce_dout_beats [NUM_CE][256];
  longint unsigned ce_dout_clocks [NUM_CE][256];
  longint unsigned checked_cycles [256];

  // cycle being tracked
  bit              cur_open;
  pnf_cyc_type_e   cur_type;
  int              cur_ce;
  bit [EPOCH_W-1:0] cur_epoch;
  bit [DQ_W-1:0]   cur_data;
  bit [DQ_W-1:0]   cur_din;
  bit              cur_din_seen;
  int unsigned     cur_phase;
  int unsigned     cur_clocks [NUM_PHASES];
  longint unsigned cur_first;
  pnf_cyc_timing_t cur_timing;
  bit              cur_timing_known;
  bit              cur_vector_bad;

  // per chip enable history
  bit              seg_open [NUM_CE];
  bit [EPOCH_W-1:0] seg_epoch [NUM_CE];
  longint unsigned adl_from [NUM_CE];
  bit              adl_armed [NUM_CE];
  longint unsigned whr_from [NUM_CE];
  bit              whr_armed [NUM_CE];
  longint unsigned ccs_from [NUM_CE];
  bit              ccs_armed [NUM_CE];
  bit              addr_phase_cmd [NUM_CE];
  bit [7:0]        last_cmd [NUM_CE];

  // ready/busy gaps per chip enable
  bit              rb_shown [NUM_CE];
  bit              busy_waiting [NUM_CE];
  bit              rr_armed [NUM_CE];
  longint unsigned rr_from [NUM_CE];
  bit              wb_armed [NUM_CE][2];
  bit              wb_dout [NUM_CE][2];
  longint unsigned wb_from [NUM_CE][2];
  int unsigned     wb_minimum [NUM_CE][2];
  bit              poll_open [NUM_CE];
  longint unsigned poll_first [NUM_CE];
  longint unsigned rr_checked;
  longint unsigned wb_checked;
  longint          rr_closest;
  longint          wb_closest;

  // clock of the t_wb gap at which R/B# drops, 0 for a seeded random pick per busy start
  int unsigned     rb_drop_clock;
  bit              rb_drop_quiet;
  longint unsigned rb_drops;
  longint unsigned rb_drops_first;
  longint unsigned rb_drops_last;

  reply_t replies [$];
  bit     wp_seen;

  initial begin
    times = new();
    for (int c = 0; c < NUM_CE; c++) begin
      target[c] = new($sformatf("ch%0d.ce%0d", CHANNEL, c), times);
    end
    profiles[0] = pnf_seq_default_pkg::default_profile();
    profiles[1] = pnf_seq_default_pkg::default_profile();
    now = 0;
    phy_dq_in = '0;
    phy_dq_in_valid = 1'b0;
    phy_rb_n = '1;
    rr_closest = longint'(1) << 40;
    wb_closest = longint'(1) << 40;
    for (int c = 0; c < NUM_CE; c++) begin
      rb_shown[c] = 1'b1;
    end
    wp_seen = 1'b1;
    void'($value$plusargs("RB_DROP_CLOCK=%d", rb_drop_clock));
  end

  // test interface
  function automatic void set_profile(input int unsigned epoch, input pnf_profile_t profile);
    profiles[epoch] = profile;
  endfunction

  function automatic void set_times(input pnf_nand_times shared_times);
    times = shared_times;
    for (int c = 0; c < NUM_CE; c++) begin
      target[c].times = shared_times;
      target[c].lun[0].times = shared_times;
      target[c].lun[1].times = shared_times;
    end
  endfunction

  function automatic void set_row_layout(input int unsigned page_bits, input int unsigned block_bits);
    for (int c = 0; c < NUM_CE; c++) begin
      target[c].page_bits = page_bits;
      target[c].block_bits = block_bits;
    end
  endfunction

  function automatic int unsigned total_errors();
    int unsigned sum;
    sum = errors;
    for (int c = 0; c < NUM_CE; c++) begin
      sum += target[c].errors;
    end
    return sum;
  endfunction

  function automatic void clear_counters();
    din_beats = 0;
    dout_beats = 0;
    data_clocks = 0;
  endfunction

  function automatic void error(input string what);
    errors++;
    $error("ch%0d phy at %0d: %s", CHANNEL, now, what);
  endfunction

  function automatic bit is_confirm(input bit [7:0] value);
    return value inside {8'h30, 8'h32, 8'h10, 8'h11, 8'hD0, 8'hD1, 8'hE0};
  endfunction

  function automatic int ce_of(input logic [NUM_CE-1:0] ce_n);
    for (int c = 0; c < NUM_CE; c++) begin
      if (!ce_n[c]) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic void open_cycle();
    cur_open = 1'b1;
    cur_type = phy_cyc_type;
    cur_ce = ce_of(phy_ce_n);
    cur_epoch = phy_epoch;
    cur_data = phy_dq_out;
    cur_din_seen = 1'b0;
    cur_phase = 0;
    cur_first = now;
    cur_vector_bad = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      cur_clocks[p] = 0;
    end
    cur_timing_known = 1'b0;
    if (cur_type != CYC_IDLE) begin
      if (profiles.exists(phy_epoch)) begin
        cur_timing = profiles[phy_epoch].cyc[cur_type];
        cur_timing_known = 1'b1;
      end else if (!missing_reported.exists(phy_epoch)) begin
        missing_reported[phy_epoch] = 1'b1;
        error($sformatf("no profile given for epoch %0d", phy_epoch));
      end
    end
  endfunction

  // one clock of the open cycle
  function automatic void track_clock();
    logic [VEC_W-1:0]  want;
    logic [NUM_CE-1:0] want_ce_n;
    if (phy_phase_start && phy_phase != 2'd0) begin
      if (int'(phy_phase) != cur_phase + 1) begin
        error($sformatf("%s cycle jumps from phase %0d to %0d", cur_type.name(), cur_phase, phy_phase));
      end
      cur_phase = phy_phase;
    end else if (!phy_phase_start && int'(phy_phase) != cur_phase) begin
      error("phase changed without phase_start");
    end
    cur_clocks[cur_phase]++;
    if (phy_cyc_type != cur_type || phy_epoch != cur_epoch) begin
      error("cycle type or epoch changed inside a cycle");
    end
    if (phy_dq_out_valid && !(cur_type == CYC_DIN && phy_phase_start && phy_phase == 2'd0)) begin
      error("dq_out_valid outside the first clock of a data-in cycle");
    end
    if (cur_type == CYC_DIN && phy_dq_out_valid) begin
      cur_din = phy_dq_out;
      cur_din_seen = 1'b1;
    end
    if ((cur_type == CYC_CMD || cur_type == CYC_ADDR) && phy_dq_out[7:0] != cur_data[7:0]) begin
      error("command or address byte changed inside its cycle");
    end
    if (cur_type == CYC_DIN || cur_type == CYC_DOUT) begin
      data_clocks++;
    end

    // control vector
    if (cur_type == CYC_IDLE) begin
      want = IDLE_VEC;
    end else if (cur_timing_known) begin
      want = cur_timing[cur_phase].vec;
    end else begin
      return;
    end
    want_ce_n = '1;
    if (want[VEC_CE] && cur_ce >= 0) begin
      want_ce_n[cur_ce] = 1'b0;
    end
    if (!cur_vector_bad && (phy_ce_n != want_ce_n || phy_cle != want[VEC_CLE]
        || phy_ale != want[VEC_ALE] || phy_we_n != want[VEC_WE_N]
        || phy_re_n != want[VEC_RE_N] || phy_dq_oe != want[VEC_DQ_OE])) begin
      cur_vector_bad = 1'b1;
      vector_errors++;
      error($sformatf("%s phase %0d pins ce_n %b dq_oe %b re_n %b we_n %b ale %b cle %b, profile vector %b",
          cur_type.name(), cur_phase, phy_ce_n, phy_dq_oe, phy_re_n, phy_we_n, phy_ale, phy_cle, want));
    end
  endfunction

  function automatic void check_counts();
    bit ended;
    ended = 1'b0;
    checked_cycles[cur_epoch]++;
    for (int p = 0; p < NUM_PHASES; p++) begin
      int unsigned want;
      want = cur_timing[p].count;
      if (p == 0 && want == 0) begin
        want = 1;
      end else if (want == 0) begin
        ended = 1'b1;
      end
      if (ended) begin
        want = 0;
      end
      if (cur_clocks[p] != want) begin
        count_errors++;
        error($sformatf("%s cycle epoch %0d phase %0d ran %0d clocks, profile gives %0d",
            cur_type.name(), cur_epoch, p, cur_clocks[p], want));
        return;
      end
    end
  endfunction

  function automatic void check_gap(input bit armed, input longint unsigned from,
                                    input int unsigned minimum, input string what);
    longint unsigned gap;
    if (!armed) begin
      return;
    end
    gap = cur_first - from - 1;
    if (gap < minimum) begin
      gap_errors++;
      error($sformatf("%s on ce %0d is %0d clocks, profile gives %0d", what, cur_ce, gap, minimum));
    end
  endfunction

  // first status poll or data-out that a busy start of the lun waits for
  function automatic void check_wb(input int c, input int unsigned l, input longint unsigned first,
                                   input string what);
    longint unsigned gap;
    if (!wb_armed[c][l]) begin
      return;
    end
    wb_armed[c][l] = 1'b0;
    wb_dout[c][l] = 1'b0;
    wb_checked++;
    gap = first - wb_from[c][l] - 1;
    if (longint'(gap) - longint'(wb_minimum[c][l]) < wb_closest) begin
      wb_closest = longint'(gap) - longint'(wb_minimum[c][l]);
    end
    if (gap < wb_minimum[c][l]) begin
      gap_errors++;
      error($sformatf("%s of lun %0d on ce %0d starts %0d clocks after its busy start, profile t_wb gives %0d",
          what, l, c, gap, wb_minimum[c][l]));
    end
  endfunction

  // the open cycle has run every phase count of its profile
  function automatic bit cycle_complete();
    int unsigned final_phase;
    int unsigned want;
    if (!cur_timing_known) begin
      return 1'b0;
    end
    final_phase = 0;
    for (int p = 1; p < NUM_PHASES; p++) begin
      if (cur_timing[p].count == 0) begin
        break;
      end
      final_phase = p;
    end
    want = cur_timing[final_phase].count;
    if (want == 0) begin
      want = 1;
    end
    return cur_phase == final_phase && cur_clocks[final_phase] == want;
  endfunction

  // new busy time of a lun that was ready
  function automatic void pick_rb_drop(input int c, input int unsigned l, input longint unsigned last,
                                       input int unsigned t_wb);
    int unsigned span;
    int unsigned drop;
    span = (t_wb == 0) ? 1 : t_wb;
    drop = (rb_drop_clock != 0) ? rb_drop_clock : $urandom_range(span, 1);
    if (drop > span) begin
      drop = span;
    end
    target[c].lun[l].rb_low_from = last + drop - 1;
    rb_drops++;
    if (drop == 1) begin
      rb_drops_first++;
    end
    if (drop == span) begin
      rb_drops_last++;
    end
    if (!rb_drop_quiet) begin
      $display("ch%0d phy at %0d: ce %0d lun %0d busy, r/b# low from clock %0d of the %0d-clock t_wb gap",
          CHANNEL, last, c, l, drop, span);
    end
  endfunction

  // the cycle ended in clock last
  function automatic void close_cycle(input longint unsigned last);
    bit [7:0]        value;
    pnf_profile_t    profile;
    longint unsigned busy_until [2];
    bit              stuck [2];
    bit              was_busy [2];
    bit              started;
    cur_open = 1'b0;
    if (cur_type == CYC_IDLE) begin
      return;
    end
    if (cur_timing_known) begin
      check_counts();
    end
    if (cur_ce < 0) begin
      error($sformatf("%s cycle with no chip enable", cur_type.name()));
      return;
    end
    profile = profiles.exists(cur_epoch) ? profiles[cur_epoch] : pnf_seq_default_pkg::default_profile();
    value = cur_data[7:0];
    for (int l = 0; l < 2; l++) begin
      busy_until[l] = target[cur_ce].lun[l].busy_until;
      stuck[l] = target[cur_ce].lun[l].stuck;
      was_busy[l] = target[cur_ce].lun[l].busy(last);
    end
    if (cur_type != CYC_DOUT) begin
      rr_armed[cur_ce] = 1'b0;
    end

    // epoch of the command sequence on this chip enable
    if ((cur_type == CYC_CMD && !is_confirm(value)) || !seg_open[cur_ce]) begin
      seg_open[cur_ce] = 1'b1;
      seg_epoch[cur_ce] = cur_epoch;
    end else if (seg_epoch[cur_ce] != cur_epoch) begin
      epoch_errors++;
      error($sformatf("%s cycle on ce %0d carries epoch %0d inside a sequence of epoch %0d",
          cur_type.name(), cur_ce, cur_epoch, seg_epoch[cur_ce]));
    end

    unique case (cur_type)
      CYC_CMD: begin
        whr_armed[cur_ce] = 1'b0;
        adl_armed[cur_ce] = 1'b0;
        ccs_armed[cur_ce] = (value == 8'hE0);
        ccs_from[cur_ce] = last;
        if (value == 8'h70) begin
          whr_armed[cur_ce] = 1'b1;
          whr_from[cur_ce] = last;
        end
        addr_phase_cmd[cur_ce] = value inside {8'h78, 8'h80, 8'h85, 8'h90, 8'hEF, 8'hD5};
        last_cmd[cur_ce] = value;
        poll_open[cur_ce] = (value == 8'h78);
        poll_first[cur_ce] = cur_first;
        for (int l = 0; l < 2; l++) begin
          if (value == 8'h70) begin
            check_wb(cur_ce, l, cur_first, "70h");
          end
          wb_dout[cur_ce][l] = 1'b0;
        end
        if (trace) begin
          $display("ch%0d %0d ce%0d cmd %02h epoch %0d", CHANNEL, last, cur_ce, value, cur_epoch);
        end
        target[cur_ce].command(value, cur_epoch, last);
      end
      CYC_ADDR: begin
        if (addr_phase_cmd[cur_ce]) begin
          whr_armed[cur_ce] = last_cmd[cur_ce] inside {8'h78, 8'h90};
          whr_from[cur_ce] = last;
          adl_armed[cur_ce] = last_cmd[cur_ce] inside {8'h80, 8'h85, 8'hEF, 8'hD5};
          adl_from[cur_ce] = last;
        end
        target[cur_ce].address(value, cur_epoch, last);
        if (poll_open[cur_ce] && target[cur_ce].addr_done && target[cur_ce].cmd == 8'h78) begin
          poll_open[cur_ce] = 1'b0;
          check_wb(cur_ce, target[cur_ce].selected, poll_first[cur_ce], "78h");
        end
      end
      CYC_DIN: begin
        check_gap(adl_armed[cur_ce], adl_from[cur_ce], profile.t_adl, "address to data-in gap");
        adl_armed[cur_ce] = 1'b0;
        din_beats++;
        if (!cur_din_seen) begin
          error("data-in cycle without dq_out_valid");
        end
        target[cur_ce].data_in(cur_din, cur_epoch, last);
      end
      CYC_DOUT, CYC_STAT: begin
        reply_t reply;
        check_gap(whr_armed[cur_ce], whr_from[cur_ce], profile.t_whr, "command to status or id read gap");
        check_gap(ccs_armed[cur_ce], ccs_from[cur_ce], profile.t_ccs, "change column to data-out gap");
        whr_armed[cur_ce] = 1'b0;
        ccs_armed[cur_ce] = 1'b0;
        if (cur_type == CYC_DOUT) begin
          for (int l = 0; l < 2; l++) begin
            if (wb_dout[cur_ce][l]) begin
              check_wb(cur_ce, l, cur_first, "data-out");
            end
          end
          if (rr_armed[cur_ce] && cur_first > rr_from[cur_ce]) begin
            rr_checked++;
            if (longint'(cur_first - rr_from[cur_ce] - 1) - longint'(profile.t_rr) < rr_closest) begin
              rr_closest = longint'(cur_first - rr_from[cur_ce] - 1) - longint'(profile.t_rr);
            end
            check_gap(1'b1, rr_from[cur_ce], profile.t_rr, "ready to data-out gap");
          end
          rr_armed[cur_ce] = 1'b0;
        end
        reply.due = last + LATENCY;
        if (cur_type == CYC_DOUT) begin
          dout_beats++;
          ce_dout_beats[cur_ce][cur_epoch]++;
          for (int p = 0; p < NUM_PHASES; p++) begin
            ce_dout_clocks[cur_ce][cur_epoch] += cur_clocks[p];
          end
          reply.data = target[cur_ce].data_out(cur_epoch, last);
        end else begin
          reply.data = target[cur_ce].status_out(last);
        end
        replies.push_back(reply);
      end
      default: begin
      end
    endcase

    // busy started by this cycle
    started = 1'b0;
    for (int l = 0; l < 2; l++) begin
      if (target[cur_ce].lun[l].busy_until != busy_until[l] || (target[cur_ce].lun[l].stuck && !stuck[l])) begin
        started = 1'b1;
        wb_armed[cur_ce][l] = 1'b1;
        wb_dout[cur_ce][l] = 1'b1;
        wb_from[cur_ce][l] = last;
        wb_minimum[cur_ce][l] = profile.t_wb;
        if (!was_busy[l]) begin
          pick_rb_drop(cur_ce, l, last, profile.t_wb);
        end
      end
    end
    busy_waiting[cur_ce] = started;
  endfunction

  always @(posedge clk) begin
    bit starting;
    bit unqueued;
    now++;
    starting = phy_phase_start && phy_phase == 2'd0;
    unqueued = phy_cyc_type == CYC_IDLE && !phy_phase_start && phy_ce_n == '1;

    if (!rst_n) begin
      cur_open = 1'b0;
      replies.delete();
      for (int c = 0; c < NUM_CE; c++) begin
        busy_waiting[c] = 1'b0;
        rr_armed[c] = 1'b0;
        poll_open[c] = 1'b0;
        wb_armed[c] = '{1'b0, 1'b0};
        wb_dout[c] = '{1'b0, 1'b0};
      end
    end else begin
      if (cur_open && (starting || unqueued)) begin
        close_cycle(now - 1);
      end
      if (starting) begin
        open_cycle();
      end
      // A cycle that has run its profile counts is closed in its own last clock, so that a busy
      // time it starts can show on R/B# from the first clock of the t_wb gap.
      if (cur_open) begin
        track_clock();
        if (cycle_complete()) begin
          close_cycle(now);
        end
      end else if (!unqueued) begin
        error("pins active outside a cycle");
      end
    end

    // write protect and ready/busy
    if (phy_wp_n !== wp_seen) begin
      wp_seen = phy_wp_n;
      for (int c = 0; c < NUM_CE; c++) begin
        target[c].wp_n = phy_wp_n;
      end
    end
    for (int c = 0; c < NUM_CE; c++) begin
      bit ready;
      ready = target[c].rb_n(now);
      if (ready && !rb_shown[c] && busy_waiting[c] && rst_n) begin
        rr_armed[c] = 1'b1;
        rr_from[c] = now;
      end
      rb_shown[c] = ready;
      phy_rb_n[c] <= ready;
    end

    // returning words
    if (replies.size() > 0 && replies[0].due == now + 1) begin
      phy_dq_in_valid <= 1'b1;
      phy_dq_in <= replies[0].data;
      void'(replies.pop_front());
    end else begin
      phy_dq_in_valid <= 1'b0;
    end
  end

  initial begin
    if (LATENCY < 2) begin
      $fatal(1, "pnf_phy_model needs LATENCY of at least 2");
    end
  end

endmodule
