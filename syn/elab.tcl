set filelist [lindex $argv 0]
set top [lindex $argv 1]
set dump [lindex $argv 2]
set names [lrange $argv 3 end]

# NAME=VALUE sets a parameter of the top, any other name is a black box
set options [list -f $filelist --top $top]
foreach name $names {
  if {[string first "=" $name] >= 0} {
    lappend options -G $name
  } else {
    lappend options --blackboxed-module $name
  }
}
yosys read_slang {*}$options
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys write_rtlil $dump
