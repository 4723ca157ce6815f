rtl/chan/pnf_pbuf_chk.sv
rtl/chan/pnf_phy_if_chk.sv
rtl/chan/pnf_seq_chk.sv
rtl/cfg/pnf_cfg_chk.sv
rtl/cfg/pnf_cfg_epoch_chk.sv
rtl/fe/pnf_fe_chk.sv
rtl/fe/pnf_stream_if_chk.sv
rtl/fe/pnf_stream_owed_chk.sv
rtl/sched/pnf_sched_chk.sv
rtl/sched/pnf_sched_order_chk.sv
rtl/sched/pnf_sched_progress_chk.sv
rtl/dmover/pnf_dmover_chk.sv
rtl/dmover/pnf_dec_port_arb_chk.sv
rtl/rrm/pnf_rrm_chk.sv
rtl/cmpl/pnf_cmpl_chk.sv
rtl/bch/pnf_bch_enc_chk.sv
rtl/ldpc/pnf_ldpc_enc_chk.sv
rtl/bch/pnf_bch_dec_chk.sv
rtl/ldpc/pnf_ldpc_dec_chk.sv
rtl/ldpc/pnf_ldpc_dec_pool_chk.sv
rtl/ldpc/pnf_ldpc_soft_chk.sv
rtl/top/pnf_soft_core_chk.sv
