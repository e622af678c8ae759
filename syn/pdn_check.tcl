# Stop the flow when the power grid puts metal next to a macro's pin edge
#
# Any supply wire or via on M4 or M5 within the band along the pin edge of a
# macro (band_margin on either side of the edge, over the height of its pins)
# is listed, and the flow fails here rather than at the router.

set band_margin 0.9
set checked_layers {M4 M5}

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set margin [expr {round($band_margin * $dbu)}]

# Pin bands, one per macro: x_low x_high y_low y_high name
set bands {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set sum 0.0
  set count 0
  set pin_low ""
  set pin_high ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set sum [expr {$sum + ([$pin xMin] + [$pin xMax]) / 2.0}]
    incr count
    if {$pin_low eq "" || [$pin yMin] < $pin_low} { set pin_low [$pin yMin] }
    if {$pin_high eq "" || [$pin yMax] > $pin_high} { set pin_high [$pin yMax] }
  }
  if {$count == 0} {
    continue
  }
  set centre [expr {$sum / $count}]
  set edge [expr {abs($centre - [$box xMin]) < abs($centre - [$box xMax]) ? [$box xMin] : [$box xMax]}]
  lappend bands [list [expr {$edge - $margin}] [expr {$edge + $margin}] \
    [expr {$pin_low - $margin}] [expr {$pin_high + $margin}] [$inst getName]]
}

proc shape_layers {sbox} {
  if {![$sbox isVia]} {
    return [list [[$sbox getTechLayer] getName]]
  }
  set via [$sbox getBlockVia]
  if {$via eq "NULL" || $via eq ""} {
    set via [$sbox getTechVia]
  }
  return [list [[$via getBottomLayer] getName] [[$via getTopLayer] getName]]
}

set faults 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      set x_low [$sbox xMin]
      set x_high [$sbox xMax]
      set y_low [$sbox yMin]
      set y_high [$sbox yMax]
      foreach band $bands {
        lassign $band band_x_low band_x_high band_y_low band_y_high name
        if {$x_high <= $band_x_low || $x_low >= $band_x_high || $y_high <= $band_y_low || $y_low >= $band_y_high} {
          continue
        }
        set layers [shape_layers $sbox]
        if {[llength [lsearch -all -inline -exact $checked_layers [lindex $layers 0]]]
            || [llength [lsearch -all -inline -exact $checked_layers [lindex $layers end]]]} {
          incr faults
          if {$faults <= 20} {
            puts [format "supply shape on %s at (%.3f %.3f) (%.3f %.3f) by the pins of %s" [join $layers -] \
              [expr {$x_low / double($dbu)}] [expr {$y_low / double($dbu)}] \
              [expr {$x_high / double($dbu)}] [expr {$y_high / double($dbu)}] $name]
          }
        }
      }
    }
  }
}
puts "supply shapes by macro pin edges: $faults in [llength $bands] macros"
if {$faults > 0} {
  error "the power grid reaches the pin edge of a macro"
}
