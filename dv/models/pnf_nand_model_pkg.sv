package pnf_nand_model_pkg;

  import pnf_pkg::*;

  localparam int unsigned PAGE_BEATS = PAGE_ARRAY_BYTES / (DQ_W / 8);
  localparam int unsigned SLOT_BEATS = SLOT_BYTES / (DQ_W / 8);
  localparam int unsigned ERROR_STRIDE = 1009;
  localparam bit [31:0] ONFI_SIGNATURE = 32'h4F4E_4649;

  typedef bit [DQ_W-1:0] page_t[];

  typedef enum int {
    KIND_IDLE,
    KIND_READ,
    KIND_PROGRAM,
    KIND_ERASE,
    KIND_RESET,
    KIND_FEATURE,
    KIND_SUSPEND,
    KIND_RESUME,
    KIND_PLANE,
    KIND_PROTECTED
  } busy_kind_e;

  localparam int unsigned NUM_KINDS = 10;

  typedef enum int {
    OUT_NONE,
    OUT_DATA,
    OUT_STATUS,
    OUT_ID
  } out_mode_e;

  // one array, feature or reset command as the target took it
  typedef struct {
    longint unsigned  at;
    bit [7:0]         cmd;
    int               lun;
    bit [7:0]         feature_addr;
    bit [31:0]        value;
    bit [EPOCH_W-1:0] epoch;
  } pnf_nand_event_t;

  // busy times in clocks
  class pnf_nand_times;
    longint unsigned t_r = 4000;
    longint unsigned t_prog = 20_000;
    longint unsigned t_bers = 100_000;
    longint unsigned t_rst = 1000;
    longint unsigned t_feat = 200;
    longint unsigned t_susp = 1000;
    longint unsigned t_resume = 50;
    longint unsigned t_plane = 100;
    longint unsigned t_protected = 20;
  endclass

  // raw bit errors of one page, per slot
  class pnf_nand_error_spec;
    int unsigned base [SLOTS_PER_PAGE];
    int unsigned floor_errors = 0;
    int unsigned step = 1000;
    bit [7:0]    right_offset = 8'd0;
    int unsigned span_bytes = SLOT_DATA_BYTES + SLOT_META_BYTES;

    // slots that flip exactly the listed bits (slot byte * 8 + bit) at every offset
    bit [SLOTS_PER_PAGE-1:0] exact;
    int unsigned exact_bits [SLOTS_PER_PAGE][$];

    // exactly random_count bits at fresh places in every slot of every read, over random_span_bytes
    int unsigned random_count = 0;
    int unsigned random_span_bytes = SLOT_BYTES;
    bit [31:0]   random_state = 32'h1;

    // soft bits by codeword bit number (slot byte * 8 + 7 - bit), each with the read offset at which
    // it changes: an error reads wrong below it, a marginal bit reads wrong from it on
    int unsigned soft_position [SLOTS_PER_PAGE][$];
    int          soft_distance [SLOTS_PER_PAGE][$];
    bit          soft_marginal [SLOTS_PER_PAGE][$];

    function new(input int unsigned errors = 0);
      foreach (base[k]) begin
        base[k] = errors;
      end
    endfunction

    function void add_soft(input int unsigned slot, input int unsigned position, input int distance,
                           input bit marginal);
      if (slot >= SLOTS_PER_PAGE || position >= SLOT_BYTES * 8) begin
        $fatal(1, "soft bit %0d of slot %0d lies outside the page", position, slot);
      end
      foreach (soft_position[slot][i]) begin
        if (soft_position[slot][i] == position) begin
          soft_distance[slot][i] = distance;
          soft_marginal[slot][i] = marginal;
          return;
        end
      end
      soft_position[slot].push_back(position);
      soft_distance[slot].push_back(distance);
      soft_marginal[slot].push_back(marginal);
    endfunction

    function void add_soft_error(input int unsigned slot, input int unsigned position, input int distance);
      add_soft(slot, position, distance, 1'b0);
    endfunction

    function void add_soft_marginal(input int unsigned slot, input int unsigned position, input int distance);
      add_soft(slot, position, distance, 1'b1);
    endfunction

    // distinct bits of the slot not yet soft, each with a distance drawn from min to max
    function void add_soft_random(input int unsigned slot, input int unsigned errors, input int unsigned marginals,
                                  input int min_distance, input int max_distance, input bit [31:0] seed);
      bit [31:0]   state;
      bit          taken [int unsigned];
      int unsigned added;
      state = (seed == 0) ? 32'h1 : seed;
      foreach (soft_position[slot][i]) taken[soft_position[slot][i]] = 1'b1;
      added = 0;
      while (added < errors + marginals && taken.num() < SLOT_BYTES * 8) begin
        int unsigned position;
        int          distance;
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        position = state % (SLOT_BYTES * 8);
        if (taken.exists(position)) continue;
        taken[position] = 1'b1;
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        distance = min_distance + int'(state % (max_distance - min_distance + 1));
        add_soft(slot, position, distance, added >= errors);
        added++;
      end
    endfunction

    function bit soft_wrong(input int unsigned slot, input int unsigned index, input bit [7:0] offset);
      bit below;
      below = int'($signed(offset)) < soft_distance[slot][index];
      return soft_marginal[slot][index] ? !below : below;
    endfunction

    // codeword bit numbers of the slot that soft bits turn wrong at a read offset
    function void soft_flips(input int unsigned slot, input bit [7:0] offset, ref int unsigned positions[$]);
      positions.delete();
      foreach (soft_position[slot][i]) begin
        if (soft_wrong(slot, i, offset)) positions.push_back(soft_position[slot][i]);
      end
    endfunction

    function int unsigned errors_at(input int unsigned slot, input bit [7:0] offset);
      int distance;
      longint unsigned count;
      distance = int'($signed(offset)) - int'($signed(right_offset));
      if (distance < 0) begin
        distance = -distance;
      end
      if (base[slot] <= floor_errors) begin
        return base[slot];
      end
      count = longint'(floor_errors) + longint'(step) * longint'(distance);
      return (count > base[slot]) ? base[slot] : int'(count);
    endfunction
  endclass

  class pnf_nand_lun;
    int unsigned index;
    pnf_nand_times times;

    // array, keyed by block then page
    page_t blocks [int unsigned][int unsigned];

    // page register per plane
    page_t       page_reg [2];
    int unsigned column_beat;
    int unsigned plane;

    bit [31:0] features [bit [7:0]];

    // busy state
    longint unsigned busy_until;
    bit              stuck;
    busy_kind_e      kind;
    bit              fail_bit;
    bit              fail_plane [2];
    bit              suspended;
    longint unsigned suspend_remaining;
    busy_kind_e      suspended_kind;
    longint unsigned suspend_ready_at;

    // R/B# shows a busy time from this clock on, which the phy model picks inside the t_wb gap
    longint unsigned rb_low_from;

    // array change applied when the busy time ends
    bit              effect_pending;
    busy_kind_e      effect_kind;
    int unsigned     effect_rows [$];
    page_t           effect_pages [$];
    bit              effect_fail;
    bit              effect_row_fail [$];
    bit              effect_fail_plane [2];

    // queued planes of a multi-plane operation
    int unsigned plane_rows [$];
    page_t       plane_pages [$];

    // injections
    bit                 hang_next [NUM_KINDS];
    bit                 program_fail_rows [int unsigned];
    bit                 erase_fail_blocks [int unsigned];
    pnf_nand_error_spec error_specs [int unsigned];
    pnf_nand_error_spec default_errors;

    // epochs of the op on this lun
    bit [EPOCH_W-1:0] op_epoch;
    bit               op_epoch_known;
    bit [EPOCH_W-1:0] parked_epoch;

    longint unsigned read_started_at;
    int unsigned     read_started_row;
    int unsigned     suspend_commands;
    int unsigned     resume_commands;
    longint unsigned ops_done [NUM_KINDS];

    function new(input int unsigned lun_index, input pnf_nand_times lun_times);
      index = lun_index;
      times = lun_times;
      for (int p = 0; p < 2; p++) begin
        page_reg[p] = erased_page();
      end
      kind = KIND_IDLE;
      features[8'h89] = 32'd0;
    endfunction

    static function page_t erased_page();
      page_t data;
      data = new[PAGE_BEATS];
      foreach (data[i]) begin
        data[i] = '1;
      end
      return data;
    endfunction

    function bit busy(input longint unsigned now);
      return stuck || (now < busy_until);
    endfunction

    function bit rb_busy(input longint unsigned now);
      return busy(now) && (now >= rb_low_from);
    endfunction

    function void update(input longint unsigned now);
      if (busy(now)) begin
        return;
      end
      if (kind == KIND_SUSPEND) begin
        suspend_ready_at = busy_until;
      end
      if (kind != KIND_IDLE) begin
        ops_done[kind]++;
      end
      kind = KIND_IDLE;
      if (effect_pending && !suspended) begin
        fail_bit = effect_fail;
        apply_effect();
      end
    endfunction

    // a failed plane keeps its old contents, the other plane of a pair is written
    function void apply_effect();
      effect_pending = 1'b0;
      fail_plane = effect_fail_plane;
      foreach (effect_rows[i]) begin
        if (effect_row_fail[i]) begin
          continue;
        end
        if (effect_kind == KIND_PROGRAM) begin
          blocks[effect_rows[i] >> 16][effect_rows[i] & 16'hFFFF] = effect_pages[i];
        end else begin
          blocks.delete(effect_rows[i]);
        end
      end
      effect_rows.delete();
      effect_pages.delete();
      effect_row_fail.delete();
    endfunction

    // A single-plane op reports its result on both planes. FAIL stays clear until
    // the op ends, so a suspension of a failing op does not show it early.
    function void set_fail(input bit plane_fail [$], input int unsigned planes [$]);
      effect_fail = 1'b0;
      effect_fail_plane = '{1'b0, 1'b0};
      foreach (plane_fail[i]) begin
        effect_fail |= plane_fail[i];
        if (planes.size() == 1) begin
          effect_fail_plane = '{plane_fail[i], plane_fail[i]};
        end else begin
          effect_fail_plane[planes[i]] = plane_fail[i];
        end
      end
      fail_bit = 1'b0;
      fail_plane = '{1'b0, 1'b0};
    endfunction

    function void start(input busy_kind_e new_kind, input longint unsigned now,
                        input longint unsigned duration);
      kind = new_kind;
      busy_until = now + duration;
      if (hang_next[new_kind]) begin
        hang_next[new_kind] = 1'b0;
        stuck = 1'b1;
      end
    endfunction

    function void reset_lun(input longint unsigned now);
      stuck = 1'b0;
      suspended = 1'b0;
      effect_pending = 1'b0;
      effect_rows.delete();
      effect_pages.delete();
      effect_row_fail.delete();
      plane_rows.delete();
      plane_pages.delete();
      fail_bit = 1'b0;
      fail_plane = '{1'b0, 1'b0};
      start(KIND_RESET, now, times.t_rst);
    endfunction

    function page_t read_array(input int unsigned block, input int unsigned page);
      if (blocks.exists(block) && blocks[block].exists(page)) begin
        return blocks[block][page];
      end
      return erased_page();
    endfunction
  endclass

  class pnf_nand_target;
    string         name;
    pnf_nand_times times;
    pnf_nand_lun   lun [2];

    // row layout
    int unsigned page_bits = 8;
    int unsigned block_bits = 12;
    int unsigned column_unit_bytes = 1;

    bit [7:0] id_bytes [8] = '{8'hEC, 8'hD7, 8'h55, 8'hB6, 8'h78, 8'h00, 8'h00, 8'h00};
    bit [7:0] suspend_cmd = 8'h61;
    bit [7:0] resume_cmd = 8'hD2;
    int unsigned suspend_bit = 2;
    bit          wp_n = 1'b1;

    // command parser
    bit [7:0]    cmd;
    bit          cmd_open;
    bit [7:0]    addr_bytes [5];
    int unsigned addr_count;
    int unsigned addr_needed;
    bit          addr_done;
    bit          din_open;
    bit          feature_open;
    bit [7:0]    feature_addr;
    int unsigned feature_lun;
    bit          feature_target;
    int unsigned selected;
    int unsigned status_plane;
    bit          status_plane_valid;
    out_mode_e   out_mode;
    int unsigned id_pointer;
    bit [7:0]    id_addr;
    longint unsigned cmd_at;

    int unsigned cmd_count [256];
    bit              log_events;
    pnf_nand_event_t events [$];
    int unsigned errors;
    int unsigned busy_errors;
    int unsigned epoch_errors;
    bit          trace;

    function new(input string target_name, input pnf_nand_times target_times = null);
      name = target_name;
      times = target_times;
      if (times == null) begin
        times = new();
      end
      for (int l = 0; l < 2; l++) begin
        lun[l] = new(l, times);
      end
      out_mode = OUT_NONE;
    endfunction

    function void log_event(input bit [7:0] value, input int l, input bit [7:0] feature,
                            input bit [31:0] parameter_value, input bit [EPOCH_W-1:0] epoch,
                            input longint unsigned now);
      pnf_nand_event_t record;
      if (!log_events) begin
        return;
      end
      record.at = now;
      record.cmd = value;
      record.lun = l;
      record.feature_addr = feature;
      record.value = parameter_value;
      record.epoch = epoch;
      events.push_back(record);
    endfunction

    function void error(input string what);
      errors++;
      $error("%s: %s", name, what);
    endfunction

    // row fields
    function int unsigned lun_of(input int unsigned row);
      return (row >> (page_bits + block_bits)) & 1;
    endfunction

    function int unsigned block_of(input int unsigned row);
      return (row >> page_bits) & ((1 << block_bits) - 1);
    endfunction

    function int unsigned page_of(input int unsigned row);
      return row & ((1 << page_bits) - 1);
    endfunction

    function int unsigned key_of(input int unsigned row);
      return (block_of(row) << 16) | page_of(row);
    endfunction

    function int unsigned row_bytes(input int unsigned first);
      return {addr_bytes[first+2], addr_bytes[first+1], addr_bytes[first]};
    endfunction

    function int unsigned column_bytes();
      return {addr_bytes[1], addr_bytes[0]} * column_unit_bytes;
    endfunction

    function bit any_busy(input longint unsigned now);
      return lun[0].busy(now) || lun[1].busy(now);
    endfunction

    function bit rb_n(input longint unsigned now);
      lun[0].update(now);
      lun[1].update(now);
      return !(lun[0].rb_busy(now) || lun[1].rb_busy(now));
    endfunction

    function bit [7:0] status_byte(input int unsigned l, input longint unsigned now);
      bit [7:0] value;
      lun[l].update(now);
      value = '0;
      value[7] = wp_n;
      value[6] = !lun[l].busy(now);
      value[0] = (status_plane_valid ? lun[l].fail_plane[status_plane] : lun[l].fail_bit)
                 && !lun[l].busy(now);
      value[suspend_bit] = lun[l].suspended;
      return value;
    endfunction

    function void check_idle(input int unsigned l, input longint unsigned now, input string what);
      lun[l].update(now);
      if (lun[l].busy(now)) begin
        busy_errors++;
        error($sformatf("%s to busy lun %0d", what, l));
      end
    endfunction

    function void check_epoch(input int unsigned l, input bit [EPOCH_W-1:0] epoch,
                              input bit [EPOCH_W-1:0] want, input string what);
      if (epoch != want) begin
        epoch_errors++;
        error($sformatf("%s on lun %0d carries epoch %0d, its op started in epoch %0d",
            what, l, epoch, want));
      end
    endfunction

    function void op_start(input int unsigned l, input bit [EPOCH_W-1:0] epoch);
      lun[l].op_epoch = epoch;
      lun[l].op_epoch_known = 1'b1;
    endfunction

    function void op_continue(input int unsigned l, input bit [EPOCH_W-1:0] epoch,
                              input string what);
      if (lun[l].op_epoch_known) begin
        check_epoch(l, epoch, lun[l].op_epoch, what);
      end
    endfunction

    // command cycle
    function void command(input bit [7:0] value, input bit [EPOCH_W-1:0] epoch,
                          input longint unsigned now);
      if (trace) begin
        $display("%0d %s: cmd %02h epoch %0d", now, name, value, epoch);
      end
      cmd_count[value]++;
      if (cmd_open && addr_done && confirm(value, epoch, now)) begin
        return;
      end
      cmd = value;
      cmd_open = 1'b1;
      cmd_at = now;
      addr_count = 0;
      addr_done = 1'b0;
      din_open = 1'b0;
      feature_open = 1'b0;
      unique case (value)
        8'h00, 8'h80, 8'h85, 8'h06: addr_needed = 5;
        8'h05: addr_needed = 2;
        8'h60, 8'h78, 8'hFA: addr_needed = 3;
        8'h90, 8'hEF: addr_needed = 1;
        8'hD5: addr_needed = 2;
        8'h70: begin
          addr_needed = 0;
          out_mode = OUT_STATUS;
          status_plane_valid = 1'b0;
          cmd_open = 1'b0;
        end
        8'hFF: begin
          addr_needed = 0;
          cmd_open = 1'b0;
          out_mode = OUT_NONE;
          log_event(value, -1, 8'h00, 32'd0, epoch, now);
          for (int l = 0; l < 2; l++) begin
            lun[l].reset_lun(now);
            op_start(l, epoch);
          end
        end
        default: begin
          if (value == suspend_cmd || value == resume_cmd) begin
            addr_needed = 3;
          end else begin
            cmd_open = 1'b0;
            error($sformatf("unknown command %02h", value));
          end
        end
      endcase
    endfunction

    // address cycle
    function void address(input bit [7:0] value, input bit [EPOCH_W-1:0] epoch,
                          input longint unsigned now);
      int unsigned row;
      int unsigned l;
      if (!cmd_open || addr_done || addr_count >= addr_needed) begin
        error($sformatf("address cycle %02h with no command waiting for one", value));
        return;
      end
      addr_bytes[addr_count] = value;
      addr_count++;
      if (addr_count < addr_needed) begin
        return;
      end
      addr_done = 1'b1;
      row = (addr_needed == 5) ? row_bytes(2) : row_bytes(0);
      l = lun_of(row);
      if (trace) begin
        $display("%0d %s: cmd %02h addressed lun %0d row %06h", now, name, cmd, l, row);
      end
      case (cmd)
        8'h00: begin
          check_idle(l, now, "read");
          op_start(l, epoch);
          lun[l].read_started_at = cmd_at;
          lun[l].read_started_row = row;
        end
        8'h80, 8'h85: begin
          check_idle(l, now, (cmd == 8'h80) ? "program" : "change write column");
          if (cmd == 8'h80) begin
            op_start(l, epoch);
          end else begin
            op_continue(l, epoch, "change write column");
          end
          select_column(l, row);
          if (cmd == 8'h80) begin
            lun[l].page_reg[lun[l].plane] = pnf_nand_lun::erased_page();
          end
          din_open = 1'b1;
        end
        8'h60: begin
          check_idle(l, now, "erase");
          op_start(l, epoch);
        end
        8'h05: begin
          cmd_open = 1'b1;
        end
        8'h06: begin
          cmd_open = 1'b1;
        end
        8'h78: begin
          selected = l;
          status_plane = (row >> page_bits) & 1;
          status_plane_valid = 1'b1;
          out_mode = OUT_STATUS;
          cmd_open = 1'b0;
        end
        8'hFA: begin
          log_event(cmd, l, 8'h00, 32'd0, epoch, now);
          lun[l].reset_lun(now);
          op_start(l, epoch);
          cmd_open = 1'b0;
        end
        8'h90: begin
          for (int k = 0; k < 2; k++) begin
            check_idle(k, now, "read id");
            op_start(k, epoch);
          end
          out_mode = OUT_ID;
          id_addr = value;
          id_pointer = 0;
          cmd_open = 1'b0;
        end
        8'hEF: begin
          for (int k = 0; k < 2; k++) begin
            check_idle(k, now, "set features");
            op_start(k, epoch);
          end
          feature_open = 1'b1;
          feature_target = 1'b1;
          feature_addr = value;
        end
        8'hD5: begin
          feature_lun = addr_bytes[0] & 1;
          check_idle(feature_lun, now, "lun set features");
          op_start(feature_lun, epoch);
          feature_open = 1'b1;
          feature_target = 1'b0;
          feature_addr = value;
        end
        default: begin
          if (cmd == suspend_cmd) begin
            suspend(l, epoch, now);
          end else if (cmd == resume_cmd) begin
            resume(l, epoch, now);
          end
          cmd_open = 1'b0;
        end
      endcase
    endfunction

    function void select_column(input int unsigned l, input int unsigned row);
      int unsigned column;
      column = column_bytes();
      if (column % (DQ_W / 8) != 0) begin
        error($sformatf("column %0d is not a whole beat", column));
      end
      selected = l;
      lun[l].plane = (row >> page_bits) & 1;
      lun[l].column_beat = column / (DQ_W / 8);
    endfunction

    // second command byte of a sequence; returns 0 when the byte opens a new one
    function bit confirm(input bit [7:0] value, input bit [EPOCH_W-1:0] epoch,
                         input longint unsigned now);
      int unsigned row;
      int unsigned l;
      row = (addr_needed == 5) ? row_bytes(2) : row_bytes(0);
      l = lun_of(row);
      case ({cmd, value})
        {8'h00, 8'h30}, {8'h00, 8'h32}: begin
          check_idle(l, now, "read confirm");
          op_continue(l, epoch, "read confirm");
          log_event(value, l, 8'h00, row, epoch, now);
          array_read(l, row, value == 8'h32, now);
        end
        {8'h80, 8'h10}, {8'h85, 8'h10}, {8'h80, 8'h11}, {8'h85, 8'h11}: begin
          check_idle(l, now, "program confirm");
          op_continue(l, epoch, "program confirm");
          log_event(value, l, 8'h00, row, epoch, now);
          array_program(l, row, value == 8'h11, now);
        end
        // 60h after a complete 60h address queues that plane and opens the next erase
        {8'h60, 8'h60}: begin
          check_idle(l, now, "erase plane");
          op_continue(l, epoch, "erase plane");
          lun[l].plane_rows.push_back(row);
          return 1'b0;
        end
        {8'h60, 8'hD0}, {8'h60, 8'hD1}: begin
          check_idle(l, now, "erase confirm");
          op_continue(l, epoch, "erase confirm");
          log_event(value, l, 8'h00, row, epoch, now);
          array_erase(l, row, value == 8'hD1, now);
        end
        {8'h06, 8'hE0}: begin
          check_idle(l, now, "change read column");
          op_continue(l, epoch, "change read column");
          select_column(l, row);
          out_mode = OUT_DATA;
        end
        {8'h05, 8'hE0}: begin
          check_idle(selected, now, "change read column");
          op_continue(selected, epoch, "change read column");
          lun[selected].column_beat = column_bytes() / (DQ_W / 8);
          out_mode = OUT_DATA;
        end
        default: return 1'b0;
      endcase
      cmd_open = 1'b0;
      din_open = 1'b0;
      return 1'b1;
    endfunction

    function void array_read(input int unsigned l, input int unsigned row, input bit queue_only,
                             input longint unsigned now);
      lun[l].fail_bit = 1'b0;
      lun[l].fail_plane = '{1'b0, 1'b0};
      lun[l].plane_rows.push_back(row);
      if (queue_only) begin
        lun[l].start(KIND_PLANE, now, times.t_plane);
        return;
      end
      foreach (lun[l].plane_rows[i]) begin
        int unsigned plane_row;
        plane_row = lun[l].plane_rows[i];
        lun[l].page_reg[(plane_row >> page_bits) & 1] = lun[l].read_array(block_of(plane_row),
            page_of(plane_row));
        add_errors(l, plane_row);
      end
      lun[l].plane_rows.delete();
      select_column(l, row);
      out_mode = OUT_DATA;
      lun[l].start(KIND_READ, now, times.t_r);
    endfunction

    function void add_errors(input int unsigned l, input int unsigned row);
      pnf_nand_error_spec spec;
      int unsigned        plane;
      bit [7:0]           offset;
      spec = lun[l].error_specs.exists(key_of(row)) ? lun[l].error_specs[key_of(row)]
          : lun[l].default_errors;
      if (spec == null) begin
        return;
      end
      plane = (row >> page_bits) & 1;
      offset = lun[l].features[8'h89][7:0];
      for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
        int unsigned bits[$];
        if (spec.exact[k]) begin
          bits = spec.exact_bits[k];
        end else if (spec.random_count != 0) begin
          random_error_bits(spec, bits);
        end else begin
          error_bits(row, k, spec.errors_at(k, offset), spec.span_bytes, bits);
        end
        foreach (bits[i]) begin
          int unsigned byte_index;
          byte_index = k * SLOT_BYTES + bits[i] / 8;
          lun[l].page_reg[plane][byte_index / 4][(byte_index % 4) * 8 + bits[i] % 8] ^= 1'b1;
        end

        // soft bits count from the most significant bit of a byte, as the codeword does
        spec.soft_flips(k, offset, bits);
        foreach (bits[i]) begin
          int unsigned byte_index;
          byte_index = k * SLOT_BYTES + bits[i] / 8;
          lun[l].page_reg[plane][byte_index / 4][(byte_index % 4) * 8 + 7 - bits[i] % 8] ^= 1'b1;
        end
      end
    endfunction

    // flipped bits of one slot as slot byte * 8 + bit, so that a test can decode the pattern
    function void error_bits(input int unsigned row, input int unsigned slot, input int unsigned count,
                             input int unsigned span_bytes, ref int unsigned bits[$]);
      int unsigned span_bits;
      int unsigned seed;
      span_bits = span_bytes * 8;
      seed = (key_of(row) * 32'h9E37_79B1 + slot * 40503) % span_bits;
      bits.delete();
      for (int i = 0; i < count && i < span_bits; i++) begin
        bits.push_back((seed + i * ERROR_STRIDE) % span_bits);
      end
    endfunction

    // distinct random bits of one slot from the spec's own xorshift state, so that a seed gives the
    // same patterns whatever else the test draws
    function void random_error_bits(input pnf_nand_error_spec spec, ref int unsigned bits[$]);
      bit          taken [int unsigned];
      int unsigned span_bits;
      span_bits = spec.random_span_bytes * 8;
      bits.delete();
      while (bits.size() < spec.random_count && bits.size() < span_bits) begin
        int unsigned position;
        spec.random_state ^= spec.random_state << 13;
        spec.random_state ^= spec.random_state >> 17;
        spec.random_state ^= spec.random_state << 5;
        position = spec.random_state % span_bits;
        if (!taken.exists(position)) begin
          taken[position] = 1'b1;
          bits.push_back(position);
        end
      end
    endfunction

    function void array_program(input int unsigned l, input int unsigned row, input bit queue_only,
                                input longint unsigned now);
      bit          failed;
      bit          plane_fail [$];
      int unsigned planes [$];
      lun[l].plane_rows.push_back(row);
      lun[l].plane_pages.push_back(lun[l].page_reg[(row >> page_bits) & 1]);
      if (queue_only) begin
        lun[l].start(KIND_PLANE, now, times.t_plane);
        return;
      end
      lun[l].effect_pending = 1'b1;
      lun[l].effect_kind = KIND_PROGRAM;
      lun[l].effect_rows.delete();
      lun[l].effect_pages.delete();
      lun[l].effect_row_fail.delete();
      plane_fail.delete();
      planes.delete();
      foreach (lun[l].plane_rows[i]) begin
        lun[l].effect_rows.push_back(key_of(lun[l].plane_rows[i]));
        lun[l].effect_pages.push_back(lun[l].plane_pages[i]);
        failed = !wp_n || lun[l].program_fail_rows.exists(key_of(lun[l].plane_rows[i]));
        lun[l].effect_row_fail.push_back(failed);
        plane_fail.push_back(failed);
        planes.push_back((lun[l].plane_rows[i] >> page_bits) & 1);
      end
      lun[l].plane_rows.delete();
      lun[l].plane_pages.delete();
      lun[l].set_fail(plane_fail, planes);
      if (!wp_n) begin
        lun[l].start(KIND_PROTECTED, now, times.t_protected);
      end else begin
        lun[l].start(KIND_PROGRAM, now, times.t_prog);
      end
    endfunction

    function void array_erase(input int unsigned l, input int unsigned row, input bit queue_only,
                              input longint unsigned now);
      bit          failed;
      bit          plane_fail [$];
      int unsigned planes [$];
      lun[l].plane_rows.push_back(row);
      if (queue_only) begin
        lun[l].start(KIND_PLANE, now, times.t_plane);
        return;
      end
      lun[l].effect_pending = 1'b1;
      lun[l].effect_kind = KIND_ERASE;
      lun[l].effect_rows.delete();
      lun[l].effect_pages.delete();
      lun[l].effect_row_fail.delete();
      foreach (lun[l].plane_rows[i]) begin
        lun[l].effect_rows.push_back(block_of(lun[l].plane_rows[i]));
        failed = !wp_n || lun[l].erase_fail_blocks.exists(block_of(lun[l].plane_rows[i]));
        lun[l].effect_row_fail.push_back(failed);
        plane_fail.push_back(failed);
        planes.push_back((lun[l].plane_rows[i] >> page_bits) & 1);
      end
      lun[l].plane_rows.delete();
      lun[l].set_fail(plane_fail, planes);
      if (!wp_n) begin
        lun[l].start(KIND_PROTECTED, now, times.t_protected);
      end else begin
        lun[l].start(KIND_ERASE, now, times.t_bers);
      end
    endfunction

    function void suspend(input int unsigned l, input bit [EPOCH_W-1:0] epoch,
                          input longint unsigned now);
      lun[l].update(now);
      lun[l].suspend_commands++;
      op_continue(l, epoch, "suspend");
      lun[l].parked_epoch = epoch;
      if (!lun[l].busy(now) || lun[l].stuck
          || !(lun[l].kind inside {KIND_PROGRAM, KIND_ERASE})) begin
        return;
      end
      lun[l].suspend_remaining = lun[l].busy_until - now;
      lun[l].suspended_kind = lun[l].kind;
      lun[l].suspended = 1'b1;
      lun[l].start(KIND_SUSPEND, now, times.t_susp);
    endfunction

    function void resume(input int unsigned l, input bit [EPOCH_W-1:0] epoch,
                         input longint unsigned now);
      lun[l].resume_commands++;
      check_idle(l, now, "resume");
      if (!lun[l].suspended) begin
        return;
      end
      check_epoch(l, epoch, lun[l].parked_epoch, "resume");
      lun[l].op_epoch = epoch;
      lun[l].suspended = 1'b0;
      lun[l].start(lun[l].suspended_kind, now, times.t_resume + lun[l].suspend_remaining);
    endfunction

    // data input cycle
    function void data_in(input bit [DQ_W-1:0] value, input bit [EPOCH_W-1:0] epoch,
                          input longint unsigned now);
      if (feature_open) begin
        feature_open = 1'b0;
        cmd_open = 1'b0;
        log_event(cmd, feature_target ? -1 : int'(feature_lun), feature_addr, value, epoch, now);
        for (int l = 0; l < 2; l++) begin
          if (feature_target || l == feature_lun) begin
            op_continue(l, epoch, "feature parameters");
            lun[l].features[feature_addr] = value;
            lun[l].start(KIND_FEATURE, now, times.t_feat);
          end
        end
        return;
      end
      if (!din_open) begin
        error("data input with no program open");
        return;
      end
      if (trace && (lun[selected].column_beat % 288 < 9)) begin
        $display("%0d %s: din lun %0d beat %0d %h epoch %0d", now, name, selected,
            lun[selected].column_beat, value, epoch);
      end
      check_idle(selected, now, "data input");
      op_continue(selected, epoch, "data input");
      if (lun[selected].column_beat < PAGE_BEATS) begin
        lun[selected].page_reg[lun[selected].plane][lun[selected].column_beat] = value;
      end else begin
        error("data input past the page end");
      end
      lun[selected].column_beat++;
    endfunction

    // data output cycle
    function bit [DQ_W-1:0] data_out(input bit [EPOCH_W-1:0] epoch, input longint unsigned now);
      bit [DQ_W-1:0] value;
      unique case (out_mode)
        OUT_STATUS: begin
          bit [7:0] status;
          status = status_byte(selected, now);
          return {4{status}};
        end
        OUT_ID: begin
          for (int b = 0; b < DQ_W / 8; b++) begin
            if (id_addr == 8'h20) begin
              value[b*8+:8] = (id_pointer < 4) ? ONFI_SIGNATURE[31-8*id_pointer-:8] : 8'h00;
            end else begin
              value[b*8+:8] = id_bytes[id_pointer % 8];
            end
            id_pointer++;
          end
          return value;
        end
        OUT_DATA: begin
          check_idle(selected, now, "data output");
          op_continue(selected, epoch, "data output");
          if (lun[selected].column_beat >= PAGE_BEATS) begin
            error("data output past the page end");
            return '1;
          end
          value = lun[selected].page_reg[lun[selected].plane][lun[selected].column_beat];
          lun[selected].column_beat++;
          return value;
        end
        default: begin
          error("data output with no read, status or id open");
          return '1;
        end
      endcase
    endfunction

    // status read cycle
    function bit [DQ_W-1:0] status_out(input longint unsigned now);
      bit [7:0] status;
      if (out_mode != OUT_STATUS) begin
        error("status cycle without 70h or 78h");
      end
      status = status_byte(selected, now);
      return {4{status}};
    endfunction

    // backdoor
    function void write_page(input int unsigned l, input int unsigned row, input page_t data);
      lun[l].blocks[block_of(row)][page_of(row)] = data;
    endfunction

    function page_t read_page(input int unsigned l, input int unsigned row);
      return lun[l].read_array(block_of(row), page_of(row));
    endfunction

    function bit page_written(input int unsigned l, input int unsigned row);
      return lun[l].blocks.exists(block_of(row)) && lun[l].blocks[block_of(row)].exists(page_of(row));
    endfunction

    function void set_errors(input int unsigned l, input int unsigned row,
                             input pnf_nand_error_spec spec);
      lun[l].error_specs[key_of(row)] = spec;
    endfunction

    // random errors on every read of the lun's pages that have no spec of their own
    function void set_random_errors(input int unsigned l, input int unsigned count, input bit [31:0] seed,
                                    input int unsigned span_bytes = SLOT_BYTES);
      pnf_nand_error_spec spec;
      spec = new(0);
      spec.random_count = count;
      spec.random_span_bytes = span_bytes;
      spec.random_state = (seed == 0) ? 32'h1 : seed;
      lun[l].default_errors = (count == 0) ? null : spec;
    endfunction

    function void fail_program(input int unsigned l, input int unsigned row);
      lun[l].program_fail_rows[key_of(row)] = 1'b1;
    endfunction

    function void fail_erase(input int unsigned l, input int unsigned row);
      lun[l].erase_fail_blocks[block_of(row)] = 1'b1;
    endfunction

    function void hang_next(input int unsigned l, input busy_kind_e hang_kind);
      lun[l].hang_next[hang_kind] = 1'b1;
    endfunction
  endclass

endpackage
