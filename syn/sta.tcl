set top $::env(SYN_TOP)
set build $::env(SYN_BUILD)
set sdc [file join [file dirname [file normalize [info script]]] pnf.sdc]

set netlists {}
if {[info exists ::env(SYN_NETLISTS)]} {
  set netlists $::env(SYN_NETLISTS)
}
set libs [glob $build/lib/*.lib]
foreach netlist $netlists {
  lappend libs {*}[glob -nocomplain [file dirname $netlist]/lib/rams.lib]
}

foreach lib [lsort -unique $libs] {
  read_liberty $lib
}
foreach netlist $netlists {
  read_verilog $netlist
}
read_verilog $build/$top.v
link_design $top
read_sdc $sdc

proc path_line {path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set depth [expr {[llength [get_property $path_end points]] / 2}]
  return [format "%.1f %s -> %s (%d stages)" [get_property $path_end slack] $start $end $depth]
}

# summary
set summary [open $build/summary.txt a]
puts $summary [format "wns_ps: %.1f" [sta::worst_slack -max]]
puts $summary [format "tns_ps: %.1f" [sta::total_negative_slack -max]]
puts $summary [format "hold_ps: %.1f" [sta::worst_slack -min]]
foreach group {reg2reg in2reg reg2out in2out} {
  set paths [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
  if {[llength $paths] > 0} {
    puts $summary "$group: [path_line [lindex $paths 0]]"
  }
}
close $summary

# worst paths in full and one line for each failing endpoint
report_checks -path_delay max -fields {fanout net} -digits 1 > $build/worst_path.txt
set failing [open $build/failing.txt w]
set listed {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
                    -unique_paths_to_endpoint -slack_max 0 -sort_by_slack] {
  set end [get_full_name [get_property $path_end endpoint]]
  if {![dict exists $listed $end]} {
    dict set listed $end 1
    puts $failing [path_line $path_end]
  }
}
close $failing
