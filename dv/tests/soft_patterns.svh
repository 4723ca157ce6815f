  // soft recovery patterns, both builds

  localparam logic [19:0] BANK_SOFT_MAG = 20'h078;
  localparam logic [19:0] BANK_SOFT = 20'hC00;
  localparam logic [19:0] LUN_SOFT = 20'h00C;
  localparam logic [31:0] SOFT_MAG_RESET = 32'h0005_3977;
  localparam int unsigned SOFT_INFO_BIT = 16;
  localparam bit [7:0] SOFT_ENTRY0 = 8'hFE;
  localparam int unsigned CODEWORD_BITS = 9216;
  localparam int unsigned MESSAGE_WORDS = 33;

  // Slot patterns, built the same way by dv/tests/soft_cases.py, which checks each against the
  // bit-exact model before the simulation. Retry offsets are negative, so every retry read equals
  // the center read and only the strobes move the bits.
  typedef enum int unsigned {
    SOFT_CLEAN = 0,
    SOFT_RECOVER = 1,
    SOFT_FAIL = 2,
    SOFT_MARGINAL = 3,
    SOFT_NEAR = 4
  } soft_kind_e;

  localparam int unsigned SOFT_ERROR_STRIDE = 61;
  localparam int unsigned SOFT_SLOT_STRIDE = 577;

  static function int unsigned soft_errors(soft_kind_e kind);
    case (kind)
      SOFT_RECOVER, SOFT_MARGINAL, SOFT_NEAR: return 120;
      SOFT_FAIL: return 400;
      default: return 0;
    endcase
  endfunction

  // distance of error i from the center read in strobe steps
  static function int unsigned soft_distance(soft_kind_e kind, int unsigned i);
    case (kind)
      SOFT_FAIL: return 9;
      SOFT_NEAR: return 1;
      default: return 1 + i % 3;
    endcase
  endfunction

  static function int unsigned soft_error_bit(int unsigned slot, int unsigned i);
    return (slot * SOFT_SLOT_STRIDE + i * SOFT_ERROR_STRIDE) % CODEWORD_BITS;
  endfunction

  // two strobe-only flips in every 256-bit word of the slot
  static function int unsigned soft_marginal_bit(int unsigned slot, int unsigned word, int unsigned m);
    return word * WORD_BITS + (slot * 37 + m * 101 + 13) % WORD_BITS;
  endfunction

  // the soft bits are given by codeword bit, and codeword bit j is bit 7 - j mod 8 of slot byte j / 8
  static function int unsigned soft_slot_bit(int unsigned j);
    return (j / 8) * 8 + 7 - j % 8;
  endfunction

  static function void soft_error_set(soft_kind_e kind, int unsigned slot, ref bit wrong [int unsigned],
                                      ref bit marginal [int unsigned]);
    wrong.delete();
    marginal.delete();
    for (int unsigned i = 0; i < soft_errors(kind); i++) wrong[soft_error_bit(slot, i)] = 1'b1;
    if (kind != SOFT_MARGINAL) return;
    for (int unsigned w = 0; w < WORDS_PER_SLOT; w++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        int unsigned j = soft_marginal_bit(slot, w, m);
        if (!wrong.exists(j)) marginal[j] = 1'b1;
      end
    end
  endfunction

  // soft bits of a page in the nand model; the reference model keeps the page clean, and the test
  // gives the outcome with soft_expect
  static function void soft_inject(pnf_desc_t desc, soft_kind_e kinds[SLOTS_PER_PAGE]);
    pnf_nand_error_spec spec = new(0);
`ifdef PNF_SOFT_MODEL
    foreach (kinds[k]) begin
      bit wrong [int unsigned];
      bit marginal [int unsigned];
      soft_error_set(kinds[k], k, wrong, marginal);
      for (int unsigned n = 0; n < soft_errors(kinds[k]); n++) begin
        spec.add_soft_error(k, soft_error_bit(k, n), soft_distance(kinds[k], n));
      end
      foreach (marginal[j]) spec.add_soft_marginal(k, j, 1);
    end
`endif
    `PNF_TB.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction

  static function void soft_kinds(output soft_kind_e kinds[SLOTS_PER_PAGE], input bit [15:0] recover,
                                  input bit [15:0] failing = '0, input soft_kind_e recover_kind = SOFT_RECOVER);
    foreach (kinds[k]) kinds[k] = failing[k] ? SOFT_FAIL : recover[k] ? recover_kind : SOFT_CLEAN;
  endfunction

  // a check that cannot run fails
  static task soft_require();
    ldpc_require();
`ifndef PNF_SOFT_MODEL
    fail("the NAND model has no soft bits (add_soft_error and add_soft_marginal), so no soft test can run");
    finish_test();
`endif
  endtask

  // outcome of a read with soft bits: the retry loop runs to its end, then the soft loop
  static function void soft_expect(pnf_expect e, bit [15:0] fail_map, int unsigned retry_len, bit soft_loop = 1'b1);
    e.resolve_at_completion = 1'b0;
    e.status_mask = '0;
    e.allow((fail_map != 0) ? ST_UNCORRECTABLE : ST_SUCCESS);
    e.fail_map = fail_map;
    e.fail_map_free = '0;
    e.retry_steps = retry_len;
    e.max_corrected = -1;
    e.ldpc_iterations = -1;
    e.ldpc_first_job = -1;
    soft_flag[e.desc.cid] = soft_loop;
  endfunction

