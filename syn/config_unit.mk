# ORFS design configuration of one unit of a shipped configuration, synthesized as its own top
# (make synth CONFIG=bbdfe runs it for each unit; syn/README.rst). Takes every setting of
# syn/config_$(DNB_CONFIG).mk; the design is the unit's module, cut out of the elaborated
# configuration by syn/unit_extract.tcl into this run's 1_1_yosys_canonicalize.rtlil, so the flow
# reads no source itself. DNB_CONFIG (rfctl or bbdfe) and DNB_UNIT (the unit's name) come from
# syn/synth.mk.
ifeq ($(strip $(DNB_CONFIG)),)
  $(error DNB_CONFIG is not set: run through syn/synth.mk)
endif
ifeq ($(strip $(DNB_UNIT)),)
  $(error DNB_UNIT is not set: run through syn/synth.mk)
endif

include $(dir $(lastword $(MAKEFILE_LIST)))config_$(DNB_CONFIG).mk

export DESIGN_NAME = dnb_unit_$(DNB_UNIT)
# syn/dnb_d2d.sdc in unit mode: clock ports by name (clk is lclk), the top's periods, the pin
# delays, the unit-boundary budgets of the unit's ports (DNB_UNIT names it), the same crossing
# exceptions.
export DNB_SDC_UNIT = 1
export DNB_UNIT
