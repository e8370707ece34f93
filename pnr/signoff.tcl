# Sign-off figures of a routed block, one "name value" line each
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/signoff.txt w]

# Setup and hold at each corner, with the worst path of each. Recovery and
# removal at the asynchronous clears count as setup and hold.
set sta_recovery_removal_checks_enabled 1
foreach corner $::env(CORNERS) {
  puts $out "setup_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $out "hold_$corner [format %.1f [worst_slack -min -corner $corner]]"
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack] 0]
    puts $out "${check}_path_$corner [get_full_name [get_property $path startpoint]]\
      [get_full_name [get_property $path endpoint]]"
  }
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

# Standard cells without fill, decap and tap cells, registers, and macros
# by master
set cells 0
set registers 0
set macros 0
set macro_masters {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    lappend macro_masters [$master getName]
  } elseif {![string match {FILLER*} [$master getName]] && ![string match {DECAP*} [$master getName]]
      && ![string match {TAPCELL*} [$master getName]]} {
    incr cells
    if {[$master isSequential]} {
      incr registers
    }
  }
}
puts $out "cells $cells"
puts $out "registers $registers"
puts $out "macros $macros"
puts $out "macro_masters [join [lsort $macro_masters] ,]"

set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set width [expr {double([$die dx]) / $dbu}]
set height [expr {double([$die dy]) / $dbu}]
puts $out "die_um [format %.2f $width]x[format %.2f $height]"
puts $out "die_area_um2 [format %.1f [expr {$width * $height}]]"
close $out
