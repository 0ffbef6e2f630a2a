# Word-level statistics of an elaborated configuration (Yosys), for syn/word_stat.py: reads the
# RTLIL that the flow's read step wrote (DNB_ELAB_RTLIL, top DNB_TOP), runs the coarse part of
# the flow's synthesis with the hierarchy kept (no flattening, no mapping), writes
# "stat -width -json" to DNB_WORD_JSON and one line "module width size" per inferred memory to
# DNB_WORD_JSON.mem (stat does not give memory widths). Run as: yosys -c syn/word_stat.tcl
yosys read_rtlil $::env(DNB_ELAB_RTLIL)
yosys hierarchy -check -top $::env(DNB_TOP)
yosys synth -top $::env(DNB_TOP) -run :fine
yosys tee -q -o $::env(DNB_WORD_JSON) stat -width -json
set mem_file [open $::env(DNB_WORD_JSON).mem w]
foreach path [split [string trim [yosys tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  puts $mem_file "$module [rtlil::get_param -uint $module $cell WIDTH]\
    [rtlil::get_param -uint $module $cell SIZE]"
}
close $mem_file
