[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
read_slang pnf_ldpc_soft_grant.sv pnf_ldpc_soft_grant_fv.sv --top pnf_ldpc_soft_grant_fv
prep -top pnf_ldpc_soft_grant_fv
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
opt -full
opt_clean

[files]
rtl/ldpc/pnf_ldpc_soft_grant.sv
dv/formal/pnf_ldpc_soft_grant_fv.sv
