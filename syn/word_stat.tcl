# Word-level statistics of an elaborated configuration (Yosys), for syn/word_stat.py: reads the
# RTLIL that the flow's read step wrote (DNB_ELAB_RTLIL, top DNB_TOP), runs the coarse part of
# the flow's synthesis with the hierarchy kept (no flattening, no mapping) and writes
# "stat -width -json" to DNB_WORD_JSON. Run as: yosys -c syn/word_stat.tcl
yosys read_rtlil $::env(DNB_ELAB_RTLIL)
yosys hierarchy -check -top $::env(DNB_TOP)
yosys synth -top $::env(DNB_TOP) -run :fine
yosys tee -q -o $::env(DNB_WORD_JSON) stat -width -json
