[tasks]
dispatch
retire
pick
live
cover

[options]
dispatch: mode prove
retire: mode prove
retire: depth 8
pick: mode prove
pick: depth 8
live: mode prove
live: depth 17
cover: mode cover
cover: depth 34

[engines]
# sby runs pdr with -l, whose anytime schedule moves between outputs on wall-clock slices, so
# the run time of one netlist varied from 2 minutes to past an hour; -l given again turns it off
dispatch: abc pdr -l
retire: smtbmc yices
pick: smtbmc yices
live: smtbmc yices
cover: smtbmc yices

[script]
dispatch: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched_commit.sv pnf_sched_retire.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_RETIRE=0 -G CHECK_PICK=0 -G CHECK_LIVE=0 -G CHECK_STATE=0
retire: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched_commit.sv pnf_sched_retire.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_DISPATCH=0 -G CHECK_PICK=0 -G CHECK_LIVE=0
pick: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched_commit.sv pnf_sched_retire.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_DISPATCH=0 -G CHECK_RETIRE=0 -G CHECK_LIVE=0
live: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched_commit.sv pnf_sched_retire.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_DISPATCH=0 -G CHECK_RETIRE=0 -G LIVE_CLOCKS=16 -G ASSUME_STATE=1
cover: read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_ram_1r1w_free.sv pnf_sched_rr.sv pnf_sched_table.sv pnf_sched_event.sv pnf_sched_pick.sv pnf_sched_lun.sv pnf_sched_chan.sv pnf_sched_commit.sv pnf_sched_retire.sv pnf_sched.sv pnf_sched_fv.sv --top pnf_sched_fv -G CHECK_STATE=0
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
rtl/sched/pnf_sched_commit.sv
rtl/sched/pnf_sched_retire.sv
rtl/sched/pnf_sched.sv
dv/formal/pnf_sched_fv.sv
