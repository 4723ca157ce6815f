`verilator_config

// the decoders share one copy of their model code
no_inline -module "pnf_bch_dec"
