# Settings of the OpenROAD flow scripts (ORFS) shared by both shipped configurations, ASAP7.
# Included by syn/config_rfctl.mk and syn/config_bbdfe.mk after they set DESIGN_NAME and
# DNB_FILE_LIST (the configuration's file list, relative to the repository root).
# ORFS includes the configuration before the platform's config.mk, so every "?=" default of the
# platform that is set here keeps the value set here.

DNB_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DNB_ROOT := $(abspath $(DNB_SYN_DIR)/..)

# ------------------------------------------------------------------------------------------------
# Sources: the file lists of the repository, read with "-f" semantics (paths relative to the
# repository root, nested lists as "-f LIST"), expanded into absolute paths in list order, so that
# VERILOG_FILES is a plain file list for the flow's slang call and for its dependency check.
# A word the expansion does not understand (an option other than -f, an absolute path, a
# comment) stops the flow.
# The functions expand to nothing without an argument: ORFS expands every variable once to list
# the flow's settings.
# ------------------------------------------------------------------------------------------------
dnb_flist = $(if $(1),$(call dnb_flist_words,$(shell cat $(DNB_ROOT)/$(1)),$(1)))
dnb_flist_words = $(if $(1),$(call dnb_flist_word,$(1),$(2)))
dnb_flist_word = $(if $(filter -f,$(firstword $(1))), \
  $(call dnb_flist,$(word 2,$(1))) \
  $(call dnb_flist_words,$(wordlist 3,$(words $(1)),$(1)),$(2)), \
  $(if $(filter -% +% /% #%,$(firstword $(1))), \
    $(error $(2): unsupported file list entry '$(firstword $(1))'), \
    $(DNB_ROOT)/$(firstword $(1)) \
    $(call dnb_flist_words,$(wordlist 2,$(words $(1)),$(1)),$(2))))

ifeq ($(strip $(DNB_FILE_LIST)),)
  $(error DNB_FILE_LIST is not set: include this file from syn/config_<configuration>.mk)
endif
export VERILOG_FILES := $(strip $(call dnb_flist,$(DNB_FILE_LIST)))
DNB_MISSING_FILES := $(filter-out $(wildcard $(VERILOG_FILES)),$(VERILOG_FILES))
ifneq ($(DNB_MISSING_FILES),)
  $(error $(DNB_FILE_LIST) names missing files: $(DNB_MISSING_FILES))
endif

export PLATFORM = asap7
export SDC_FILE = $(DNB_SYN_DIR)/dnb_d2d.sdc

# ------------------------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------------------------
# The design is SystemVerilog (packages, interfaces, struct parameters): read it with slang. The
# flow defines SYNTHESIS, so the RAM wrappers instantiate the ASAP7 memory macros for arrays over
# 4,096 bits; DNB_ASAP7_CELLS makes the clock-gate wrapper use the ASAP7 clock-gating cell.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -D DNB_ASAP7_CELLS
# slang stops elaboration after 4,000 iterations of the loops of one constant evaluation or
# procedural block by default; the PHY's lane-select prefix network (procedural loops over the
# levels, the 136 lanes and the thermometer additions of Baseband-DFE) takes more. The limit only
# bounds elaboration work; it does not change the design.
export SYNTH_SLANG_ARGS = --unroll-limit=100000
# Coarse synthesis without its own ABC pass: the flow maps the logic with ABC once, after the
# flip-flops are mapped; a second ABC run inside "synth" only adds run time.
export SYNTH_ARGS = -noabc
# No full-adder extraction onto the ASAP7 adder cells: leave adders to ABC like the other logic.
export ADDER_MAP_FILE =
# ABC's delay target: the period of the two fastest clocks (lclk, aclk: 500 MHz). Set here because
# the flow's guess from the SDC text cannot read the Tcl variables of syn/dnb_d2d.sdc.
export ABC_CLOCK_PERIOD_IN_PS = 2000

# ------------------------------------------------------------------------------------------------
# Memory macros: the single-port SRAM (fakeram7_*) and 1R1W register-file (fakeregfile_*) macros
# that the RAM wrappers choose from (rtl/common/tech/asap7). The flow reads their Liberty files as
# black boxes in synthesis and their LEFs for placement. The macro Liberty files have one corner
# only; both timing corners use them.
# ------------------------------------------------------------------------------------------------
DNB_MACROS = $(notdir $(basename $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram7_*.lef \
  $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_*.lef)))
export ADDITIONAL_LEFS = $(foreach m,$(DNB_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DNB_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# ------------------------------------------------------------------------------------------------
# Timing corners (ASAP7 units: ps, fF). Synthesis maps to the slow corner (WC: SS, 0.63 V, 100 C);
# timing reports cover WC for setup and BC (FF, 0.77 V, 25 C) for hold.
# ------------------------------------------------------------------------------------------------
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------------------------
# Floorplan and placement (used from the floorplan step on)
# ------------------------------------------------------------------------------------------------
# Keep-out of 2 um around each macro, the halo that the RAM wrappers' macro choice assumes.
export MACRO_PLACE_HALO = 2 2
