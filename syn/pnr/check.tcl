# run through the flow's run target, so that the flow's variables and corners apply
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures {}
set out [open $::env(PNR_CHECK_FILE) w]

proc result {name value} {
  puts $::out "$name: $value"
  puts "$name: $value"
}

# standard cells, area and utilization
set block [ord::get_db_block]
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
result cells $cells
result area_um2 [format %.1f $area]
result utilization_pct [format %.1f [expr {100.0 * $area / $core_area}]]

# every signal net with two or more pins carries wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
result unrouted_nets $unrouted
if {$unrouted != 0} {
  lappend failures "$unrouted unrouted nets"
}

# router violations and wire length, from the last iteration of the detailed router
set log_file $::env(LOG_DIR)/5_2_route.log
set violations ""
set wirelength ""
if {[file exists $log_file]} {
  set log [open $log_file]
  foreach line [split [read $log] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line -> violations
    regexp {Total wire length = ([0-9.]+) um} $line -> wirelength
  }
  close $log
}
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set listed 0
if {[file exists $drc_file]} {
  set report [open $drc_file]
  set listed [regexp -all -line {^\s*violation type} [read $report]]
  close $report
} else {
  lappend failures "no $drc_file"
}
if {$violations eq "" || $wirelength eq ""} {
  lappend failures "no violation count or wire length in $log_file"
  set violations unknown
} elseif {$violations != 0 || $listed != 0} {
  lappend failures "$violations router violations"
}
result drc_violations $violations
result wirelength_um $wirelength

# worst slack per corner, after extraction
# The setup and hold figures include the recovery and removal checks of rst_n, which are also
# given alone. A unit without them has lost its reset timing, so it fails.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [format %.1f [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]]
    result ${check}_${corner}_ps $slack
    if {$slack < 0} {
      lappend failures "$check slack $slack ps at $corner"
    }
  }
  foreach {check min_max} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $min_max -scenes $scene \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      result ${check}_${corner}_ps none
      lappend failures "no $check check at $corner"
      continue
    }
    set slack [format %.1f [sta::time_sta_ui [[lindex $ends 0] slack]]]
    result ${check}_${corner}_ps $slack
    if {$slack < 0} {
      lappend failures "$check slack $slack ps at $corner"
    }
  }
}

# run.sh passes a unit only on this line, so a check that stops early fails the unit
if {[llength $failures] > 0} {
  result status "fail ([join $failures {, }])"
} else {
  result status pass
}
close $out
