# timing and route figures of the finished layout, one file per figure group
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  foreach corner $::env(CORNERS) {
    read_spef -corner $corner $spef
  }
  set parasitics "extracted"
} else {
  estimate_parasitics -global_routing
  set parasitics "global route"
}

set reports $::env(REPORTS_DIR)
set out [open $reports/pnr_figures.txt w]
puts $out "parasitics $parasitics"

# slack by corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -corner $corner -$check]
    puts $out [format "slack %s %s %.1f" $corner $check $slack]
    report_checks -path_delay $check -corner $corner -fields {slew cap fanout} -digits 1 \
      > $reports/pnr_paths_${corner}_${check}.txt
  }
}
puts $out "violating_endpoints max [sta::endpoint_violation_count max]"
puts $out "violating_endpoints min [sta::endpoint_violation_count min]"

# cells by kind, physical-only cells apart
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set stdcells 0
set physical 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if { [$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" $name]
       || [string match "DECAP*" $name] || [string match "FILLER*" $name] } {
    incr physical
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr stdcells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $stdcells"
puts $out "macros $macros"
puts $out "physical_cells $physical"
puts $out "area [format %.1f $area]"
puts $out "utilization [format %.2f [expr {100.0 * $area / $core_area}]]"

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  set wire [$net getWire]
  if { $wire eq "NULL" || $wire eq "" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
