# Worst setup slack per unit of a whole-configuration netlist (OpenROAD, through the flow's "run"
# target after make synth CONFIG=<config> [HIER=1]): every timing endpoint of the WC corner is
# assigned to the unit whose instance name prefixes it (u_top.u_packer, or u_top/u_packer in a
# netlist that kept the hierarchy); output ports to "ports". Writes REPORTS_DIR/unit_slack.rpt:
# per unit the worst slack, its endpoint and start point, and the number of failing endpoints.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set worst [dict create]
set failing [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -sort_by_slack] {
  set endpoint [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set unit ports
  if {[regexp {^u_top[./](u_[A-Za-z0-9_]+)} $endpoint -> name]} {
    set unit $name
  } elseif {[string match {*/*} $endpoint]} {
    set unit top
  }
  if {![dict exists $worst $unit]} {
    dict set worst $unit [list $slack $endpoint \
      [get_full_name [get_property $path_end startpoint]]]
    dict set failing $unit 0
  }
  if {$slack < 0} {
    dict incr failing $unit
  }
}
set rpt [open $::env(REPORTS_DIR)/unit_slack.rpt w]
puts $rpt [format "%-14s %10s %8s  %s" unit wns_ps failing "worst endpoint <- start point"]
dict for {unit entry} $worst {
  lassign $entry slack endpoint startpoint
  puts $rpt [format "%-14s %10.1f %8d  %s <- %s" $unit $slack [dict get $failing $unit] \
    $endpoint $startpoint]
}
close $rpt
