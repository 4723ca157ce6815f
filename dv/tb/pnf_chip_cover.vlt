`verilator_config

// The chip builds leave out the line and branch points of these files, because their unit
// suites hit every point that the chip tests hit. A file with lines that only the chip tests
// reach must not be listed. Cover points stay on in every file.
coverage_off -file "*rtl/bch/pnf_bch_dec_bm.sv"
coverage_off -file "*rtl/bch/pnf_bch_dec_chien.sv"
coverage_off -file "*rtl/bch/pnf_bch_dec_fix.sv"
coverage_off -file "*rtl/bch/pnf_bch_dec_pool.sv"
coverage_off -file "*rtl/bch/pnf_bch_dec_syn.sv"
coverage_off -file "*rtl/bch/pnf_bch_enc_core.sv"
coverage_off -file "*rtl/bch/pnf_bch_enc_mul.sv"
coverage_off -file "*rtl/bch/pnf_bch_enc_pool.sv"
coverage_off -file "*rtl/bch/pnf_bch_enc_stage.sv"
coverage_off -file "*rtl/cfg/pnf_cfg.sv"
coverage_off -file "*rtl/chan/pnf_pbuf.sv"
coverage_off -file "*rtl/chan/pnf_phy_if.sv"
coverage_off -file "*rtl/chan/pnf_scram.sv"
coverage_off -file "*rtl/chan/pnf_seq.sv"
coverage_off -file "*rtl/chan/pnf_seq_ctx.sv"
coverage_off -file "*rtl/chan/pnf_seq_dp.sv"
coverage_off -file "*rtl/chan/pnf_seq_rr.sv"
coverage_off -file "*rtl/cmpl/pnf_cmpl.sv"
coverage_off -file "*rtl/common/pnf_ram_1p.sv"
coverage_off -file "*rtl/common/pnf_ram_1p_macro.sv"
coverage_off -file "*rtl/common/pnf_ram_1r1w.sv"
coverage_off -file "*rtl/common/pnf_ram_1r1w_macro.sv"
coverage_off -file "*rtl/dmover/pnf_axi_master.sv"
coverage_off -file "*rtl/dmover/pnf_dmover_age.sv"
coverage_off -file "*rtl/dmover/pnf_dmover_arb.sv"
coverage_off -file "*rtl/dmover/pnf_dmover_buf.sv"
coverage_off -file "*rtl/dmover/pnf_dmover_fifo.sv"
coverage_off -file "*rtl/dmover/pnf_dmover_merge.sv"
coverage_off -file "*rtl/dmover/pnf_dmover_rd.sv"
coverage_off -file "*rtl/dmover/pnf_dmover_wr.sv"
coverage_off -file "*rtl/fe/pnf_fe.sv"
coverage_off -file "*rtl/fe/pnf_ring_if.sv"
coverage_off -file "*rtl/fe/pnf_stream_if.sv"
coverage_off -file "*rtl/fe/pnf_stream_rdata.sv"
coverage_off -file "*rtl/fe/pnf_stream_wdata.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_cnu.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_core.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_fill.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_llr.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_pool.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_rd.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_rot.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_soft.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_store.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_dec_wb.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_enc.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_soft.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_soft_comb.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_soft_grant.sv"
coverage_off -file "*rtl/ldpc/pnf_ldpc_soft_load.sv"
coverage_off -file "*rtl/rrm/pnf_rrm.sv"
coverage_off -file "*rtl/sched/pnf_sched.sv"
coverage_off -file "*rtl/sched/pnf_sched_chan.sv"
coverage_off -file "*rtl/sched/pnf_sched_commit.sv"
coverage_off -file "*rtl/sched/pnf_sched_event.sv"
coverage_off -file "*rtl/sched/pnf_sched_pick.sv"
coverage_off -file "*rtl/sched/pnf_sched_rr.sv"
coverage_off -file "*rtl/sched/pnf_sched_table.sv"

// checkers and testbench, never counted
coverage_off -file "*rtl/*_chk.sv"
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*dv/refmodel/*"
coverage_off -file "*dv/unit/*"
