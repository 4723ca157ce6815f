rtl/common/pnf_pkg.sv
rtl/ldpc/pnf_ldpc_code_pkg.sv
rtl/ldpc/pnf_ldpc_dec_pkg.sv
rtl/common/pnf_seq_default_pkg.sv
rtl/chan/pnf_seq_pkg.sv
rtl/sched/pnf_sched_pkg.sv
rtl/dmover/pnf_dmover_pkg.sv
rtl/common/pnf_ram_1p.sv
rtl/common/pnf_ram_1r1w.sv
rtl/cfg/pnf_cfg_pkg.sv
rtl/cfg/pnf_cfg_chan.sv
rtl/cfg/pnf_cfg.sv
rtl/fe/pnf_fe.sv
rtl/fe/pnf_ring_if.sv
rtl/sched/pnf_sched_rr.sv
rtl/sched/pnf_sched_table.sv
rtl/sched/pnf_sched_event.sv
rtl/sched/pnf_sched_pick.sv
rtl/sched/pnf_sched_lun.sv
rtl/sched/pnf_sched_chan.sv
rtl/sched/pnf_sched_commit.sv
rtl/sched/pnf_sched_retire.sv
rtl/sched/pnf_sched.sv
rtl/chan/pnf_scram.sv
rtl/chan/pnf_seq_rr.sv
rtl/chan/pnf_seq_ctx.sv
rtl/chan/pnf_seq_dec.sv
rtl/chan/pnf_seq_exec.sv
rtl/chan/pnf_seq_dp.sv
rtl/chan/pnf_seq.sv
rtl/chan/pnf_phy_if.sv
rtl/chan/pnf_pbuf.sv
rtl/chan/pnf_chan.sv
rtl/dmover/pnf_dmover_fifo.sv
rtl/dmover/pnf_dmover_arb.sv
rtl/dmover/pnf_dmover_age.sv
rtl/dmover/pnf_dmover_merge.sv
rtl/dmover/pnf_dmover_buf.sv
rtl/dmover/pnf_dmover_rd.sv
rtl/dmover/pnf_dmover_wr.sv
rtl/dmover/pnf_dmover.sv
rtl/dmover/pnf_dec_port_arb.sv
rtl/dmover/pnf_axi_master.sv
rtl/bch/pnf_bch_enc_tables_pkg.sv
rtl/bch/pnf_bch_enc_stage.sv
rtl/bch/pnf_bch_enc_mul.sv
rtl/bch/pnf_bch_enc_core.sv
rtl/ldpc/pnf_ldpc_enc.sv
rtl/bch/pnf_bch_enc_pool.sv
rtl/bch/pnf_bch_gf_pkg.sv
rtl/bch/pnf_bch_dec_tables_pkg.sv
rtl/bch/pnf_bch_dec_pkg.sv
rtl/bch/pnf_bch_dec_syn.sv
rtl/bch/pnf_bch_dec_bm.sv
rtl/bch/pnf_bch_dec_chien.sv
rtl/bch/pnf_bch_dec_fix.sv
rtl/bch/pnf_bch_dec.sv
rtl/bch/pnf_bch_dec_pool.sv
rtl/ldpc/pnf_ldpc_dec_rot.sv
rtl/ldpc/pnf_ldpc_dec_cnu.sv
rtl/ldpc/pnf_ldpc_dec_core.sv
rtl/ldpc/pnf_ldpc_dec_store.sv
rtl/ldpc/pnf_ldpc_dec_rd.sv
rtl/ldpc/pnf_ldpc_dec_llr.sv
rtl/ldpc/pnf_ldpc_dec_soft.sv
rtl/ldpc/pnf_ldpc_dec_fill.sv
rtl/ldpc/pnf_ldpc_dec_wb.sv
rtl/ldpc/pnf_ldpc_dec.sv
rtl/ldpc/pnf_ldpc_dec_pool.sv
rtl/ldpc/pnf_ldpc_soft_grant.sv
rtl/ldpc/pnf_ldpc_soft_comb.sv
rtl/ldpc/pnf_ldpc_soft_load.sv
rtl/ldpc/pnf_ldpc_soft.sv
rtl/rrm/pnf_rrm.sv
rtl/cmpl/pnf_cmpl.sv
rtl/top/pnf_core.sv
rtl/top/pnf_ring_top.sv
