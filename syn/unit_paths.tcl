# Worst setup paths of one synthesized unit at the slow corner (OpenROAD, run by
# syn/synth_units.sh through the flow's "run" target, after synth-report). Writes
# REPORTS_DIR/unit_paths.rpt: the 20 worst endpoints with their start points, then the worst
# register-to-register path and the worst path of every path group in full.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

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
sta::redirect_file_end
