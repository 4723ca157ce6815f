[tasks]
banks
transfers
cover

[options]
banks: mode prove
banks: depth 3
transfers: mode prove
cover: mode cover
cover: depth 280

[engines]
# -l given again turns off the anytime schedule that sby sets for pdr, which moves between
# outputs on wall-clock slices and so makes the run time vary from run to run
banks: smtbmc yices
transfers: abc pdr -l
cover: smtbmc yices

[script]
banks: read_slang pnf_pkg.sv pnf_seq_default_pkg.sv pnf_cfg_pkg.sv pnf_ram_1p_free.sv pnf_ram_1r1w_free.sv pnf_cfg_chan.sv pnf_cfg.sv pnf_cfg_epoch_fv.sv --top pnf_cfg_epoch_fv -G CHECK_TRANSFERS=0
transfers: read_slang pnf_pkg.sv pnf_seq_default_pkg.sv pnf_cfg_pkg.sv pnf_ram_1p_free.sv pnf_ram_1r1w_free.sv pnf_cfg_chan.sv pnf_cfg.sv pnf_cfg_epoch_fv.sv --top pnf_cfg_epoch_fv -G CHECK_BANKS=0
cover: read_slang pnf_pkg.sv pnf_seq_default_pkg.sv pnf_cfg_pkg.sv pnf_ram_1p_free.sv pnf_ram_1r1w_free.sv pnf_cfg_chan.sv pnf_cfg.sv pnf_cfg_epoch_fv.sv --top pnf_cfg_epoch_fv
prep -top pnf_cfg_epoch_fv
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
opt -full
opt_clean

[files]
rtl/common/pnf_pkg.sv
rtl/common/pnf_seq_default_pkg.sv
rtl/cfg/pnf_cfg_pkg.sv
dv/formal/pnf_ram_1p_free.sv
dv/formal/pnf_ram_1r1w_free.sv
rtl/cfg/pnf_cfg_chan.sv
rtl/cfg/pnf_cfg.sv
dv/formal/pnf_cfg_epoch_fv.sv
