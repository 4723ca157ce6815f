`verilator_config

// the lanes of the decoder core share one copy of their model code
no_inline -module "pnf_ldpc_dec_rot"
no_inline -module "pnf_ldpc_dec_cnu"
