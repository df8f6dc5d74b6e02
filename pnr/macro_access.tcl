# REGISTER-FILE PIN ACCESS
# The macro's signal pins are M4 squares at its edge, 0.024 um from the ends
# of its M4 supply rails. A via from M5 onto such a pin leaves an M4 landing
# that reaches the rail or the obstruction behind it, so M5 is blocked along
# both vertical edges of each macro and the pins are reached along M4. The
# blockage keeps its spacing from the M5 supply straps that cross it, since
# the router takes a blockage that touches metal for a short.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set reach [ord::microns_to_dbu 0.3]

# M5 STRAPS
set straps {}
foreach net [$block getNets] {
  if {![$net isSpecial]} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box getTechLayer] eq $m5} {
        lappend straps [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
}

# EDGE BLOCKAGES
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set bottom [$box yMin]
  set top [$box yMax]
  foreach edge [list [$box xMin] [$box xMax]] {
    set left [expr {$edge - $reach}]
    set right [expr {$edge + $reach}]
    set cuts {}
    foreach strap $straps {
      lassign $strap strap_left strap_bottom strap_right strap_top
      set spacing [$m5 getSpacing [expr {$strap_right - $strap_left}] \
                     [expr {$strap_top - $strap_bottom}]]
      set cut_left [expr {$strap_left - $spacing}]
      set cut_right [expr {$strap_right + $spacing}]
      if {$cut_right > $left && $cut_left < $right && $strap_top > $bottom
          && $strap_bottom < $top} {
        lappend cuts [list $cut_left $cut_right]
      }
    }
    set start $left
    foreach cut [lsort -integer -index 0 $cuts] {
      lassign $cut cut_left cut_right
      if {$cut_left > $start} {
        odb::dbObstruction_create $block $m5 $start $bottom $cut_left $top
      }
      set start [expr {max($start, $cut_right)}]
    }
    if {$start < $right} {
      odb::dbObstruction_create $block $m5 $start $bottom $right $top
    }
  }
}
