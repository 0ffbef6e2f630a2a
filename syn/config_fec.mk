# ORFS design configuration of one FEC unit synthesized alone (top FEC_TOP: dnb_fec_enc or
# dnb_fec_dec), ASAP7, the settings of syn/config_common.mk. The units are in no shipped file list
# yet, so the unit-by-unit flow of make synth cannot cut them out of a configuration; this runs
# the flow directly (syn/README.rst, "FEC units"):
#   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config_fec.mk FEC_TOP=dnb_fec_dec \
#     WORK_HOME=$PWD/build/synth/fec_dec NUM_CORES=2 synth synth-report
FEC_TOP ?= dnb_fec_dec
export DESIGN_NAME = $(FEC_TOP)
DNB_FILE_LIST = rtl/fec/fec.f

include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk

# syn/dnb_d2d.sdc in unit mode for a module alone: clk is lclk (500 MHz), every port with the
# pins' 20 % input and output delays.
export DNB_SDC_UNIT = 1
export DNB_UNIT = alone
