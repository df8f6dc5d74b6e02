# REGISTER-FILE PIN ACCESS
# The macro's signal pins are M4 squares at its edge, 0.024 um from the ends
# of its M4 supply rails. A via from M5 onto such a pin leaves an M4 landing
# that reaches the rail or the obstruction behind it, so M5 is blocked over
# each macro and a strip beside it, and the pins are reached along M4.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set margin [ord::microns_to_dbu 0.3]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  odb::dbObstruction_create $block $m5 \
    [expr {[$box xMin] - $margin}] [$box yMin] [expr {[$box xMax] + $margin}] [$box yMax]
}
