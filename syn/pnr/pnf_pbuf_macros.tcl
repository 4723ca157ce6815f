# The two page buffers stand in columns of three macros at the left and right core edges, turned
# so that the pin edge of every macro faces the logic between the columns. The three macros of a
# buffer share their write data and address, and in a column each bit's pins line up.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [ord::get_db_core]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

# gaps in microns
set edge_gap 2.0
set row_gap 4.0

set placed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {g_buf\\?\[([0-9]+)\\?\].*g_row\\?\[([0-9]+)\\?\]} $name -> buffer row] } {
    error "pbuf macros: no buffer and row in $name"
  }
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set y [expr {$core_ly + $edge_gap + $row * ($height + $row_gap)}]
  if { $y + $height > $core_uy - $edge_gap } {
    error "pbuf macros: core is [expr {$core_uy - $core_ly}] um high, too low for row $row"
  }

  # the macro's pins are on its left edge in R0
  if { $buffer == 0 } {
    set x [expr {$core_lx + $edge_gap}]
    set orientation MY
  } else {
    set x [expr {$core_ux - $edge_gap - $width}]
    set orientation R0
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  incr placed
}

if { $placed != 6 } {
  error "pbuf macros: placed $placed macros, expected 6"
}
