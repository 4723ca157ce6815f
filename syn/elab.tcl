set filelist [lindex $argv 0]
set top [lindex $argv 1]
set dump [lindex $argv 2]
set blackboxes [lrange $argv 3 end]

set options [list -f $filelist --top $top]
foreach module $blackboxes {
  lappend options --blackboxed-module $module
}
yosys read_slang {*}$options
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys write_rtlil $dump
