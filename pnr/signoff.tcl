# Sign-off figures of a routed block, one "name value" line each
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/signoff.txt w]

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  puts $out "setup_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $out "hold_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $out "unrouted_nets $unrouted"

# Standard cells without fill, decap and tap cells, and macros
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![string match {FILLER*} [$master getName]] && ![string match {DECAP*} [$master getName]]
      && ![string match {TAPCELL*} [$master getName]]} {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set width [expr {double([$die dx]) / $dbu}]
set height [expr {double([$die dy]) / $dbu}]
puts $out "die_um [format %.2f $width]x[format %.2f $height]"
puts $out "die_area_um2 [format %.1f [expr {$width * $height}]]"
close $out
