[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang pnf_pkg.sv pnf_sched_pkg.sv pnf_sched_table.sv pnf_sched_table_fv.sv --top pnf_sched_table_fv
prep -top pnf_sched_table_fv
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
opt -full
opt_clean

[files]
rtl/common/pnf_pkg.sv
rtl/sched/pnf_sched_pkg.sv
rtl/sched/pnf_sched_table.sv
dv/formal/pnf_sched_table_fv.sv
