# Continuation RAMs of the full-size chain step, face to face across a channel

# The pins lie on the left edge of an unturned RAM, so the left RAM is
# mirrored and both pin rows face the channel, which holds the step. Rows of
# cells above and below the RAMs take the buffers to the ports.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set center_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]

set rams [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [regexp \
      {^g_epoch\\?\[([0-9]+)\\?\]\.u_continuation\.g_macro\.u_macro$} [$inst getName] -> epoch]} {
    dict set rams $epoch $inst
  }
}
if {[dict size $rams] != 2} {
  error "chain step macros: [dict size $rams] continuation RAMs found, 2 expected"
}

set master [[dict get $rams 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 60.0
set y [expr {$center_y - $height / 2.0}]

foreach epoch {0 1} {
  if {$epoch == 0} {
    set x [expr {$center_x - $channel / 2.0 - $halo_x - $width}]
    set turn MY
  } else {
    set x [expr {$center_x + $channel / 2.0 + $halo_x}]
    set turn R0
  }
  set inst [dict get $rams $epoch]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $turn
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  puts [format "continuation RAM epoch %d %s at %.3f %.3f to %.3f %.3f" $epoch $turn \
    [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
    [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}]]
}
