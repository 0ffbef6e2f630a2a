# The top's own logic of an elaborated configuration as a design of its own, and the check of the
# unit-boundary budgets of syn/dnb_d2d.sdc (Yosys, run by syn/synth_units.sh).
#
# Reads the RTLIL that the flow's read step wrote for the whole configuration (DNB_ELAB_RTLIL,
# top DNB_CONFIG_TOP), takes the module of u_top, makes the modules of the unit instances
# DNB_UNIT_INSTS (u_packer ...) black boxes and flattens the rest (reset synchronizers,
# crossing-reset AND gates, event merges, status and error-report assembly). Each connection of a
# unit instance becomes a port of the top's logic named <instance>.<port>[bit] (a unit's output
# is an input here), one port per bit; syn/top_nets.py then lists the ports that carry no logic
# of the top (a net between two units, a pin wired straight to a unit) and the nets at every
# unit port. Those ports are removed, and the rest is written as module dnb_unit_top
# (DNB_UNIT_RTLIL), which the flow synthesizes and times like a unit ("top" in syn/dnb_d2d.sdc).
#
# The budget check, on every net that touches a unit port: syn/dnb_d2d.sdc is read with
# DNB_SDC_QUERY=1 (its definitions only) and every unit port of the net is looked up in its
# budget table (dnb_port_budget, which stops on a port that no group names). A net between units
# (or between a unit and the top's logic) must give every unit port on it the same arrival
# fraction and the same clock, and no port a pin's budget; a net at an input pin of the block
# gives every unit input on it the pin's budget; a net at an output pin driven by a unit takes
# the pin's budget, or, when other units also read it, one unit budget that leaves the pin its
# output delay. Files in DNB_WORK: top.json, top_drop.txt, top_nets.txt, budget_check.txt.
set dnb_elab $::env(DNB_ELAB_RTLIL)
set dnb_work $::env(DNB_WORK)
set dnb_top_module "dnb_d2d_top\$$::env(DNB_CONFIG_TOP).u_top"
set dnb_unit_insts $::env(DNB_UNIT_INSTS)

yosys read_rtlil $dnb_elab
yosys hierarchy -top $dnb_top_module

# The module of each unit instance: slang names it <module>$<top>.u_top.<instance>.
set dnb_found {}
set dnb_unit_modules {}
foreach module [split [string trim [yosys tee -q -s result.string select -list-mod *]] "\n"] {
  set module [string trim $module]
  if {[regexp {\.u_top\.([A-Za-z0-9_]+)$} $module -> inst]
    && [lsearch -exact $dnb_unit_insts $inst] >= 0} {
    yosys blackbox $module
    lappend dnb_found $inst
    lappend dnb_unit_modules $module
  }
}
foreach inst $dnb_unit_insts {
  if {[lsearch -exact $dnb_found $inst] < 0} {
    error "top_extract.tcl: no module for unit instance u_top.$inst"
  }
}

yosys flatten
yosys opt_clean
yosys expose -evert "$dnb_top_module/c:*"
foreach module $dnb_unit_modules {
  yosys delete "=$module"
}
yosys rename -top dnb_unit_top
yosys splitnets -ports
yosys opt_clean
yosys write_json $dnb_work/top.json
exec python3 [file join [file dirname [info script]] top_nets.py] $dnb_work/top.json \
  dnb_unit_top $dnb_work/top_drop.txt $dnb_work/top_nets.txt

# ------------------------------------------------------------------------------------------------
# Budget check
# ------------------------------------------------------------------------------------------------
set ::env(DNB_SDC_QUERY) 1
source $::env(DNB_SDC)
set dnb_clock_port_names [concat {*}[dict values $dnb_clock_ports]]
set dnb_errors {}
set dnb_nets 0
set dnb_bits 0
set dnb_groups_used [dict create]

# Budget and clock of one unit port bit: {kind fraction group clock}.
proc dnb_check_member {name} {
  if {[info exists ::dnb_member_cache($name)]} {
    return $::dnb_member_cache($name)
  }
  set budget [dnb_port_budget $name]
  regsub {^[A-Za-z0-9_]+\.} $name {} port
  lappend budget [dnb_port_domain $port]
  set ::dnb_member_cache($name) $budget
  return $budget
}

set nets_file [open $dnb_work/top_nets.txt r]
while {[gets $nets_file line] >= 0} {
  set count [lindex $line 0]
  set unit_in {}
  set unit_out {}
  set pin_in {}
  set pin_out {}
  set flags {}
  foreach member [lrange $line 1 end] {
    set parts [split $member :]
    if {[lindex $parts 0] eq "pin"} {
      lappend pin_[lindex $parts 2] [lindex $parts 1]
    } elseif {[llength $parts] == 2} {
      lappend unit_[lindex $parts 1] [lindex $parts 0]
    } else {
      lappend flags $member
    }
  }
  # Clock nets are no data path.
  set is_clock 0
  foreach pin $pin_in {
    if {[lsearch -exact $dnb_clock_port_names $pin] >= 0} {
      set is_clock 1
    }
  }
  if {$is_clock} {
    continue
  }
  incr dnb_nets
  incr dnb_bits $count
  set where "net of [join [concat $unit_out $unit_in $pin_in $pin_out] {, }]"
  set budgets [dict create]
  foreach name [concat $unit_out $unit_in] {
    if {[catch {dnb_check_member $name} budget]} {
      lappend dnb_errors "$where: $budget"
      continue
    }
    dict set budgets $name $budget
    dict set dnb_groups_used [lindex $budget 2] 1
  }
  if {[dict size $budgets] != [llength [concat $unit_out $unit_in]]} {
    continue
  }
  if {[lsearch -exact $flags const] >= 0} {
    continue
  }
  if {[llength $pin_in] > 0} {
    # An input pin: every unit input on it is budgeted as a pin, in the pin's clock.
    set pin_clock [dnb_port_domain [lindex $pin_in 0]]
    dict for {name budget} $budgets {
      lassign $budget kind fraction group clock
      if {$kind ne "pin" || $clock ne $pin_clock} {
        lappend dnb_errors "$where: $name has $kind budget $group in $clock, not the pin's\
          budget in $pin_clock"
      }
    }
    continue
  }
  set fractions {}
  set clocks {}
  set kinds {}
  dict for {name budget} $budgets {
    lassign $budget kind fraction group clock
    lappend fractions $fraction
    lappend clocks $clock
    lappend kinds $kind
  }
  if {[llength $pin_out] > 0} {
    set pin_clock [dnb_port_domain [lindex $pin_out 0]]
    if {[llength $unit_in] == 0 && [lsort -unique $kinds] eq "pin"} {
      if {[lsort -unique $clocks] ne $pin_clock} {
        lappend dnb_errors "$where: the driving unit port is not in the pin's clock $pin_clock"
      }
      continue
    }
    if {[lsearch -exact $kinds pin] >= 0} {
      lappend dnb_errors "$where: an output pin also read by a unit needs one unit budget on\
        every port"
      continue
    }
    if {[lindex $fractions 0] > 1.0 - $dnb_io_fraction} {
      lappend dnb_errors "$where: arrival fraction [lindex $fractions 0] leaves the output pin\
        less than its output delay"
    }
  } elseif {[lsearch -exact $kinds pin] >= 0} {
    lappend dnb_errors "$where: a pin budget on a net that is no pin of the block"
    continue
  }
  if {[llength [lsort -unique -real $fractions]] > 1} {
    set detail {}
    dict for {name budget} $budgets {
      lappend detail "$name [lindex $budget 1] ([lindex $budget 2])"
    }
    lappend dnb_errors "$where: different arrival fractions: [join $detail {, }]"
  }
  if {[llength [lsort -unique $clocks]] > 1} {
    lappend dnb_errors "$where: different clocks: [join $clocks {, }]"
  }
}
close $nets_file

set report [open $dnb_work/budget_check.txt w]
puts $report "budget check of $dnb_top_module: $dnb_nets kinds of net, $dnb_bits bits"
foreach entry $dnb_unit_budgets {
  lassign $entry group fraction patterns reason
  set used [expr {[dict exists $dnb_groups_used $group] ? "used" : "UNUSED"}]
  puts $report [format "  %-24s %5.2f %s" $group $fraction $used]
}
foreach message $dnb_errors {
  puts $report "ERROR $message"
}
close $report
if {[llength $dnb_errors] > 0} {
  error "top_extract.tcl: [llength $dnb_errors] budget errors (see $dnb_work/budget_check.txt)"
}
unset ::env(DNB_SDC_QUERY)

# ------------------------------------------------------------------------------------------------
# The top's own logic without the ports that carry none of it
# ------------------------------------------------------------------------------------------------
yosys select -read $dnb_work/top_drop.txt
yosys delete -port %
yosys select -clear
yosys opt_clean -purge
yosys check -assert
yosys write_rtlil $::env(DNB_UNIT_RTLIL)
