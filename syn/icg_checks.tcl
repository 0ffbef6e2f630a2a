# Timing at the integrated clock gates of a whole-configuration netlist (OpenROAD, through the
# flow's "run" target after make synth CONFIG=<config>): the setup (max) and hold (min) checks of
# the Liberty view of ICGx1_ASAP7_75t_R on its enable pin ENA against the rising edge of CLK, the
# checks that time every dnb_clk_gate enable. Writes REPORTS_DIR/icg_checks.rpt: the number of
# gates and enable pins, the worst setup and hold path to an enable, and the worst slack of each.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set gates [get_cells -quiet * -filter "ref_name == ICGx1_ASAP7_75t_R"]
set rpt [open $::env(REPORTS_DIR)/icg_checks.rpt w]
puts $rpt "clock gates: [llength $gates]"
if {[llength $gates] == 0} {
  close $rpt
  error "icg_checks.tcl: no ICGx1_ASAP7_75t_R in the netlist"
}
set ena {}
foreach gate $gates {
  lappend ena [get_pins [get_full_name $gate]/ENA]
}
puts $rpt "enable pins: [llength $ena]"
foreach delay {max min} {
  set paths [find_timing_paths -to $ena -path_delay $delay -group_path_count 1 \
               -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    puts $rpt "$delay: no timed path to an enable pin"
    continue
  }
  set path [lindex $paths 0]
  puts $rpt "$delay: worst slack [get_property $path slack] ps,\
    [get_full_name [get_property $path startpoint]] to\
    [get_full_name [get_property $path endpoint]]"
}
close $rpt
report_checks -to $ena -path_delay max -group_path_count 1
report_checks -to $ena -path_delay min -group_path_count 1
