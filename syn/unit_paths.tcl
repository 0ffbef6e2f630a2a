# Worst paths of one synthesized unit (OpenROAD, run by syn/synth_units.sh through the flow's
# "run" target, after synth-report). Writes REPORTS_DIR/unit_paths.rpt: the 20 worst setup
# endpoints at the slow corner (WC) with their start points, the worst register-to-register path
# and the worst path of every path group in full, then the 20 worst hold endpoints at the fast
# corner (BC) and the worst hold path in full; and REPORTS_DIR/unit_summary.rpt, one "key value"
# line each (worst setup slack and TNS at WC, worst hold slack and hold TNS at BC, the number of
# endpoints that fail hold at BC), which syn/unit_table.sh reads. Ideal clocks, no wires: the
# hold figures are those before clock-tree synthesis and the layout's hold repair.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set hold_failing 0
foreach path_end [find_timing_paths -path_delay min -corner BC -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
  incr hold_failing
}
set summary [open $::env(REPORTS_DIR)/unit_summary.rpt w]
puts $summary "wns_WC_ps [format %.1f [sta::worst_slack -corner WC -max]]"
puts $summary "tns_WC_ps [format %.1f [sta::total_negative_slack -corner WC -max]]"
puts $summary "hold_BC_ps [format %.1f [sta::worst_slack -corner BC -min]]"
puts $summary "hold_tns_BC_ps [format %.1f [sta::total_negative_slack -corner BC -min]]"
puts $summary "hold_failing_BC $hold_failing"
close $summary

set rpt $::env(REPORTS_DIR)/unit_paths.rpt
sta::redirect_file_begin $rpt
puts "Worst 20 setup endpoints (one path each), WC"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
  -format end
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
  -format short
puts "Worst register-to-register path, WC"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format full -digits 1
puts "Worst path of each path group, WC"
report_checks -path_delay max -group_path_count 1 -format full -digits 1
puts "Worst 20 hold endpoints (one path each), BC"
report_checks -path_delay min -corner BC -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack -format end
puts "Worst hold path, BC"
report_checks -path_delay min -corner BC -format full -digits 1
sta::redirect_file_end
