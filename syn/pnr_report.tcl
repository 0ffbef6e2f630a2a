# Summary of one laid-out unit (OpenROAD, run by syn/pnr_units.sh through the flow's "run"
# target after the final report, and by make pnr-report on a routed unit again). Reads the routed
# design of the final report (RESULTS_DIR/6_final.odb) and writes REPORTS_DIR/pnr_summary.rpt,
# one "key value" line each: cell count and area, core utilization, worst setup slack and total
# negative setup slack per corner, worst hold slack per corner, and the nets with two or more
# pins that have no routed wire. syn/pnr_table.sh reads it.
# Constraints: the repository's syn/dnb_d2d.sdc as it is now (SDC_FILE, in unit mode for the unit
# DNB_UNIT), not the copy the layout steps were run with, so a routed unit is signed off under
# the current constraints without a new layout. Timing uses the wires: the parasitics that the
# flow's final report extracted from the routed design with the platform's OpenRCX rules
# (RESULTS_DIR/6_final.spef), with propagated clocks; the SPEF of the one extraction corner is
# used for both timing corners. A missing SPEF stops the report (no timing without wires).
source $::env(SCRIPTS_DIR)/load.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
set spef [file join $::env(RESULTS_DIR) 6_final.spef]
if {![file exists $spef]} {
  error "pnr_report: $spef not found (the final report did not extract parasitics)"
}
read_spef $spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/pnr_summary.rpt w]

# Cells without fill, tap and decap cells (physical-only cells carry no logic).
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "CORE_SPACER"} {
    continue
  }
  if {[string match "TAPCELL*" [$master getName]] || [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
}
puts $out "parasitics [file tail $spef]"
puts $out "constraints [file tail $::env(SDC_FILE)]"
puts $out "cells $cells"
set core [$block getCoreArea]
set core_um2 [expr {double([$core dx]) * [$core dy] / \
  ([$block getDbUnitsPerMicron] * [$block getDbUnitsPerMicron])}]
puts $out "core_um2 [format %.1f $core_um2]"
# rsz::design_area is in square metres.
set area_um2 [expr {[rsz::design_area] * 1e12}]
puts $out "area_um2 [format %.1f $area_um2]"
puts $out "utilization_pct [format %.1f [expr {100.0 * $area_um2 / $core_um2}]]"

foreach corner $::env(CORNERS) {
  puts $out "wns_${corner}_ps [format %.1f [sta::worst_slack -corner $corner -max]]"
  puts $out "tns_${corner}_ps [format %.1f [sta::total_negative_slack -corner $corner -max]]"
  puts $out "hold_${corner}_ps [format %.1f [sta::worst_slack -corner $corner -min]]"
}

set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} { continue }
  set sig [$net getSigType]
  if {$sig eq "POWER" || $sig eq "GROUND"} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $out "unrouted_nets $unrouted"
close $out
puts "pnr_report: [file join $::env(REPORTS_DIR) pnr_summary.rpt] written"

# The worst setup path at the slow corner and the worst hold path at the fast corner, in full.
sta::redirect_file_begin $::env(REPORTS_DIR)/pnr_paths.rpt
puts "Worst setup path, WC"
report_checks -path_delay max -corner WC -format full_clock_expanded -digits 1
puts "Worst hold path, BC"
report_checks -path_delay min -corner BC -format full_clock_expanded -digits 1
sta::redirect_file_end
