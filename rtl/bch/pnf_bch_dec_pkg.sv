package pnf_bch_dec_pkg;

  import pnf_pkg::*;

  localparam int unsigned FIX_BANKS = 2;
  localparam int unsigned FIX_DEPTH = FIX_BANKS * WORDS_PER_SLOT;
  localparam int unsigned FIX_ADDR_W = $clog2(FIX_DEPTH);
  localparam int unsigned FIX_WORD_W = 6;
  localparam int unsigned FIX_COUNT_W = 6;

  // one page-buffer word of a slot with the bits to flip
  typedef struct packed {
    logic [FIX_WORD_W-1:0] word;
    logic [WORD_BITS-1:0]  flip;
  } pnf_bch_fix_entry_t;

  // outcome of one chien search, held with its list bank
  typedef struct packed {
    pnf_ecc_job_t           job;
    logic                   bank;
    logic                   fail;
    logic [NERR_W-1:0]      corrected;
    logic [FIX_COUNT_W-1:0] entries;
  } pnf_bch_fix_info_t;

endpackage
