# Continuation RAMs of the chain resolver, placed round the core centre

# Each lane's step drives the address of its own two RAMs and, in a
# continued flow's handover, of another lane's, all in one cycle. The macro
# placer alone put one lane's two RAMs over 1 mm apart, so we place each
# lane's pair face to face across a channel, with both channels at the centre.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set center_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]

# Lane and epoch of each continuation RAM
set rams [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [regexp \
      {^g_lane\\?\[([0-9]+)\\?\]\.u_lane\.u_step\.g_epoch\\?\[([0-9]+)\\?\]\.u_continuation\.g_macro\.u_macro$} \
      [$inst getName] -> lane epoch]} {
    dict set rams $lane $epoch $inst
  }
}
if {[dict size $rams] != 4} {
  error "chain resolver macros: [dict size $rams] lanes of continuation RAMs found, 4 expected"
}
foreach lane [dict keys $rams] {
  if {[dict size [dict get $rams $lane]] != 2} {
    error "chain resolver macros: lane $lane has [dict size [dict get $rams $lane]] continuation RAMs, 2 expected"
  }
}

# The pins lie on the left edge of an unturned RAM, so the RAMs are only
# mirrored, never turned, to keep the pins on their horizontal tracks. The
# channel holds a lane's step and its share of the handover. A gap of three
# halos between neighbours leaves the cells a way round each corner.
set master [[dict get $rams 0 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap [expr {3 * max($halo_x, $halo_y)}]
set channel 60.0
set pair_width [expr {2 * $width + $channel}]

# Lanes 0 and 1 at the left channel, 3 and 2 at the right one, low and high
set ::macro_channel_blockages {}
foreach {lane pair level} {0 0 0 1 0 1 3 1 0 2 1 1} {
  set left [expr {$center_x - $gap / 2.0 - $pair_width + $pair * ($pair_width + $gap)}]
  set y [expr {$level == 0 ? $center_y - $gap / 2.0 - $height : $center_y + $gap / 2.0}]
  foreach epoch {0 1} {
    if {$epoch == 0} {
      set x $left
      set turn MY
    } else {
      set x [expr {$left + $width + $channel}]
      set turn R0
    }
    set inst [dict get $rams $lane $epoch]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $turn
    $inst setPlacementStatus FIRM
    set box [$inst getBBox]
    puts [format "continuation RAM lane %d epoch %d %s at %.3f %.3f to %.3f %.3f" $lane $epoch $turn \
      [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
      [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}]]
  }
}

# Channels, closed to the macro placer. In the first trial it filled them
# with lookup and range RAMs, which covered the continuation RAMs' pins.
foreach pair {0 1} {
  set left [expr {$center_x - $gap / 2.0 - $pair_width + $pair * ($pair_width + $gap) + $width}]
  set bottom [expr {$center_y - $gap / 2.0 - $height}]
  set top [expr {$center_y + $gap / 2.0 + $height}]
  lappend ::macro_channel_blockages [odb::dbBlockage_create $block \
    [expr {round($left * $dbu)}] [expr {round($bottom * $dbu)}] \
    [expr {round(($left + $channel) * $dbu)}] [expr {round($top * $dbu)}]]
}
