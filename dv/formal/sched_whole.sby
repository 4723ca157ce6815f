[tasks]
bmc
dispatch
retire
pick
cover

[options]
bmc: mode bmc
bmc: depth 20
dispatch: mode prove
retire: mode prove
pick: mode prove
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc yices
dispatch: abc pdr
retire: abc pdr
pick: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv
dispatch: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_RETIRE=0 -G CHECK_PICK=0
retire: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_DISPATCH=0 -G CHECK_PICK=0
pick: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_DISPATCH=0 -G CHECK_RETIRE=0
cover: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv
prep -top pnf_sched_fv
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
rtl/sched/pnf_sched.sv
dv/formal/pnf_sched_fv.sv
