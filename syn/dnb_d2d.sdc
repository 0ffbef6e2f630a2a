# Timing constraints of dnb_d2d_rfctl and dnb_d2d_bbdfe (one file for both configurations).
#
# Clocks, domains and crossings follow the specification, chapters "Clocks, resets and
# crossings", "Top-level ports" and "Analog front-end ports". Units are those of the ASAP7
# Liberty files: ps and fF. Read by OpenSTA (OpenROAD); written in its Tcl dialect of SDC.
# Every port is assigned to a clock domain by name below; a port that matches no rule stops the
# flow, so a new port cannot go unconstrained.
#
# Unit mode (environment variable DNB_SDC_UNIT=1, set by syn/config_unit.mk): the same
# constraints for one unit synthesized as its own top (make synth CONFIG=bbdfe). A unit clocks
# lclk logic from a port named clk or lclk; the other clock ports keep their top-level names and
# a unit has only some of them. Unit ports are assigned to domains by the rules below, then by
# the top-level rules; a unit port that matches none is in lclk, the clock of every unit. The
# reset ports of a unit are the synchronized resets (timed like data). The same periods and the
# same crossing exceptions apply. A unit port that is a pin of the block keeps the pin's 20 %
# delay; a port that faces another unit (or the top's own logic) is budgeted half the period
# from each side, so the two sides of every unit boundary sum to one period (see "Input and
# output delays" below for what that means for a path through a unit).
set dnb_unit_mode [expr {[info exists ::env(DNB_SDC_UNIT)] && $::env(DNB_SDC_UNIT) eq "1"}]

# ------------------------------------------------------------------------------------------------
# Clocks: lclk and aclk 500 MHz, pclk and sbclk 100 MHz
# ------------------------------------------------------------------------------------------------
set dnb_all_clock_periods [dict create lclk 2000 aclk 2000 pclk 10000 sbclk 10000]
# Clock port names: at the top each clock has its port; in a unit lclk may come in as clk.
set dnb_clock_ports [dict create lclk {lclk clk} aclk {aclk} pclk {pclk} sbclk {sbclk}]
set dnb_clock_periods [dict create]
dict for {clk period} $dnb_all_clock_periods {
  if {!$dnb_unit_mode} {
    create_clock -name $clk -period $period [get_ports $clk]
    dict set dnb_clock_periods $clk $period
    continue
  }
  foreach port_name [dict get $dnb_clock_ports $clk] {
    set clk_port [get_ports -quiet $port_name]
    if {[llength $clk_port] > 0} {
      create_clock -name $clk -period $period $clk_port
      dict set dnb_clock_periods $clk $period
      break
    }
  }
}
if {[dict size $dnb_clock_periods] == 0} {
  error "dnb_d2d.sdc: no clock port found"
}

# Input and output delays (maximum, for setup): 20 % of the period of the port's clock at a pin of
# the block, for the logic outside it on the same clock.
set dnb_io_fraction 0.2
# Unit mode, a port between two units (or between a unit and the top's own logic): an output is
# given half the period as its output delay and an input half the period as its input delay, so
# a path from a register of one unit to a register of another is allowed one period in all
# (the sending unit's half and the receiving unit's half), and a combinational path from an input
# of a unit to one of its outputs is allowed nothing: it must be registered, or the two units
# around it must be timed together. No path between units is allowed more than the period.
set dnb_unit_fraction 0.5
# Minimum delays (for hold). Inputs: the outside register launches with no clock-to-output delay
# (0 ps, the pessimistic end), so every hold check from a pin is made. Outputs: the receiving
# register needs the data held 35 ps after the edge (the largest hold constraint of the ASAP7
# DFFHQx4 at the fast corner for data and clock slews up to 160 ps), so an output may not change
# earlier than that. Between units the same two figures hold: the receiving side assumes the
# earliest arrival 0 ps after the edge, the sending side is checked against the 35 ps hold.
set dnb_in_min_delay 0.0
set dnb_out_hold 35.0

# Clock domain of each port, first matching name pattern wins (bit index removed before matching).
set dnb_port_domains {
  l_rst_n         lclk
  a_rst_n         aclk
  p_rst_n         pclk
  sb_rst_n        sbclk
  s_axi_*         aclk
  m_axi_*         aclk
  s_axis_*        aclk
  m_axis_*        aclk
  apb_*           pclk
  irq             pclk
  afe_sb_tx_data  sbclk
  afe_sb_rx_data  sbclk
  afe_*           lclk
}

# Reset inputs: asynchronous at the pin; each drives only the asynchronous clear of dnb_rst_sync
# flops (directly or through the AND gate of a crossing reset).
set dnb_reset_ports {l_rst_n a_rst_n p_rst_n sb_rst_n}
# AFE status asynchronous to every clock of the block; each bit drives only the first stage of a
# dnb_cdc_sync in lclk.
set dnb_async_ports {afe_pll_lock afe_rx_clk_lock}

# Unit ports (unit mode only), before the rules above: the TX bridge's tag tracker interface
# (dnb_tracker_if, aclk) and the synchronized resets of the crossings, on their side.
set dnb_unit_port_domains {
  trk.*           aclk
  ax_rst_n        aclk
  px_rst_n        pclk
  sbx_rst_n       sbclk
}
if {$dnb_unit_mode} {
  set dnb_port_domains [concat $dnb_unit_port_domains $dnb_port_domains]
}

# Unit mode: the unit ports that are pins of the block (same names as the top-level ports; bit
# index removed before matching). Every other port of a unit faces another unit or the top's own
# logic. The logical PHY transmit's lane outputs afe_tx_data, afe_tx_valid and afe_tx_track are
# pins and also feed the receive PHY's near-end loopback (lb_tx_*), so they take the unit
# budget.
set dnb_pin_patterns {s_axi_* m_axi_* s_axis_* m_axis_* apb_* irq afe_*}
set dnb_pin_exceptions {afe_tx_data afe_tx_valid afe_tx_track}

proc dnb_is_pin {name} {
  if {!$::dnb_unit_mode} {
    return 1
  }
  regsub {\[[0-9]+\]$} $name {} base
  if {[lsearch -exact $::dnb_pin_exceptions $base] >= 0} {
    return 0
  }
  foreach pattern $::dnb_pin_patterns {
    if {[string match $pattern $base]} {
      return 1
    }
  }
  return 0
}

proc dnb_port_domain {name} {
  regsub {\[[0-9]+\]$} $name {} base
  foreach {pattern clk} $::dnb_port_domains {
    if {[string match $pattern $base]} {
      return $clk
    }
  }
  if {$::dnb_unit_mode} {
    return lclk
  }
  error "dnb_d2d.sdc: port $name matches no clock domain rule"
}

set dnb_clock_names [dict keys $dnb_clock_periods]
# Ports sorted by clock and by kind: pin (the 20 % delay) or unit boundary (half the period).
set dnb_port_kinds {pin unit}
foreach clk $dnb_clock_names {
  foreach kind $dnb_port_kinds {
    set dnb_in($clk,$kind) {}
    set dnb_out($clk,$kind) {}
  }
}
foreach port [all_inputs -no_clocks] {
  set clk [dnb_port_domain [get_name $port]]
  if {![dict exists $dnb_clock_periods $clk]} {
    error "dnb_d2d.sdc: port [get_name $port] is in $clk, which has no clock port"
  }
  set kind [expr {[dnb_is_pin [get_name $port]] ? "pin" : "unit"}]
  lappend dnb_in($clk,$kind) $port
}
foreach port [all_outputs] {
  set clk [dnb_port_domain [get_name $port]]
  if {![dict exists $dnb_clock_periods $clk]} {
    error "dnb_d2d.sdc: port [get_name $port] is in $clk, which has no clock port"
  }
  set kind [expr {[dnb_is_pin [get_name $port]] ? "pin" : "unit"}]
  lappend dnb_out($clk,$kind) $port
}
foreach clk $dnb_clock_names {
  set period [dict get $dnb_clock_periods $clk]
  foreach kind $dnb_port_kinds {
    set fraction [expr {$kind eq "pin" ? $dnb_io_fraction : $dnb_unit_fraction}]
    set io_delay [expr {$period * $fraction}]
    if {[llength $dnb_in($clk,$kind)] > 0} {
      set_input_delay -max $io_delay -clock [get_clocks $clk] $dnb_in($clk,$kind)
      set_input_delay -min $dnb_in_min_delay -clock [get_clocks $clk] $dnb_in($clk,$kind)
    }
    if {[llength $dnb_out($clk,$kind)] > 0} {
      set_output_delay -max $io_delay -clock [get_clocks $clk] $dnb_out($clk,$kind)
      set_output_delay -min [expr {-$dnb_out_hold}] -clock [get_clocks $clk] \
        $dnb_out($clk,$kind)
    }
  }
}

# Ports are driven and loaded like logic inside the block: a BUFx2 buffer drives each input, and
# each output drives 4 fF, about four buffer inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# ------------------------------------------------------------------------------------------------
# Asynchronous inputs
# ------------------------------------------------------------------------------------------------
# Reset inputs: assertion is asynchronous by design (it clears the reset synchronizers without a
# clock) and deassertion is re-timed by the two synchronizer stages, so no path from these pins
# has a timing relation to any clock. The synchronized resets that leave dnb_rst_sync are timed
# like any other signal of their domain.
# (A unit has no reset input pin of the block: its reset ports come from dnb_rst_sync.)
if {!$dnb_unit_mode} {
  foreach name $dnb_reset_ports {
    set_false_path -from [get_ports $name]
  }
}
# AFE lock status: generated by the AFE's PLL and forwarded-clock circuits with no timing relation
# to lclk; the block samples each bit with a two-flop dnb_cdc_sync whose first stage may go
# metastable by design, and relies only on the level being stable for 3 lclk cycles.
foreach name $dnb_async_ports {
  set async_port [get_ports -quiet $name]
  if {[llength $async_port] > 0} {
    set_false_path -from $async_port
  } elseif {!$dnb_unit_mode} {
    error "dnb_d2d.sdc: no port $name"
  }
}

# ------------------------------------------------------------------------------------------------
# Clock domain crossings
# ------------------------------------------------------------------------------------------------
# The four clocks come from independent sources and have no phase relation. OpenSTA drops every
# path between asynchronous clock groups, set_max_delay included, unless the groups allow paths;
# the groups therefore allow them, and every crossing path gets the exceptions below instead of
# the single-cycle relation that the clock edges would imply.
# (A unit with one clock has no crossing.)
if {[llength $dnb_clock_names] > 1} {
  set dnb_clock_group_args {}
  foreach clk $dnb_clock_names {
    lappend dnb_clock_group_args -group [get_clocks $clk]
  }
  set_clock_groups -name dnb_async_clocks -asynchronous -allow_paths {*}$dnb_clock_group_args
}

# Every path from a register of one clock to a register of another passes a crossing cell
# (chapter "Clocks, resets and crossings": no other path crosses a domain boundary). Such a path
# is bounded by one period of the destination clock, measured on the data path alone (clock
# latency ignored, the OpenSTA form of a data-path-only maximum delay), and has no hold check:
#  - dnb_cdc_handshake: src_data_q (source register) to the destination logic fed by dst_data;
#    the word is stable SYNC_STAGES destination cycles before dst_valid rises, so one destination
#    period keeps the arrival well inside that window. The request toggle src_req_q into u_req_sync
#    and the acknowledge toggle dst_ack_q into u_ack_sync are synchronizer inputs.
#  - dnb_fifo_async: storage mem_q (written in wr_clk) to rd_data in rd_clk; an entry is read only
#    after its write pointer has crossed (SYNC_STAGES rd_clk cycles), so one read period suffices.
#    The gray pointers are tightened below.
#  - dnb_cdc_sync and dnb_cdc_pulse inputs (single bits, toggles, quasi-static levels): one
#    destination period leaves the synchronizer its resolution time.
foreach src $dnb_clock_names {
  foreach dst $dnb_clock_names {
    if {$src ne $dst} {
      set_max_delay -ignore_clock_latency -from [get_clocks $src] -to [get_clocks $dst] \
        [dict get $dnb_clock_periods $dst]
      set_false_path -hold -from [get_clocks $src] -to [get_clocks $dst]
    }
  }
}

# dnb_fifo_async gray pointers (wr_gray_q into u_wr_ptr_sync, rd_gray_q into u_rd_ptr_sync): the
# bits of a pointer may change on successive source edges, so the arrival spread between bits
# must stay below one source period as well as one destination period for the sampled value to
# be one the source has held. Every async FIFO of the block has lclk on one side (chapter
# "Clocks, resets and crossings", X1 to X6, X13, X14), and lclk has the shortest period, so the
# shortest period of the four clocks is the smaller of the two periods of every FIFO.
# The patterns match the flop names of a flat netlist (u_top.u_tx_bridge.u_aw_cdc.wr_gray_q[0]...)
# and of one that kept the hierarchy, where kept boundaries are written with "/"
# (u_top.u_tx_bridge/u_aw_cdc/wr_gray_q[0]...); these names occur only in dnb_fifo_async.
set dnb_gray_max_delay [tcl::mathfunc::min {*}[dict values $dnb_all_clock_periods]]
foreach {from_pattern to_pattern} {
  *wr_gray_q* *u_wr_ptr_sync.*
  *rd_gray_q* *u_rd_ptr_sync.*
} {
  set from_cells [get_cells -quiet $from_pattern]
  set to_cells [get_cells -quiet $to_pattern]
  if {[llength $from_cells] == 0 || [llength $to_cells] == 0} {
    # A unit without an async FIFO has no pointer to constrain; at the top there must be some.
    if {$dnb_unit_mode} {
      continue
    }
    error "dnb_d2d.sdc: no cells match $from_pattern or $to_pattern (async FIFO pointers)"
  }
  set_max_delay -ignore_clock_latency -from $from_cells -to $to_cells $dnb_gray_max_delay
}

# ------------------------------------------------------------------------------------------------
# Gated clocks
# ------------------------------------------------------------------------------------------------
# Flop storage (FIFO entries, RAM-wrapper words and read registers, the packer's unit buffer) is
# clocked through dnb_clk_gate, which the flow maps to the ASAP7 integrated clock-gating cell
# ICGx1_ASAP7_75t_R (DNB_ASAP7_CELLS). No generated clock is declared, and none is needed: the
# clock propagates through the cell's CLK-to-GCLK arc, so every flop behind a gate stays in the
# clock of the gate's CLK pin, and every constraint above (periods, I/O delays, the crossing
# maximum delays from and to a clock, the gray-pointer limits) covers it as it covers the ungated
# flops. What is checked at the gate: the enable pins ENA and SE against the rising edge of CLK,
# by the setup and hold checks of the cell's Liberty view (the cell is a
# clock_gating_integrated_cell, latch_posedge_precontrol), setup at WC and hold at BC, like the D
# input of a flop; the gated clock's high phase cannot be cut short, since the cell's latch holds
# the enable while CLK is high. Before clock-tree synthesis the clocks are ideal, so the gate's
# insertion delay (the skew between the gated and the ungated flops of one clock, which matters
# for hold between them) is timed only from clock-tree synthesis on, where the tree balances it.
