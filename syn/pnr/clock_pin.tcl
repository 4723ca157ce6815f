# The clock root is routed with double spacing (CTS_NDR), so a pin one track beside the clock pin
# leaves a spacing fault at the die edge. Pins within two tracks of it move to the nearest free
# track of the same edge and layer.
proc pnf_pin_centre { bterm } {
  set box [lindex [[lindex [$bterm getBPins] 0] getBoxes] 0]
  return [list [$box getTechLayer] [expr {([$box xMin] + [$box xMax]) / 2}] \
    [expr {([$box yMin] + [$box yMax]) / 2}] [expr {[$box xMax] - [$box xMin]}] \
    [expr {[$box yMax] - [$box yMin]}]]
}

proc pnf_clear_clock_pin { clock } {
  set block [ord::get_db_block]
  set clk [$block findBTerm $clock]
  if { $clk eq "NULL" } {
    error "clock_pin: no port $clock"
  }
  lassign [pnf_pin_centre $clk] layer cx cy
  set die [$block getDieArea]
  set pitch [$layer getPitch]
  # pins along the bottom or top edge move in x, pins along the left or right edge in y
  if { $cy - [$die yMin] < $pitch || [$die yMax] - $cy < $pitch } {
    set axis x
    set lo [$die xMin]
    set hi [$die xMax]
    set at $cx
    set edge $cy
  } else {
    set axis y
    set lo [$die yMin]
    set hi [$die yMax]
    set at $cy
    set edge $cx
  }
  set taken {}
  set close {}
  foreach bterm [$block getBTerms] {
    if { [$bterm getName] eq $clock || [llength [$bterm getBPins]] == 0 } {
      continue
    }
    lassign [pnf_pin_centre $bterm] l x y
    if { [$l getName] ne [$layer getName] } {
      continue
    }
    if { $axis eq "x" } {
      if { $y != $edge } { continue }
      set pos $x
    } else {
      if { $x != $edge } { continue }
      set pos $y
    }
    lappend taken $pos
    if { abs($pos - $at) < 2 * $pitch } {
      lappend close $bterm
    }
  }
  set dbu [$block getDbUnitsPerMicron]
  foreach bterm $close {
    set slot ""
    for { set k 2 } { $slot eq "" } { incr k } {
      if { $at - $k * $pitch < $lo + 10 * $pitch && $at + $k * $pitch > $hi - 10 * $pitch } {
        error "clock_pin: no free track on the clock pin's edge for [$bterm getName]"
      }
      foreach pos [list [expr {$at - $k * $pitch}] [expr {$at + $k * $pitch}]] {
        if { $pos >= $lo + 10 * $pitch && $pos <= $hi - 10 * $pitch && [lsearch -exact $taken $pos] < 0 } {
          set slot $pos
          break
        }
      }
    }
    lassign [pnf_pin_centre $bterm] l x y w h
    set old [expr {$axis eq "x" ? $x : $y}]
    if { $axis eq "x" } { set x $slot } else { set y $slot }
    place_pin -pin_name [$bterm getName] -layer [$l getName] \
      -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -pin_size [list [expr {double($w) / $dbu}] [expr {double($h) / $dbu}]]
    lassign [pnf_pin_centre $bterm] l nx ny
    if { ($axis eq "x" && $nx != $slot) || ($axis eq "y" && $ny != $slot) } {
      error "clock_pin: [$bterm getName] is at ($nx, $ny), not at $slot"
    }
    set taken [lsearch -all -inline -not -exact $taken $old]
    lappend taken $slot
    puts "clock_pin: moved [$bterm getName] from $old to $slot on [$l getName]"
  }
}

pnf_clear_clock_pin clk
