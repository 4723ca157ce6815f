rtl/common/pnf_ram_1p_macro.sv
rtl/common/pnf_ram_1r1w_macro.sv
syn/macros/fakeram7_256x256.sv
syn/macros/fakeram7_256x32.sv
syn/macros/fakeregfile_128x64.sv
