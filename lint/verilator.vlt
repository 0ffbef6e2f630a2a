`verilator_config
// Waivers for `verilator --lint-only -Wall` (scripts/lint.sh). Each waiver names the rule and the
// file (and the lines where it can) and carries its reason in the comment above it. Fix the code
// rather than add a waiver; lint/README.rst lists the waivers in force.

// The shared packages serve both shipped configurations and both the simulation and synthesis
// paths: any one lint target uses only some of their constants, and the configuration functions
// read only some fields of their cfg_t argument. None of these is dead code.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// The margin package holds the fields of the margin region and the offset and counter widths
// shared by the engine, the monitor, the register block and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/phy_rx/dnb_margin_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*.sv" -match "*Signal is not used: 'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*.sv" -match "*Bits of function variable are not used: 'cfg'*"

// dnb_pkg::msg_units takes a whole header unit so that callers pass the unit as received; only
// the type and the strobe/keep presence bits decide the length.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dnb_pkg.sv" -match "*Bits of function variable are not used: 'hdr'*"

// dnb_phy_ctrl_if.rate: the LTSM publishes the current rate to the logical PHY; in this release
// the AFE's word strobes pace both PHY units at every rate, so neither reads it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dnb_phy_ctrl_if.sv" -match "*Signal is not used: 'rate'*"

