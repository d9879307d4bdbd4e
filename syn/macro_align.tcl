# =============================================================================
# macro_align.tcl
# Puts macro pins between the tracks of the via layer
# =============================================================================

# The RAM macros have their signal pins on one edge, 24 nm deep, with supply
# straps of the macro 24 nm behind them. A via dropped onto a pin gets an
# enclosure that reaches those straps, and the router cannot mend the spacing
# faults that follow. Each macro is therefore moved by less than half a track
# so that its pins lie across the tracks of their own layer and midway between
# the tracks of the layer above, where the router enters them from outside.

proc track_positions {block layer axis} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL" || $grid eq ""} {
    error "macro_align: no tracks on [$layer getName]"
  }
  if {$axis eq "x"} {
    return [lsort -integer [$grid getGridX]]
  }
  return [lsort -integer [$grid getGridY]]
}

proc nearest_position {positions value} {
  set best [lindex $positions 0]
  foreach position $positions {
    if {abs($position - $value) < abs($best - $value)} {
      set best $position
    }
  }
  return $best
}

# -----------------------------------------------------------------------------
# Offset of one macro
# -----------------------------------------------------------------------------

# Moves {dx dy} in database units that align the first signal pin of the
# macro, the shorter first
proc pin_offset {block inst} {
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ni {SIGNAL CLOCK}} { continue }
    set pins [$mterm getMPins]
    if {[llength $pins] == 0} { continue }
    set shapes [[lindex $pins 0] getGeometry]
    if {[llength $shapes] == 0} { continue }
    set layer [[lindex $shapes 0] getTechLayer]
    if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} { continue }

    set box [$iterm getBBox]
    set center_x [expr {([$box xMin] + [$box xMax]) / 2}]
    set center_y [expr {([$box yMin] + [$box yMax]) / 2}]
    set above [[$layer getUpperLayer] getUpperLayer]

    # Across the pin's own tracks, between those of the layer above
    if {[$layer getDirection] eq "HORIZONTAL"} {
      set across [track_positions $block $layer y]
      set between [track_positions $block $above x]
      set on_track [expr {[nearest_position $across $center_y] - $center_y}]
      set center_along $center_x
    } else {
      set across [track_positions $block $layer x]
      set between [track_positions $block $above y]
      set on_track [expr {[nearest_position $across $center_x] - $center_x}]
      set center_along $center_y
    }
    set pitch [expr {[lindex $between 1] - [lindex $between 0]}]
    set track [nearest_position $between $center_along]
    set low [expr {$track - $pitch / 2 - $center_along}]
    set high [expr {$track + $pitch / 2 - $center_along}]
    if {abs($high) < abs($low)} {
      lassign [list $high $low] low high
    }

    # Both ways between the tracks, the shorter first
    set moves {}
    foreach off_track [list $low $high] {
      if {[$layer getDirection] eq "HORIZONTAL"} {
        lappend moves [list $off_track $on_track]
      } else {
        lappend moves [list $on_track $off_track]
      }
    }
    return $moves
  }
  return {{0 0}}
}

# -----------------------------------------------------------------------------
# Move every macro
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} { continue }
  set box [$inst getBBox]
  set found 0
  foreach move [pin_offset $block $inst] {
    lassign $move dx dy
    if {[$box xMin] + $dx >= [$core xMin] && [$box xMax] + $dx <= [$core xMax] &&
        [$box yMin] + $dy >= [$core yMin] && [$box yMax] + $dy <= [$core yMax]} {
      set found 1
      break
    }
  }
  if {!$found} {
    error "macro_align: [$inst getName] cannot be aligned inside the core"
  }
  if {$dx == 0 && $dy == 0} { continue }

  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
  puts "macro_align: [$inst getName] moved by $dx $dy"
}

# -----------------------------------------------------------------------------
# Via keep-out behind the pins
# -----------------------------------------------------------------------------

# The router can still drop a via onto the M5 track just inside the pin row,
# where its M4 enclosure meets a supply strap. A V4 blockage from 34 nm to
# 72 nm inside the macro edge covers that track. It starts one cut spacing
# (34 nm) inside the edge, so the via on the track outside stays legal.
set units [$block getDbUnitsPerMicron]
set keepout_near [expr {round(0.034 * $units)}]
set keepout_far  [expr {round(0.072 * $units)}]
set via_layer    [[$block getTech] findLayer V4]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} { continue }
  set box [$inst getBBox]
  set left {}
  set right {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {SIGNAL CLOCK}} { continue }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      lappend left [$pin yMin] [$pin yMax]
    } elseif {[$pin xMax] == [$box xMax]} {
      lappend right [$pin yMin] [$pin yMax]
    }
  }
  if {[llength $left] > 0} {
    set edge [$box xMin]
    odb::dbObstruction_create $block $via_layer \
      [expr {$edge + $keepout_near}] [tcl::mathfunc::min {*}$left] \
      [expr {$edge + $keepout_far}] [tcl::mathfunc::max {*}$left]
    puts "macro_align: V4 keep-out inside the left edge of [$inst getName]"
  }
  if {[llength $right] > 0} {
    set edge [$box xMax]
    odb::dbObstruction_create $block $via_layer \
      [expr {$edge - $keepout_far}] [tcl::mathfunc::min {*}$right] \
      [expr {$edge - $keepout_near}] [tcl::mathfunc::max {*}$right]
    puts "macro_align: V4 keep-out inside the right edge of [$inst getName]"
  }
}
