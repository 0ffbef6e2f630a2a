# Timing constraints of dnb_d2d_rfctl and dnb_d2d_bbdfe (one file for both configurations).
#
# Clocks, domains and crossings follow the specification, chapters "Clocks, resets and
# crossings", "Top-level ports" and "Analog front-end ports". Units are those of the ASAP7
# Liberty files: ps and fF. Read by OpenSTA (OpenROAD); written in its Tcl dialect of SDC.
# Every port is assigned to a clock domain by name below; a port that matches no rule stops the
# flow, so a new port cannot go unconstrained.
#
# What is relaxed: nothing. Every path is timed at the stated clocks (lclk and aclk 500 MHz, pclk
# and sbclk 100 MHz) for setup at the slow corner and hold at the fast corner; every port has a
# maximum and a minimum delay. The exceptions, each with its reason below: false paths from the
# four reset inputs and the two asynchronous AFE lock inputs; the four clocks asynchronous to
# each other, every path between them bounded by one destination period on the data path with
# no hold check; the async FIFOs' gray pointers bounded by the shortest period.
#
# Unit mode (environment variable DNB_SDC_UNIT=1 and DNB_UNIT=<unit>, set by syn/config_unit.mk):
# the same constraints for one unit synthesized as its own top (make synth, make pnr), where unit
# is the name of syn/synth.mk's SYNTH_UNITS (instance u_<unit> of dnb_d2d_top) or "top", the top's
# own logic cut out by syn/top_extract.tcl. A unit clocks lclk logic from a port named clk or
# lclk; the other clock ports keep their top-level names. Unit ports are assigned to domains by
# the rules below (a unit port that matches none is in lclk, the clock of every unit; the budget
# check of syn/top_extract.tcl compares the clocks of the two ends of every net). A unit port that
# is a pin of the block keeps the pin's 20 % delay. A port that faces another unit or the top's own
# logic takes its delays from the budget table below: the net's arrival fraction x, the same on
# every end of the net, gives the sending unit an output delay of (1 - x) periods and each
# receiving unit an input delay of x periods, so the two sides of every unit boundary sum to one
# period exactly and a path that crosses several units (or the top's own logic) is allowed one
# period in all. A port that no group of the table names stops the flow. The delays of a port
# that faces another unit are taken from the clock's arrival at one register of the unit (the
# reference register, below), not from the clock port: the neighbouring unit's register sits on
# the same clock tree of the block, so it is clocked at the unit's insertion delay, not at 0.
# With ideal clocks (synthesis) the reference adds nothing; with the propagated clocks of layout
# it adds the tree's delay to the reference register to both sides of the check.
#
# DNB_UNIT=alone: a module synthesized alone, outside a configuration (syn/config_fec.mk); every
# port takes the pin delays. DNB_SDC_QUERY=1: the definitions only, no constraint (the budget check
# of syn/top_extract.tcl reads the table and the rules that way).
set dnb_unit_mode [expr {[info exists ::env(DNB_SDC_UNIT)] && $::env(DNB_SDC_UNIT) eq "1"}]
set dnb_query_mode [expr {[info exists ::env(DNB_SDC_QUERY)] && $::env(DNB_SDC_QUERY) eq "1"}]
set dnb_unit ""
if {$dnb_unit_mode} {
  if {![info exists ::env(DNB_UNIT)] || $::env(DNB_UNIT) eq ""} {
    error "dnb_d2d.sdc: unit mode without DNB_UNIT"
  }
  set dnb_unit $::env(DNB_UNIT)
}

# ------------------------------------------------------------------------------------------------
# Clocks: lclk and aclk 500 MHz, pclk and sbclk 100 MHz
# ------------------------------------------------------------------------------------------------
set dnb_all_clock_periods [dict create lclk 2000 aclk 2000 pclk 10000 sbclk 10000]
# Clock port names: at the top each clock has its port; in a unit lclk may come in as clk.
set dnb_clock_ports [dict create lclk {lclk clk} aclk {aclk} pclk {pclk} sbclk {sbclk}]

# ------------------------------------------------------------------------------------------------
# Port delays
# ------------------------------------------------------------------------------------------------
# Pins of the block (maximum, for setup): 20 % of the period of the port's clock, input and
# output delay alike, for the logic outside the block on the same clock.
set dnb_io_fraction 0.2
# Minimum delays (for hold). Inputs at a pin: the outside register launches with no
# clock-to-output delay (0 ps, the pessimistic end), so every hold check from a pin is made.
# Outputs (pins and unit ports): the receiving register needs the data held 35 ps after the edge
# (the largest hold constraint of the ASAP7 DFFHQx4 at the fast corner for data and clock slews up
# to 160 ps), so an output may not change earlier than that. Inputs between units: the sending
# unit (or the top's own logic) is checked against that 35 ps at its output, so the receiving
# unit may take 35 ps as the earliest arrival; the two hold checks of a unit boundary then add
# up to the receiver's own hold, as the two setup budgets add up to one period. Both are taken
# after the clock's arrival at the unit's reference register (unit mode, above).
set dnb_pin_in_min_delay 0.0
set dnb_out_hold 35.0
set dnb_unit_in_min_delay $dnb_out_hold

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

# Unit ports, before the rules above: the TX bridge's tag tracker interface (dnb_tracker_if,
# aclk) and the synchronized resets of the crossings, on their side.
set dnb_unit_port_domains {
  trk.*           aclk
  ax_rst_n        aclk
  px_rst_n        pclk
  sbx_rst_n       sbclk
}
if {$dnb_unit_mode || $dnb_query_mode} {
  set dnb_port_domains [concat $dnb_unit_port_domains $dnb_port_domains]
}

# Unit ports that are pins of the block: the names of the top-level ports (bit index removed
# before matching), and the receive PHY's loopback strobe lb_tx_strobe, which is the pin
# afe_tx_strobe. The logical PHY transmit's lane outputs afe_tx_data, afe_tx_valid and
# afe_tx_track are pins that also feed the receive PHY's near-end loopback (lb_tx_*): the budget
# table names them first.
set dnb_pin_patterns {s_axi_* m_axi_* s_axis_* m_axis_* apb_* irq afe_* lb_tx_strobe}

# Budget table: the arrival fraction x of every net between units (or between a unit and the
# top's own logic), by group. Each group: name, x, the unit ports it covers and the reason. A
# port is named <instance>.<port> as in dnb_d2d_top (u_packer.req_msg.ready); a pattern may use
# * or name one bit exactly (u_ltsm.phy_events[5]); the first group that names a port wins, then
# the pin rule above. The sending unit's output delay is (1 - x) periods, each receiving unit's
# input delay x periods. Two kinds of net:
#  - driven from a register of the sending unit (100 to 1,000 ps after the clock edge at WC in
#    the unit runs with ideal clocks): x leaves the sender 200 ps or more beyond that for its
#    clock tree's insertion delay in layout, which the sender's check carries at the launching
#    flop (the receiver's check gains its own at the capturing flop);
#  - combinational chains that cross units (ready signals, the top's own logic): x splits the
#    real logic of each side, with the figures of the unit runs (syn/README.rst).
set dnb_unit_budgets {
  {reg_ctrl 0.3
    {u_regs.ctrl u_regs.margin_ctrl u_adapter.link_ctrl u_adapter.adapter_ctrl
      u_adapter.resend_timeout u_adapter.resend_limit u_ltsm.link_ctrl u_ltsm.ltsm_ctrl
      u_ltsm.eq_ctrl u_phy_rx.loopback u_phy_rx.lane_ctrl u_phy_rx.margin_ctrl u_phy_tx.idle_prbs
      u_sideband.loopback u_sideband.sb_ctrl u_unpacker.stack_id u_packer.class_weight
      u_packer.partial_timeout u_rx_bridge.credit_timer u_rx_bridge.credit_threshold}
    {register fields of the register block (its lclk registers) to the units}}
  {reg_status 0.35
    {u_regs.status u_regs.margin_status u_ltsm.phy_status u_adapter.adapter_status
      u_adapter.phy_partner u_adapter.phy_attempt u_phy_rx.lane_err_count
      u_phy_rx.margin_status u_rx_bridge.partner_axi_data_w}
    {status records of the units, from their registers (some through a few gates of the
      record's assembly), to the register block and to the adapter and RX bridge}}
  {merged_event 0.3
    {u_ltsm.phy_events[5] u_phy_rx.evt_framing_error u_unpacker.evt_msg_type_error
      u_rx_bridge.evt_msg_error u_tx_bridge.evt_credit_error u_rx_bridge.evt_credit_error}
    {event pulses from unit registers into the top's dnb_event_merge instances
      (u_ltsm.phy_events[5] is the LTSM's framing-error bit, ev_phy_t.framing_error)}}
  {reg_event 0.4
    {u_regs.events u_regs.margin_events u_ltsm.phy_events u_adapter.adapter_events
      u_rx_bridge.evt_slverr_wr u_rx_bridge.evt_slverr_rd u_sideband.sb_events
      u_tx_bridge.evt_axi_rule_error u_tx_bridge.evt_stream_drop u_unpacker.evt_unsupported_id
      u_phy_rx.margin_events}
    {event pulses into the register block's counters: from unit registers, and the merged
      pulses, which the top's event merges form from the group above in one OR level}}
  {muxed_err_report 0.2
    {u_ltsm.err_report u_phy_rx.err_report u_tx_bridge.err_report u_rx_bridge.err_report}
    {error reports from unit registers that the top selects between two units (PHY and
      protocol sources)}}
  {reg_err_report 0.5
    {u_regs.err_reports u_regs.err_coincident u_adapter.err_report u_sideband.err_report}
    {error reports into the first-error capture: the top's selection of the group above, and
      the adapter's report, which leaves its register through the report merge of its units}}
  {unused_output 0.5
    {u_packer.evt_flit_sent u_packer.evt_partial_flit u_sideband.sb_rx_pkt_seen}
    {unit outputs that nothing reads in dnb_d2d_top; the budget only bounds the sending unit}}
  {reset 0.2
    {u_*.rst_n u_*.l_rst_n u_*.lx_rst_n u_*.a_rst_n u_*.ax_rst_n u_*.p_rst_n u_*.px_rst_n
      u_*.sb_rst_n u_*.sbx_rst_n}
    {synchronized resets from the last flop of a dnb_rst_sync of the top, through its fanout
      buffer; the receiving unit spreads each to all its control flops}}
  {mailbox 0.25
    {u_regs.mbox_* u_sideband.mbox_*}
    {mailbox command and result between the register block and the sideband requester, from
      registers on both sides}}
  {remote_ready 0.5
    {u_regs.remote.req_ready u_sideband.reg_host.req_ready}
    {ready of the register block's remote access port: combinational from the request valid
      through the access arbitration}}
  {remote 0.25
    {u_regs.remote.* u_sideband.reg_host.*}
    {remote register request from the sideband completer's registers and the register block's
      registered response}}
  {link_format 0.3
    {*.link.flit_fmt *.link.raw_mode *.link.fec u_packer.flit_fmt u_packer.fec
      u_unpacker.flit_fmt u_unpacker.fec}
    {the adapter LSM's flit format, Raw mode and FEC flags (registers and the format decode) to
      the bridges, packer and unpacker}}
  {link_up 0.25
    {*.link.link_up u_packer.link_up u_unpacker.link_up}
    {the adapter LSM's link-up flag: a register and the gates of its LSM state decode}}
  {link_state 0.2
    {*.link.* u_tx_bridge.link_down.* u_packer.stack_id u_unpacker.narrow_log2}
    {the adapter LSM's link state (registers: epoch, credit load, partner pools and stack,
      width) to the bridges, packer and unpacker, kept short for the RX bridge's epoch check of
      its ingress queues, and the TX bridge's registered protocol-down request}}
  {tracker_reservation 0.65
    {*.trk.rsv_valid *.trk.rsv_tag *.trk.rsv_slots}
    {the TX tracker's read reservation: combinational from its tag state and from the RX
      bridge's rob_free (the group below) through the reservation check}}
  {tracker_rob_free 0.25
    {*.trk.rob_free}
    {the RX reorder buffer's free count, a register, into the TX tracker's reservation check}}
  {tracker_release 0.4
    {*.trk.wr_release_* *.trk.rd_release_*}
    {tag releases of the RX bridge: registers, and combinational from s_axi_bready and
      s_axi_rready (pins) through one gate level}}
  {tracker_link 0.35
    {*.trk.link_lost *.trk.link_usable *.trk.epoch}
    {the TX tracker's link state toward the RX bridge: registers and the link-loss decode}}
  {tracker 0.25
    {*.trk.*}
    {the rest of the tag tracker interface: registers of the TX tracker and of the RX bridge's
      completion tracking}}
  {msg_ready 0.76
    {*.req_msg.ready *.rsp_msg.ready *.strm_msg.ready *.cred_msg.ready}
    {the packer's message ready: combinational from every class's valid and unit count through
      its weighted arbitration and placement check (the longest path between units); the TX
      bridge takes it into its two-entry output stages only, the RX bridge into its credit
      return register}}
  {msg_control 0.18
    {*.req_msg.valid *.rsp_msg.valid *.strm_msg.valid *.cred_msg.valid *.req_msg.num_units
      *.rsp_msg.num_units *.strm_msg.num_units *.cred_msg.num_units}
    {message valid and unit count from the bridges' output registers: kept short so that the
      packer's arbitration above fits}}
  {msg_data 0.25
    {*.req_msg.data *.rsp_msg.data *.strm_msg.data *.cred_msg.data}
    {message units from the bridges' output registers into the packer's placement}}
  {rx_msg 0.2
    {*.req_rx.* *.rsp_rx.* *.strm_rx.* *.credit_rx.*}
    {received messages and credit returns from the unpacker's output registers}}
  {fdi_tx_ready 0.4
    {*.fdi.pl_trdy}
    {the adapter's flit ready toward the packer (registers and the retry engine's accept
      decode)}}
  {fdi_rx_data 0.45
    {*.fdi.pl_data}
    {received flit data from the adapter's output selection to the unpacker, kept short for the
      unpacker's header decode of the whole flit}}
  {fdi_rx 0.55
    {*.fdi.pl_*}
    {received flit valid and identifiers from the adapter to the unpacker: the F68 receive
      gearbox's and the retry engine's output selection after their registers}}
  {fdi_tx 0.25
    {*.fdi.lp_*}
    {flits from the packer's output registers to the adapter}}
  {rdi_tx_ready 0.55
    {*.rdi.pl_trdy}
    {the PHY transmit's word ready: combinational from the LTSM's pattern select (group
      phy_ctrl) and afe_tx_strobe through the pattern decode and its fanout}}
  {rdi_tx_data 0.6
    {*.rdi.lp_data}
    {transmit words from the adapter (the transmit gearbox's word selection, 900 to 1,000 ps
      after its registers) to the PHY transmit's lane registers}}
  {rdi_tx_valid 0.55
    {*.rdi.lp_valid}
    {the adapter's transmit word valid (the gearbox's word decode) into the PHY transmit's
      framing and scrambler control}}
  {rdi_rx 0.25
    {*.rdi.pl_valid *.rdi.pl_data *.rdi.pl_frame_err}
    {received words from the PHY receive's output registers to the adapter}}
  {rdi_state 0.3
    {*.rdi.*}
    {state requests, status, stall handshake, rate, width and modules between the adapter LSM
      and the LTSM, from registers on both sides}}
  {phy_tx_wrap 0.5
    {u_ltsm.phy.tx_align_wrap u_phy_tx.ctrl.tx_align_wrap}
    {the PHY transmit's pattern wrap: combinational from afe_tx_strobe}}
  {phy_status 0.25
    {*.tx_pattern_cur *.cmp_done *.cmp_lane_fail *.cmp_lane_mirror *.cmp_lane_skew
      *.cmp_valid_fail *.cmp_track_fail *.align_done *.rx_scr_sync}
    {the PHY units' registered status to the LTSM (pattern in use, pattern compare results,
      alignment and descrambler lock)}}
  {phy_ctrl 0.2
    {u_ltsm.phy.* u_phy_tx.ctrl.* u_phy_rx.ctrl.*}
    {the LTSM's PHY controls (registers) to both PHY units, kept short for the PHY transmit's
      word ready above}}
  {sb_rx_ready 0.75
    {*.sb_train.rx_ready *.sb_linkmgmt.rx_ready}
    {ready of the LTSM and the adapter LSM for a received sideband message: combinational from
      the message through their message match and state checks, into the sideband controller's
      receive register slices}}
  {sb_rx 0.25
    {*.sb_train.rx_* *.sb_linkmgmt.rx_*}
    {received sideband messages from the register slices after the sideband controller's
      receive queues}}
  {sb_tx_ready 0.35
    {*.sb_train.tx_ready *.sb_linkmgmt.tx_ready}
    {the sideband transmit queues' ready (the full compare of the queue's pointers after their
      registers)}}
  {sb_tx 0.25
    {*.sb_train.tx_* *.sb_linkmgmt.tx_*}
    {sideband messages to send, from the registers of the LTSM and the adapter LSM}}
  {sb_lock 0.4
    {u_*.sb_rx_locked u_*.sb_tx_align_done}
    {the sideband controller's receive lock and transmit alignment per module: registers, and
      combinational from sbinit_active (the group below) in SBINIT}}
  {sb_status 0.25
    {u_*.sb_msg_module u_*.sb_partner_restart u_*.sbinit_active u_*.sb_module_up u_*.sb_up}
    {sideband state between the sideband controller and the LTSM, from registers}}
  {loopback_lanes 0.25
    {u_phy_tx.afe_tx_data u_phy_tx.afe_tx_valid u_phy_tx.afe_tx_track u_phy_rx.lb_tx_data
      u_phy_rx.lb_tx_valid u_phy_rx.lb_tx_track}
    {the PHY transmit's lane registers, pins of the block that also feed the PHY receive's
      near-end loopback: the pin keeps its 20 % output delay and more}}
}

# Budget of one unit port bit, named <instance>.<port>[bit] or <instance>.<port>: a list of
# kind (pin or unit), arrival fraction and group name. A port without a group or pin rule stops.
proc dnb_port_budget {name} {
  regsub {\[[0-9]+\]$} $name {} base
  foreach entry $::dnb_unit_budgets {
    lassign $entry group fraction patterns
    foreach pattern $patterns {
      if {$pattern eq $name || [string match $pattern $base]} {
        return [list unit $fraction $group]
      }
    }
  }
  regsub {^[A-Za-z0-9_]+\.} $base {} port
  foreach pattern $::dnb_pin_patterns {
    if {[string match $pattern $port]} {
      return [list pin $::dnb_io_fraction pin]
    }
  }
  error "dnb_d2d.sdc: no budget for unit port $name (add it to a group of dnb_unit_budgets)"
}

proc dnb_port_domain {name} {
  regsub {\[[0-9]+\]$} $name {} base
  foreach {pattern clk} $::dnb_port_domains {
    if {[string match $pattern $base]} {
      return $clk
    }
  }
  if {$::dnb_unit_mode || $::dnb_query_mode} {
    return lclk
  }
  error "dnb_d2d.sdc: port $name matches no clock domain rule"
}

# Budget of a port of the current design: {kind fraction}. At the top and for a module alone
# every port is a pin. In the top's own logic a port named <instance>.<port> faces that unit
# port, and any other port is a pin; in a unit every port is looked up as u_<unit>.<port>.
proc dnb_design_port_budget {name} {
  regsub -all {\\} $name {} name
  if {!$::dnb_unit_mode || $::dnb_unit eq "alone"} {
    return [list pin $::dnb_io_fraction]
  }
  if {$::dnb_unit eq "top"} {
    if {[string first . $name] < 0} {
      return [list pin $::dnb_io_fraction]
    }
    return [lrange [dnb_port_budget $name] 0 1]
  }
  return [lrange [dnb_port_budget "u_$::dnb_unit.$name"] 0 1]
}

# Clock domain of a port of the current design (the top's own logic: that of the unit port).
proc dnb_design_port_domain {name} {
  regsub -all {\\} $name {} name
  if {$::dnb_unit eq "top"} {
    regsub {^[A-Za-z0-9_]+\.} $name {} name
  }
  return [dnb_port_domain $name]
}

if {$dnb_query_mode} {
  return
}

# ------------------------------------------------------------------------------------------------
# Clocks of the design
# ------------------------------------------------------------------------------------------------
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
set dnb_clock_names [dict keys $dnb_clock_periods]

# ------------------------------------------------------------------------------------------------
# Input and output delays of every port
# ------------------------------------------------------------------------------------------------
# Ports sorted by clock, kind and fraction; one set_input_delay and one set_output_delay per sort.
set dnb_in_sorts [dict create]
set dnb_out_sorts [dict create]
foreach direction {in out} {
  set ports [expr {$direction eq "in" ? [all_inputs -no_clocks] : [all_outputs]}]
  foreach port $ports {
    set name [get_name $port]
    set clk [dnb_design_port_domain $name]
    if {![dict exists $dnb_clock_periods $clk]} {
      error "dnb_d2d.sdc: port $name is in $clk, which has no clock port"
    }
    dict lappend dnb_${direction}_sorts [list $clk {*}[dnb_design_port_budget $name]] $port
  }
}
# Reference register of each clock for the ports that face another unit: of the unit's
# rising-edge flip-flops on that clock, the one whose clock pin has the first name in sorted
# order (the same register before and after clock-tree synthesis, which keeps instance names).
# Pins of the block keep the clock port as reference: the logic outside the block may be clocked
# as early as the clock pin, so the hold check from a pin keeps the whole insertion delay of the
# tree. A clock with no flip-flop in the unit keeps the clock port for every port.
set dnb_ref_pins [dict create]
if {$dnb_unit_mode} {
  foreach clk $dnb_clock_names {
    set ref_names {}
    foreach pin [all_registers -rise_clock [get_clocks $clk] -edge_triggered -clock_pins] {
      set cell [get_cells -of_objects $pin]
      if {[string match "DFFH*" [get_property $cell ref_name]]} {
        lappend ref_names [get_full_name $pin]
      }
    }
    if {[llength $ref_names] > 0} {
      dict set dnb_ref_pins $clk [get_pins [lindex [lsort $ref_names] 0]]
    }
  }
}
proc dnb_reference_args {clk kind} {
  if {$kind eq "pin" || ![dict exists $::dnb_ref_pins $clk]} {
    return {}
  }
  return [list -reference_pin [dict get $::dnb_ref_pins $clk]]
}

dict for {sort ports} $dnb_in_sorts {
  lassign $sort clk kind fraction
  set period [dict get $dnb_clock_periods $clk]
  set min_delay [expr {$kind eq "pin" ? $dnb_pin_in_min_delay : $dnb_unit_in_min_delay}]
  set ref [dnb_reference_args $clk $kind]
  set_input_delay -max [expr {$period * $fraction}] -clock [get_clocks $clk] {*}$ref $ports
  set_input_delay -min $min_delay -clock [get_clocks $clk] {*}$ref $ports
}
dict for {sort ports} $dnb_out_sorts {
  lassign $sort clk kind fraction
  set period [dict get $dnb_clock_periods $clk]
  # A pin keeps its fraction for the outside; a unit output leaves (1 - x) periods to the
  # receivers.
  set max_delay [expr {$kind eq "pin" ? $period * $fraction : $period * (1.0 - $fraction)}]
  set ref [dnb_reference_args $clk $kind]
  set_output_delay -max $max_delay -clock [get_clocks $clk] {*}$ref $ports
  set_output_delay -min [expr {-$dnb_out_hold}] -clock [get_clocks $clk] {*}$ref $ports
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
# (A unit has no reset input pin of the block: its reset ports come from dnb_rst_sync. The top's
# own logic has the four reset pins.)
if {!$dnb_unit_mode || $dnb_unit eq "top"} {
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
