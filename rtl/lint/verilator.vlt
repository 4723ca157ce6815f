`verilator_config

// the package serves both builds, so each build leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*pnf_pkg.sv"
