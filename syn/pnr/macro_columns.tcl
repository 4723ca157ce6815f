# Macros stand in two columns at the left and right core edges, turned so that the pin edge of
# every macro faces the logic between the columns. Macros are taken in name order, the first
# PNR_MACRO_ROWS into the left column from the bottom and the rest into the right one. Macros of
# one RAM share their write data and address, and in a column each bit's pins line up.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [ord::get_db_core]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
set rows $::env(PNR_MACRO_ROWS)
set expected $::env(PNR_MACRO_COUNT)

# gaps in microns
set edge_gap 2.0
set row_gap 4.0

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
if { [llength $macros] != $expected } {
  error "macro columns: found [llength $macros] macros, expected $expected"
}

set index 0
foreach entry [lsort -dictionary -index 0 $macros] {
  set name [lindex $entry 0]
  set master [[lindex $entry 1] getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set y [expr {$core_ly + $edge_gap + $row * ($height + $row_gap)}]
  if { $column > 1 } {
    error "macro columns: $expected macros do not fit two columns of $rows"
  }
  if { $y + $height > $core_uy - $edge_gap } {
    error "macro columns: core is [expr {$core_uy - $core_ly}] um high, too low for row $row"
  }

  # the macro's pins are on its left edge in R0
  if { $column == 0 } {
    set x [expr {$core_lx + $edge_gap}]
    set orientation MY
  } else {
    set x [expr {$core_ux - $edge_gap - $width}]
    set orientation R0
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  incr index
}
