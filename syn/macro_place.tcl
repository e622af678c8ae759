# Shift each macro so that its pin edge lies between two M5 supply stripe pairs
#
# The RAM macros have every pin on M4 along one edge, some of them level with
# the macro's own M4 supply rails. Where an M5 stripe of the power grid ran
# over or beside that edge, its vias and the stripe itself took the router's
# way into those pins, and it left spacing faults there. We move each macro
# sideways by whole multiples of the common pitch of the vertical tracks and
# the site, so the pins keep their place on the tracks, and by at most half a
# stripe pitch, which the placement halo absorbs.

# Core grid M5 stripes of the platform's power grid, relative to the core's
# left edge, in um: one pair every pitch, from offset to offset + width
set stripe_pitch 5.4
set stripe_offset 0.3
set stripe_width 0.312
# Least distance from the pin edge to a stripe
set pin_clearance 1.0
# Common pitch of M3, M5, M7 and the placement site (36, 48, 64 and 54 nm)
set shift_step 1.728

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]

# The hook runs inside a procedure of the flow, so this one gets its figures
# as arguments
proc pin_edge_clear {edge core_left offset pitch width clearance} {
  set phase [expr {fmod($edge - $core_left - $offset, $pitch)}]
  if {$phase < 0} {
    set phase [expr {$phase + $pitch}]
  }
  return [expr {$phase >= $width + $clearance && $phase <= $pitch - $clearance}]
}

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [expr {[$box xMin] / double($dbu)}]
  set right [expr {[$box xMax] / double($dbu)}]

  # Pin edge: the side nearer the signal pins' centre
  set sum 0.0
  set count 0
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set sum [expr {$sum + ([$pin xMin] + [$pin xMax]) / 2.0 / $dbu}]
    incr count
  }
  if {$count == 0} {
    continue
  }
  set centre [expr {$sum / $count}]
  set edge [expr {abs($centre - $left) < abs($centre - $right) ? $left : $right}]

  # Smallest shift that clears the stripes and stays in the core
  set shift ""
  foreach step {0 1 -1 2 -2 3 -3 4 -4} {
    set delta [expr {$step * $shift_step}]
    if {$left + $delta < $core_left || $right + $delta > $core_right} {
      continue
    }
    if {[pin_edge_clear [expr {$edge + $delta}] $core_left $stripe_offset $stripe_pitch \
        $stripe_width $pin_clearance]} {
      set shift $delta
      break
    }
  }
  if {$shift eq ""} {
    error "macro [$inst getName]: no shift clears its pin edge of the M5 stripes"
  }
  if {$shift != 0} {
    set location [$inst getLocation]
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[lindex $location 0] + round($shift * $dbu)}] [lindex $location 1]
    $inst setPlacementStatus $status
    incr moved
  }
  puts [format "macro %s: pin edge at %.3f um, shifted by %.3f um" [$inst getName] $edge $shift]
}
puts "macros shifted off the M5 stripes: $moved"
