package pnf_ref_pkg;

  import pnf_pkg::*;

  localparam int unsigned META_BEAT_BYTES = 32;
  localparam int unsigned SG_ENTRY_BYTES = 16;
  localparam int unsigned SG_MAX_ENTRIES = 32;

  // injected error counts that an LDPC slot decodes at the reset iteration limit, or never decodes
  localparam int unsigned LDPC_SURE_ERRORS = 12;
  localparam int unsigned LDPC_FAIL_ERRORS = 300;

  typedef enum {
    VER_PENDING,
    VER_PROGRAMMED,
    VER_ERASED,
    VER_UNKNOWN,
    VER_NONE
  } pnf_version_e;

  class pnf_ref_page;
    byte unsigned data[];
    byte unsigned meta[META_BEAT_BYTES];
    bit scramble;

    function new();
      data = new[PAGE_DATA_BYTES];
    endfunction

    function void randomize_contents();
      for (int i = 0; i < PAGE_DATA_BYTES; i += 4) begin
        bit [31:0] word = $urandom();
        for (int b = 0; b < 4; b++) data[i+b] = word[8*b+:8];
      end
      foreach (meta[i]) meta[i] = 8'($urandom());
    endfunction
  endclass

  // one scatter-gather segment
  typedef struct {
    longint unsigned addr;
    int unsigned     length;
  } pnf_segment_t;

  typedef class pnf_expect;

  // one program or erase in the history of a page or block
  class pnf_version;
    int unsigned  seq;
    int unsigned  t_level;
    pnf_version_e state;
    pnf_ref_page  page;
    pnf_expect    owner;
  endclass

  // what a command's completion must show
  class pnf_expect;
    int unsigned     seq;
    pnf_desc_t       desc;
    bit [15:0]       status_mask;
    bit              resolve_at_completion;
    bit [31:0]       info;
    bit [31:0]       info_mask;
    int              retry_steps;
    int              max_corrected;
    int              fail_map;
    bit [15:0]       fail_map_free;
    int              retry_bank;
    int unsigned     reread_slots;
    pnf_segment_t    segments[$];
    longint unsigned meta_addr;
    bit              completed;
    int unsigned     got_status;
    int unsigned     got_tag;
    longint unsigned completed_cycle;
    int unsigned     completion_rank;

    // largest ldpc iteration count of the last decode pass, -1 when only its range is known
    int              ldpc_iterations;
    int              ldpc_first_job;

    function new();
      status_mask = '0;
      info = '0;
      info_mask = '1;
      retry_steps = 0;
      max_corrected = 0;
      fail_map = 0;
      fail_map_free = '0;
      retry_bank = -1;
      reread_slots = 0;
      completed = 1'b0;
      ldpc_iterations = -1;
      ldpc_first_job = -1;
    endfunction

    function void allow(pnf_status_e status);
      status_mask[status] = 1'b1;
    endfunction

    function bit allows(int unsigned status);
      return status < 16 && status_mask[status];
    endfunction

    function string allowed_text();
      string text = "";
      for (int s = 0; s < 16; s++) begin
        if (status_mask[s]) text = {text, (text == "") ? "" : "|", status_name(s)};
      end
      return text;
    endfunction
  endclass

  function automatic string status_name(int unsigned status);
    case (status)
      ST_SUCCESS: return "SUCCESS";
      ST_PROGRAM_FAIL: return "PROGRAM_FAIL";
      ST_ERASE_FAIL: return "ERASE_FAIL";
      ST_TIMEOUT: return "TIMEOUT";
      ST_UNCORRECTABLE: return "UNCORRECTABLE";
      ST_WRITE_PROTECTED: return "WRITE_PROTECTED";
      ST_INVALID: return "INVALID";
      ST_ABORTED: return "ABORTED";
      ST_OFFLINE: return "OFFLINE";
      ST_LUN_FAILED: return "LUN_FAILED";
      ST_ABORTED_BY_RESET: return "ABORTED_BY_RESET";
      ST_HOST_ERROR: return "HOST_ERROR";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  function automatic bit is_ldpc(int unsigned t_level);
    return t_level == ECC_LDPC;
  endfunction

  // injected behaviour of one NAND page or block, told by the test
  class pnf_fault;
    int bit_errors[SLOTS_PER_PAGE];
    bit has_errors;
    bit program_fail;
    bit erase_fail;
    bit stuck_busy;

    // errors that fall with the read offset, as the nand model gives them
    bit          retry_model;
    bit [7:0]    right_offset;
    int unsigned floor_errors;
    int unsigned step_errors;

    // slots whose decode may go either way (t+1 to t+8 errors)
    bit [15:0]   uncertain;

    // slots whose outcome galois gave: a failure, or the corrected count and the page bytes that
    // differ from the programmed data after the decoder's flips (metadata pair k at 16384 + 2k)
    bit [15:0]   decided;
    bit [15:0]   decided_fail;
    int unsigned decided_corrected[SLOTS_PER_PAGE];
    byte unsigned decided_xor[int unsigned];

    function int unsigned errors_at(int unsigned slot, bit [7:0] offset);
      int distance;
      longint unsigned count;
      if (!retry_model || bit_errors[slot] <= floor_errors) return bit_errors[slot];
      distance = int'($signed(offset)) - int'($signed(right_offset));
      if (distance < 0) distance = -distance;
      count = longint'(floor_errors) + longint'(step_errors) * longint'(distance);
      return (count > bit_errors[slot]) ? bit_errors[slot] : int'(count);
    endfunction
  endclass

  class pnf_ref_model;

    int unsigned num_ch;
    int unsigned num_ce;
    bit [MAX_CE-1:0] ce_enabled[MAX_CH];
    bit offline[MAX_CH];
    bit write_protect[MAX_CH];
    bit lun_failed[MAX_LUNS];

    int unsigned next_seq;
    pnf_version page_history[longint unsigned][$];
    pnf_version block_history[longint unsigned][$];
    pnf_expect by_cid[int unsigned];
    pnf_fault faults[longint unsigned];

    // read id and status bytes of the nand models
    bit [31:0] id_bytes;
    bit [7:0] ready_status;

    int unsigned mismatches;
    int unsigned error_count[MAX_LUNS];
    int unsigned retry_len[MAX_CH];

    // retry tables as the test loaded them, and the bank new reads will use (-1 unknown)
    bit [7:0] retry_offset[MAX_CH][2][LUNS_PER_CH][16];
    int unsigned bank_retry_len[MAX_CH][2];
    int read_bank[MAX_CH];

    // the build decodes ldpc, so t_level ECC_LDPC passes intake
    bit ldpc;

    function new(int unsigned channels = RING_NUM_CH, int unsigned ces = RING_NUM_CE);
`ifdef PNF_LDPC
      ldpc = 1'b1;
`else
      ldpc = 1'b0;
`endif
      num_ch = channels;
      num_ce = ces;
      foreach (ce_enabled[c]) ce_enabled[c] = '1;
      foreach (offline[c]) offline[c] = 1'b0;
      foreach (write_protect[c]) write_protect[c] = 1'b0;
      foreach (lun_failed[g]) lun_failed[g] = 1'b0;
      next_seq = 1;
      id_bytes = '0;
      ready_status = 8'hC0;
      mismatches = 0;
      foreach (error_count[g]) error_count[g] = 0;
      foreach (retry_len[c]) retry_len[c] = 0;
      foreach (read_bank[c]) read_bank[c] = -1;
      foreach (bank_retry_len[c, b]) bank_retry_len[c][b] = 0;
      foreach (retry_offset[c, b, l, k]) retry_offset[c][b][l][k] = 8'd0;
    endfunction

    // step at which every slot decodes, or the failed slots at the table end
    function void predict_recovery(pnf_expect expect_entry, pnf_fault fault);
      int unsigned t = T_STEP * expect_entry.desc.t_level;
      int unsigned ch = expect_entry.desc.ch;
      int unsigned lun = 2 * expect_entry.desc.ce + expect_entry.desc.lun;
      int bank = expect_entry.retry_bank;
      int unsigned length = (bank < 0) ? 0 : bank_retry_len[ch][bank];
      bit [15:0] failing = '0;
      bit [15:0] keep = expect_entry.status_mask & ~((16'h1 << ST_SUCCESS) | (16'h1 << ST_UNCORRECTABLE));
      int unsigned step = 0;
      expect_entry.max_corrected = 0;
      for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
        int unsigned count = fault.errors_at(k, (bank < 0) ? 8'd0 : retry_offset[ch][bank][lun][0]);
        if (count > t || fault.uncertain[k]) failing[k] = 1'b1;
        else if (count > expect_entry.max_corrected) expect_entry.max_corrected = count;
      end
      expect_entry.reread_slots = 0;
      while (failing != 0 && step < length) begin
        step++;
        expect_entry.reread_slots += $countones(failing);
        for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
          int unsigned count;
          if (!failing[k]) continue;
          count = fault.errors_at(k, retry_offset[ch][bank][lun][step]);
          if (count <= t) begin
            failing[k] = 1'b0;
            if (count > expect_entry.max_corrected) expect_entry.max_corrected = count;
          end
        end
      end
      expect_entry.retry_steps = step;
      expect_entry.fail_map = failing;
      expect_entry.fail_map_free = fault.uncertain;
      expect_entry.status_mask = keep;
      if (failing & ~fault.uncertain) expect_entry.allow(ST_UNCORRECTABLE);
      else if (failing != 0) begin
        expect_entry.allow(ST_SUCCESS);
        expect_entry.allow(ST_UNCORRECTABLE);
      end else expect_entry.allow(ST_SUCCESS);
      if (fault.uncertain != 0) expect_entry.max_corrected = -1;
    endfunction

    // decode outcome of a known page under its injected errors
    function void read_outcome(pnf_expect expect_entry);
      pnf_fault fault;
      int unsigned t = T_STEP * expect_entry.desc.t_level;
      expect_entry.retry_steps = 0;
      expect_entry.max_corrected = 0;
      expect_entry.fail_map = 0;
      if (wrong_code(expect_entry)) begin
        wrong_code_outcome(expect_entry);
        return;
      end
      if (is_ldpc(expect_entry.desc.t_level)) begin
        ldpc_outcome(expect_entry);
        return;
      end
      if (!faults.exists(page_key(expect_entry.desc))) return;
      fault = faults[page_key(expect_entry.desc)];
      if (!fault.has_errors) return;
      if (fault.decided != 0 && !fault.retry_model && expect_entry.retry_bank < 0) begin
        decided_outcome(expect_entry, fault);
        return;
      end
      if (fault.retry_model || fault.uncertain != 0 || expect_entry.retry_bank >= 0) begin
        predict_recovery(expect_entry, fault);
        return;
      end
      foreach (fault.bit_errors[k]) begin
        if (fault.bit_errors[k] > t) expect_entry.fail_map[k] = 1'b1;
        else if (fault.bit_errors[k] > expect_entry.max_corrected) expect_entry.max_corrected = fault.bit_errors[k];
      end
      if (expect_entry.fail_map != 0) begin
        expect_entry.status_mask = '0;
        expect_entry.allow(ST_UNCORRECTABLE);
        if (retry_len[expect_entry.desc.ch] != 0) begin
          expect_entry.retry_steps = -1;
          expect_entry.max_corrected = -1;
        end else begin
          expect_entry.max_corrected = -1;
        end
      end
    endfunction

    // last retry step of the table a read runs with, or -1 when the test did not say
    function int retry_length(pnf_expect expect_entry);
      if (expect_entry.retry_bank >= 0) return bank_retry_len[expect_entry.desc.ch][expect_entry.retry_bank];
      if (retry_len[expect_entry.desc.ch] != 0) return -1;
      return 0;
    endfunction

    // code of the programmed page a read sees, or -1 when it sees none
    function int programmed_level(pnf_expect expect_entry);
      pnf_version v;
      int unsigned seq = expect_entry.seq;
      forever begin
        v = visible_version(expect_entry.desc, seq);
        if (v == null) return -1;
        if (v.state != VER_NONE) break;
        seq = v.seq;
      end
      if (v.page == null || v.state inside {VER_ERASED, VER_UNKNOWN}) return -1;
      return v.t_level;
    endfunction

    function bit wrong_code(pnf_expect expect_entry);
      int level = programmed_level(expect_entry);
      return level >= 0 && is_ldpc(level) != is_ldpc(expect_entry.desc.t_level);
    endfunction

    // no slot decodes at any step, so the loop runs to the end of its table
    function void wrong_code_outcome(pnf_expect expect_entry);
      expect_entry.status_mask = '0;
      expect_entry.allow(ST_UNCORRECTABLE);
      expect_entry.fail_map = 16'hFFFF;
      expect_entry.fail_map_free = '0;
      expect_entry.max_corrected = 0;
      expect_entry.retry_steps = retry_length(expect_entry);
      if (expect_entry.retry_steps >= 0) expect_entry.reread_slots = SLOTS_PER_PAGE * expect_entry.retry_steps;
    endfunction

    // 0 decodes, 1 fails, 2 either, for an ldpc slot with count injected errors
    static function int unsigned ldpc_class(int unsigned count);
      if (count <= LDPC_SURE_ERRORS) return 0;
      if (count >= LDPC_FAIL_ERRORS) return 1;
      return 2;
    endfunction

    // An LDPC slot decodes at the first step whose error count is sure to decode. A slot whose
    // count falls between the two bounds, or that the test marked uncertain, leaves the step count,
    // its own outcome and the largest correction open.
    function void ldpc_outcome(pnf_expect expect_entry);
      pnf_fault fault = null;
      int unsigned ch = expect_entry.desc.ch;
      int unsigned lun = 2 * expect_entry.desc.ce + expect_entry.desc.lun;
      int bank = expect_entry.retry_bank;
      int length = retry_length(expect_entry);
      int decode_step [SLOTS_PER_PAGE];
      bit [15:0] failing = '0;
      bit [15:0] open_slots = '0;
      bit [15:0] keep = expect_entry.status_mask & ~((16'h1 << ST_SUCCESS) | (16'h1 << ST_UNCORRECTABLE));
      int unsigned steps = 0;
      if (faults.exists(page_key(expect_entry.desc)) && faults[page_key(expect_entry.desc)].has_errors) begin
        fault = faults[page_key(expect_entry.desc)];
      end
      expect_entry.max_corrected = 0;
      expect_entry.reread_slots = 0;
      if (fault != null) open_slots = fault.uncertain;

      // step at which each slot decodes
      for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
        decode_step[k] = 0;
        if (fault == null || open_slots[k]) continue;
        decode_step[k] = -1;
        for (int step = 0; step <= ((length < 0) ? 0 : length); step++) begin
          bit [7:0] offset = (bank < 0) ? 8'd0 : retry_offset[ch][bank][lun][step];
          int unsigned count = fault.errors_at(k, offset);
          int unsigned decision = ldpc_class(count);
          if (decision == 2) begin
            open_slots[k] = 1'b1;
            break;
          end
          if (decision == 0) begin
            decode_step[k] = step;
            if (step > steps) steps = step;
            if (count > expect_entry.max_corrected) expect_entry.max_corrected = count;
            break;
          end
        end
        if (decode_step[k] < 0 && !open_slots[k]) failing[k] = 1'b1;
      end
      if (failing != 0 && length >= 0) steps = length;

      // slots moved again by the retry steps
      for (int step = 1; step <= steps; step++) begin
        for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
          if (failing[k] || decode_step[k] >= step) expect_entry.reread_slots++;
        end
      end

      expect_entry.status_mask = keep;
      expect_entry.fail_map = failing;
      expect_entry.fail_map_free = open_slots;
      expect_entry.retry_steps = (open_slots != 0 || (failing != 0 && length < 0)) ? -1 : steps;
      if (open_slots != 0) begin
        expect_entry.max_corrected = -1;
        expect_entry.allow(ST_SUCCESS);
        expect_entry.allow(ST_UNCORRECTABLE);
      end else begin
        expect_entry.allow((failing != 0) ? ST_UNCORRECTABLE : ST_SUCCESS);
      end
      if (fault == null) expect_entry.ldpc_iterations = 1;
    endfunction

    // a read without retry tables whose slots beyond t were decoded by galois
    function void decided_outcome(pnf_expect expect_entry, pnf_fault fault);
      int unsigned t = T_STEP * expect_entry.desc.t_level;
      for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
        int unsigned corrected;
        if (fault.decided[k]) begin
          if (fault.decided_fail[k]) begin
            expect_entry.fail_map[k] = 1'b1;
            continue;
          end
          corrected = fault.decided_corrected[k];
        end else if (fault.bit_errors[k] > t) begin
          expect_entry.fail_map[k] = 1'b1;
          continue;
        end else begin
          corrected = fault.bit_errors[k];
        end
        if (corrected > expect_entry.max_corrected) expect_entry.max_corrected = corrected;
      end
      expect_entry.status_mask = '0;
      expect_entry.allow((expect_entry.fail_map != 0) ? ST_UNCORRECTABLE : ST_SUCCESS);
      if (expect_entry.fail_map != 0 && retry_len[expect_entry.desc.ch] != 0) expect_entry.retry_steps = -1;
    endfunction

    // fault of a page whose decided slots change its data, or null
    function pnf_fault decided_fault(pnf_desc_t desc);
      pnf_fault fault;
      if (!faults.exists(page_key(desc))) return null;
      fault = faults[page_key(desc)];
      if (!fault.has_errors || fault.decided_xor.num() == 0) return null;
      return fault;
    endfunction

    function void count_error(pnf_desc_t desc, int unsigned status);
      if (status inside {ST_PROGRAM_FAIL, ST_ERASE_FAIL, ST_TIMEOUT, ST_UNCORRECTABLE}) begin
        if (error_count[lun_index(desc)] < 16'hFFFF) error_count[lun_index(desc)]++;
      end
    endfunction

    function void reset_state();
      foreach (ce_enabled[c]) ce_enabled[c] = '1;
      foreach (offline[c]) offline[c] = 1'b0;
      foreach (write_protect[c]) write_protect[c] = 1'b0;
      foreach (lun_failed[g]) lun_failed[g] = 1'b0;
      by_cid.delete();
    endfunction

    static function longint unsigned lun_index(pnf_desc_t desc);
      return longint'({desc.ch, desc.ce, desc.lun});
    endfunction

    static function longint unsigned block_key(pnf_desc_t desc);
      return (64'h1 << 60) | (lun_index(desc) << 32) | longint'(desc.block);
    endfunction

    static function longint unsigned page_key(pnf_desc_t desc);
      return (lun_index(desc) << 40) | (longint'(desc.block) << 16) | longint'(desc.page);
    endfunction

    // descriptor part of the multi-plane rule; eligibility, buffers and EP_MP_FIRST are the test's to arrange
    static function bit pairs_with(pnf_desc_t a, pnf_desc_t b);
      if (!a.flags[FLAG_MULTI_PLANE] || !b.flags[FLAG_MULTI_PLANE] || a.opcode != b.opcode) return 1'b0;
      if (!(a.opcode inside {OPC_READ, OPC_PROGRAM, OPC_ERASE})) return 1'b0;
      if (lun_index(a) != lun_index(b) || a.block[0] == b.block[0]) return 1'b0;
      if (a.opcode != OPC_ERASE && (a.page != b.page || a.flags[FLAG_SCRAMBLE] != b.flags[FLAG_SCRAMBLE])) return 1'b0;
      return 1'b1;
    endfunction

    function pnf_fault fault_at(longint unsigned key);
      if (!faults.exists(key)) faults[key] = new();
      return faults[key];
    endfunction

    // intake checks, in the order the specification gives them
    function bit intake_invalid(pnf_desc_t desc);
      if (desc.opcode < OPC_READ || desc.opcode > OPC_SET_FEATURE) return 1'b1;
      if (desc.ch >= num_ch || desc.ce >= num_ce || !ce_enabled[desc.ch][desc.ce]) return 1'b1;
      if (desc.opcode == OPC_READ || desc.opcode == OPC_PROGRAM) begin
        if ((desc.t_level < 1 || desc.t_level > T_LEVEL_MAX) && !(ldpc && is_ldpc(desc.t_level))) return 1'b1;
        if (desc.data_ptr[4:0] != 0 || desc.meta_ptr[4:0] != 0) return 1'b1;
        if (desc.flags[FLAG_SG] && (desc.sg_count == 0 || desc.sg_count > SG_MAX_ENTRIES)) return 1'b1;
      end
      return 1'b0;
    endfunction

    static function bit segments_valid(const ref pnf_segment_t segments[$]);
      longint unsigned total = 0;
      foreach (segments[i]) begin
        if (segments[i].addr[4:0] != 0 || segments[i].length[4:0] != 0) return 1'b0;
        total += segments[i].length;
      end
      return total == PAGE_DATA_BYTES;
    endfunction

    // latest program or erase that a command of sequence number seq sees
    function pnf_version visible_version(pnf_desc_t desc, int unsigned seq);
      pnf_version best;
      longint unsigned pkey = page_key(desc);
      longint unsigned bkey = block_key(desc);
      best = null;
      if (page_history.exists(pkey)) begin
        foreach (page_history[pkey][i]) begin
          pnf_version v = page_history[pkey][i];
          if (v.seq < seq && (best == null || v.seq > best.seq)) best = v;
        end
      end
      if (block_history.exists(bkey)) begin
        foreach (block_history[bkey][i]) begin
          pnf_version v = block_history[bkey][i];
          if (v.seq < seq && (best == null || v.seq > best.seq)) best = v;
        end
      end
      return best;
    endfunction

    // record a submitted command and return what its completion must show
    function pnf_expect submit(pnf_desc_t desc, pnf_ref_page program_page = null,
                               pnf_segment_t segments[$] = {});
      pnf_expect expect_entry = new();
      expect_entry.seq = next_seq++;
      expect_entry.desc = desc;
      expect_entry.segments = segments;
      expect_entry.meta_addr = desc.meta_ptr;
      expect_entry.retry_bank = read_bank[desc.ch];
      if (by_cid.exists(desc.cid) && !by_cid[desc.cid].completed) begin
        $display("ERROR: testbench reused command identifier %0d while it was outstanding", desc.cid);
      end
      by_cid[desc.cid] = expect_entry;

      if (intake_invalid(desc)) begin
        expect_entry.allow(ST_INVALID);
        return expect_entry;
      end
      if (offline[desc.ch]) begin
        expect_entry.allow(ST_OFFLINE);
        return expect_entry;
      end
      if (lun_failed[lun_index(desc)]) begin
        expect_entry.allow(ST_LUN_FAILED);
        return expect_entry;
      end

      case (desc.opcode)
        OPC_READ: begin
          if (desc.flags[FLAG_SG] && !segments_valid(segments)) begin
            expect_entry.allow(ST_INVALID);
          end else begin
            expect_entry.allow(ST_SUCCESS);
            expect_entry.resolve_at_completion = 1'b1;
          end
        end
        OPC_PROGRAM: begin
          pnf_version v = new();
          if (desc.flags[FLAG_SG] && !segments_valid(segments)) begin
            expect_entry.allow(ST_HOST_ERROR);
          end else if (write_protect[desc.ch]) begin
            expect_entry.allow(ST_WRITE_PROTECTED);
          end else if (fault_at(page_key(desc)).program_fail) begin
            expect_entry.allow(ST_PROGRAM_FAIL);
          end else begin
            expect_entry.allow(ST_SUCCESS);
          end
          v.seq = expect_entry.seq;
          v.t_level = desc.t_level;
          v.state = VER_PENDING;
          v.owner = expect_entry;
          v.page = program_page;
          if (program_page != null) program_page.scramble = desc.flags[FLAG_SCRAMBLE];
          page_history[page_key(desc)].push_back(v);
        end
        OPC_ERASE: begin
          pnf_version v = new();
          if (write_protect[desc.ch]) begin
            expect_entry.allow(ST_WRITE_PROTECTED);
          end else if (fault_at(block_key(desc)).erase_fail) begin
            expect_entry.allow(ST_ERASE_FAIL);
          end else begin
            expect_entry.allow(ST_SUCCESS);
          end
          v.seq = expect_entry.seq;
          v.state = VER_PENDING;
          v.owner = expect_entry;
          v.page = null;
          block_history[block_key(desc)].push_back(v);
        end
        OPC_READ_ID: begin
          expect_entry.allow(ST_SUCCESS);
          expect_entry.info = id_bytes;
        end
        OPC_READ_STATUS: begin
          expect_entry.allow(ST_SUCCESS);
          expect_entry.info = {24'd0, ready_status & (write_protect[desc.ch] ? 8'h7F : 8'hFF)};
        end
        default: begin
          expect_entry.allow(ST_SUCCESS);
        end
      endcase
      return expect_entry;
    endfunction

    // a version's outcome follows from its completion status
    function void resolve(pnf_expect expect_entry, int unsigned status);
      pnf_version v = null;
      longint unsigned key;
      if (expect_entry.desc.opcode == OPC_PROGRAM) begin
        key = page_key(expect_entry.desc);
        if (page_history.exists(key)) begin
          foreach (page_history[key][i]) if (page_history[key][i].seq == expect_entry.seq) v = page_history[key][i];
        end
      end else if (expect_entry.desc.opcode == OPC_ERASE) begin
        key = block_key(expect_entry.desc);
        if (block_history.exists(key)) begin
          foreach (block_history[key][i]) if (block_history[key][i].seq == expect_entry.seq) v = block_history[key][i];
        end
      end
      if (v == null) return;
      case (status)
        ST_SUCCESS: v.state = (expect_entry.desc.opcode == OPC_PROGRAM && v.page != null) ? VER_PROGRAMMED :
                              (expect_entry.desc.opcode == OPC_ERASE) ? VER_ERASED : VER_UNKNOWN;
        ST_WRITE_PROTECTED, ST_INVALID, ST_ABORTED, ST_OFFLINE, ST_LUN_FAILED, ST_HOST_ERROR: v.state = VER_NONE;
        default: v.state = VER_UNKNOWN;
      endcase
    endfunction

    // the page a read must return, or null when it cannot be known
    function pnf_ref_page expected_read(pnf_expect expect_entry, output pnf_version_e state);
      pnf_version v;
      int unsigned seq = expect_entry.seq;
      forever begin
        v = visible_version(expect_entry.desc, seq);
        if (v == null) begin
          state = VER_UNKNOWN;
          return null;
        end
        if (v.state != VER_NONE) break;
        seq = v.seq;
      end
      state = v.state;

      // a program still in flight that can only succeed is ordered ahead of this read
      if (v.state == VER_PENDING && v.owner != null && v.owner.status_mask == (16'h1 << ST_SUCCESS)) begin
        state = (expect_entry.desc.opcode == OPC_READ && v.page != null) ? VER_PROGRAMMED : VER_ERASED;
      end
      if (state == VER_PROGRAMMED) begin
        if (v.page.scramble != expect_entry.desc.flags[FLAG_SCRAMBLE]) begin
          state = VER_UNKNOWN;
          return null;
        end
        return v.page;
      end
      return null;
    endfunction

  endclass

  // suspension in which a read runs against one erase or program, from the LUN_LIMITS rules
  class pnf_ref_suspend_plan;
    int unsigned suspend_limit;
    int unsigned reads_per_suspend;

    function new(int unsigned limit, int unsigned per_suspend);
      suspend_limit = limit;
      reads_per_suspend = per_suspend;
    endfunction

    // Reads are counted in the order they reach the LUN, and 0 means after the op has ended. A read
    // that arrives only after the previous one completed always finds the op resumed.
    function int unsigned place(int unsigned index, bit one_at_a_time);
      int unsigned per = one_at_a_time ? 1 : reads_per_suspend;
      if (reads_per_suspend == 0 || index >= suspend_limit * per) return 0;
      return index / per + 1;
    endfunction
  endclass

endpackage
