[tasks]
bounded
deep
cover

[options]
bounded: mode bmc
bounded: depth 20
deep: mode bmc
deep: depth 25
cover: mode cover
cover: depth 24

[engines]
bounded: abc bmc3
deep: abc bmc3
cover: smtbmc yices

[script]
read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched_commit.sv pnf_sched_retire.sv pnf_sched.sv pnf_sched_wide_fv.sv --top pnf_sched_wide_fv
prep -top pnf_sched_wide_fv
async2sync
sim -clock clk -n 1 -w
opt -full
opt_clean

[files]
rtl/common/pnf_pkg.sv
rtl/sched/pnf_sched_pkg.sv
dv/formal/pnf_ram_1r1w_free.sv
rtl/sched/pnf_sched_rr.sv
rtl/sched/pnf_sched_table.sv
rtl/sched/pnf_sched_event.sv
rtl/sched/pnf_sched_pick.sv
rtl/sched/pnf_sched_lun.sv
rtl/sched/pnf_sched_chan.sv
rtl/sched/pnf_sched_commit.sv
rtl/sched/pnf_sched_retire.sv
rtl/sched/pnf_sched.sv
dv/formal/pnf_sched_wide_fv.sv
