# Hierarchy to keep in a hierarchical synthesis (make synth HIER=1), run by the flow's canonicalize
# step (ORFS SYNTH_CANONICALIZE_TCL): marks with keep_hierarchy the module of every instance down
# to DNB_KEEP_DEPTH levels below u_top (1: the units, u_top.u_packer; 2: also their submodules,
# u_top.u_packer.u_place), so that the mapped netlist and synth_stat.txt give cells and area per
# unit and per submodule. The flow's own size rule (SYNTH_MINIMUM_KEEP_SIZE) keeps further large
# modules below them. slang names each instance's module <module>$<top>.<instance path>.
# A design without units below u_top stops the flow.
set dnb_keep_depth $::env(DNB_KEEP_DEPTH)
set dnb_prefix "$::env(DESIGN_NAME).u_top."
set dnb_kept 0
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  set module [string trim $module]
  set dollar [string first "\$" $module]
  if {$dollar < 0} {
    continue
  }
  set path [string range $module [expr {$dollar + 1}] end]
  if {[string first $dnb_prefix $path] != 0} {
    continue
  }
  set below [string range $path [string length $dnb_prefix] end]
  # Instance path components below u_top; generate blocks (g_*) do not count as a level.
  set depth 0
  foreach part [split $below .] {
    if {![string match {g_*} $part]} {
      incr depth
    }
  }
  if {$depth <= $dnb_keep_depth} {
    rtlil::set_attr -mod -uint $module keep_hierarchy 1
    incr dnb_kept
  }
}
if {$dnb_kept == 0} {
  error "keep_units.tcl: no module below $dnb_prefix"
}
puts "keep_units.tcl: keep_hierarchy on $dnb_kept modules (depth $dnb_keep_depth below u_top)"
