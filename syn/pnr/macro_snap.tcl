# ============================================================================
# macro_snap.tcl
# Macro pin columns set off the vertical tracks
# ============================================================================

# Run after macro placement. The register-file macros have their pins in one
# column at the edge, on the horizontal pin layer, 24 nm wide and 24 nm from
# the macro's own supply stripes. Where a vertical track crosses that column
# the router drops its via onto the pin, and the via's metal comes within
# spacing of the stripe ends, which left hundreds of violations at such a
# column and none at others. Each macro is therefore moved by less than
# one track pitch, so that the first vertical track lies a set distance
# beyond the pin column, and pins are reached by a short stub on their own
# layer.

set block     [ord::get_db_block]
set dbu       [$block getDbUnitsPerMicron]
set clearance [expr {round(0.020 * $dbu)}]
set core      [$block getCoreArea]

# ============================================================================
# Pin column of a macro
# ============================================================================

# Returns the side of the signal pins (1 right, -1 left, 0 neither) and
# their layer
proc pin_column {inst} {
  set box   [$inst getBBox]
  set left  0
  set right 0
  set layer ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    if {$layer eq ""} {
      set layer [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer]
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      incr left
    } elseif {[$pin xMax] == [$box xMax]} {
      incr right
    }
  }
  if {$left == 0 && $right == 0} {
    return [list 0 $layer]
  }
  return [list [expr {$right > $left ? 1 : -1}] $layer]
}

# Origin and pitch of the tracks on the layer above a pin layer, or nothing
# where that layer does not run vertically
proc access_tracks {layer} {
  set tech  [ord::get_db_tech]
  set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  if {$above eq "NULL" || [$above getDirection] ne "VERTICAL"} {
    return {}
  }
  set xs [[[ord::get_db_block] findTrackGrid $above] getGridX]
  return [list [lindex $xs 0] [expr {[lindex $xs 1] - [lindex $xs 0]}]]
}

# ============================================================================
# Moves
# ============================================================================

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  lassign [pin_column $inst] side layer
  if {$side == 0} {
    continue
  }
  set tracks [access_tracks $layer]
  if {![llength $tracks]} {
    continue
  }
  lassign $tracks origin pitch

  set box   [$inst getBBox]
  set edge  [expr {$side > 0 ? [$box xMax] : [$box xMin]}]
  set want  [expr {$edge + $side * $clearance}]
  set shift [expr {-(($want - $origin) % $pitch)}]
  if {$shift < -$pitch / 2} {
    set shift [expr {$shift + $pitch}]
  }
  if {$shift == 0} {
    continue
  }

  # Stay inside the core, moving the other way by one pitch if needed
  if {[$box xMin] + $shift < [$core xMin]} {
    set shift [expr {$shift + $pitch}]
  } elseif {[$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift - $pitch}]
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}

puts "macro_snap: $moved macros moved against the vertical tracks"

# ============================================================================
# Overlap check
# ============================================================================

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set overlaps 0
for {set i 0} {$i < [llength $macros]} {incr i} {
  set a [[lindex $macros $i] getBBox]
  for {set j [expr {$i + 1}]} {$j < [llength $macros]} {incr j} {
    set b [[lindex $macros $j] getBBox]
    if {[$a xMin] < [$b xMax] && [$b xMin] < [$a xMax] && [$a yMin] < [$b yMax] && [$b yMin] < [$a yMax]} {
      incr overlaps
    }
  }
}
if {$overlaps} {
  error "macro_snap: $overlaps pairs of macros overlap after the moves"
}
