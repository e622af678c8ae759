# Shift the macros clear of the M5 supply stripes and the pins off the tracks
#
# The RAM macros have every pin on M4 along one edge, some of them level with
# the macro's own M4 supply rails. We keep the M5 stripes, and the vias they
# drop onto the macro's rails, at least a micron away from every pin edge, so
# the tracks in front of the pins are the router's alone. The macro placer
# puts some macros back to back, so macros that abut side by side move as one
# group, by whole multiples of the common pitch of the vertical tracks and
# the site. A last move of under half a track then centres the pins between
# two M5 tracks.

# Core grid M5 stripes of the platform's power grid, relative to the core's
# left edge, in um: one pair every pitch, from offset to offset + width
set stripe_pitch 5.4
set stripe_offset 0.3
set stripe_width 0.312
# Least distance from a pin edge to a stripe
set pin_clearance 1.0
# Common pitch of M3, M5, M7 and the placement site (36, 48, 64 and 54 nm)
set shift_step 1.728
set max_steps 3
# Macros closer than this side by side, with rows of their own in common,
# move together
set abut_gap 2.0
# Least gap left to a macro of another group, or the gap it had if smaller
set least_gap 6.0

set block [ord::get_db_block]
set dbu [$block getDefUnits]
# M5 tracks of the platform, in database units
set m5_track_offset [expr {round(0.012 * $dbu)}]
set m5_track_pitch [expr {round(0.048 * $dbu)}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]

# The hook runs inside a procedure of the flow, so these get their figures
# as arguments
proc pin_edge_clear {edge core_left offset pitch width clearance} {
  set phase [expr {fmod($edge - $core_left - $offset, $pitch)}]
  if {$phase < 0} {
    set phase [expr {$phase + $pitch}]
  }
  return [expr {$phase >= $width + $clearance && $phase <= $pitch - $clearance}]
}

proc x_gap {a b} {
  lassign $a left_a right_a
  lassign $b left_b right_b
  return [expr {max($left_a, $left_b) - min($right_a, $right_b)}]
}

proc rows_shared {a b} {
  lassign $a - - bottom_a top_a
  lassign $b - - bottom_b top_b
  return [expr {min($top_a, $top_b) > max($bottom_a, $bottom_b)}]
}

# Each macro: instance, left, right, bottom, top, pin edge (um)
set macros {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [expr {[$box xMin] / double($dbu)}]
  set right [expr {[$box xMax] / double($dbu)}]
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
  lappend macros [list $inst $left $right [expr {[$box yMin] / double($dbu)}] \
    [expr {[$box yMax] / double($dbu)}] $edge]
}

# Groups of macros that abut side by side
set count [llength $macros]
for {set i 0} {$i < $count} {incr i} {
  set group($i) $i
}
for {set i 0} {$i < $count} {incr i} {
  for {set j [expr {$i + 1}]} {$j < $count} {incr j} {
    set a [lrange [lindex $macros $i] 1 4]
    set b [lrange [lindex $macros $j] 1 4]
    if {[rows_shared $a $b] && [x_gap $a $b] < $abut_gap} {
      set old $group($j)
      set new $group($i)
      for {set k 0} {$k < $count} {incr k} {
        if {$group($k) == $old} {
          set group($k) $new
        }
      }
    }
  }
}

# Per group, the smallest shift that clears every pin edge, stays in the
# core and keeps its distance from the other macros
set moved 0
foreach leader [lsort -unique [lmap {key value} [array get group] {set value}]] {
  set members {}
  for {set k 0} {$k < $count} {incr k} {
    if {$group($k) == $leader} {
      lappend members $k
    }
  }
  set shift ""
  for {set step 0} {$step <= $max_steps && $shift eq ""} {incr step} {
    foreach sign [expr {$step == 0 ? {1} : {1 -1}}] {
      set delta [expr {$sign * $step * $shift_step}]
      set fits 1
      foreach k $members {
        lassign [lindex $macros $k] - left right bottom top edge
        set moved_box [list [expr {$left + $delta}] [expr {$right + $delta}] $bottom $top]
        if {[lindex $moved_box 0] < $core_left || [lindex $moved_box 1] > $core_right
            || ![pin_edge_clear [expr {$edge + $delta}] $core_left $stripe_offset $stripe_pitch \
                   $stripe_width $pin_clearance]} {
          set fits 0
          break
        }
        for {set other 0} {$other < $count} {incr other} {
          if {$group($other) == $leader} {
            continue
          }
          set other_box [lrange [lindex $macros $other] 1 4]
          if {![rows_shared $moved_box $other_box]} {
            continue
          }
          set gap_before [x_gap [list $left $right $bottom $top] $other_box]
          if {[x_gap $moved_box $other_box] < min($gap_before, $least_gap)} {
            set fits 0
            break
          }
        }
        if {!$fits} {
          break
        }
      }
      if {$fits} {
        set shift $delta
        break
      }
    }
  }
  set names [lmap k $members {[lindex [lindex $macros $k] 0] getName}]
  if {$shift eq ""} {
    error "no shift clears the pin edges of [join $names {, }] of the M5 stripes"
  }

  # Move the group and keep the figures of the others up to date
  foreach k $members {
    set macro [lindex $macros $k]
    lassign $macro inst left right bottom top edge
    if {$shift != 0} {
      set location [$inst getLocation]
      set status [$inst getPlacementStatus]
      $inst setPlacementStatus PLACED
      $inst setLocation [expr {[lindex $location 0] + round($shift * $dbu)}] [lindex $location 1]
      $inst setPlacementStatus $status
      incr moved
    }
    lset macros $k [list $inst [expr {$left + $shift}] [expr {$right + $shift}] $bottom $top \
      [expr {$edge + $shift}]]
    puts [format "macro %s: pin edge at %.3f um, shifted by %.3f um" [$inst getName] $edge $shift]
  }
}
puts "macros shifted off the M5 stripes: $moved"

# Centre every pin between two M5 tracks. Where a track crossed a pin, the
# router could place the pin's via on it, and the via's M4 cover came within
# spacing of the rail beside the pin; with no track over the pin it comes in
# on M4 and drops to M5 outside the macro. The move is under half a track.
foreach macro $macros {
  set inst [lindex $macro 0]
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      break
    }
  }
  set centre [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set delta [expr {$m5_track_pitch / 2 - ($centre - $m5_track_offset) % $m5_track_pitch}]
  if {$delta != 0} {
    set location [$inst getLocation]
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[lindex $location 0] + $delta}] [lindex $location 1]
    $inst setPlacementStatus $status
  }
  puts "macro [$inst getName]: pins centred between M5 tracks, moved by $delta dbu"
}
