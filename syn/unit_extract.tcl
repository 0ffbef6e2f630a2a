# Cuts one unit out of an elaborated configuration (Yosys, run by syn/synth_units.sh): reads the
# RTLIL that the flow's read step wrote for the whole configuration (DNB_ELAB_RTLIL), keeps the
# module of one instance (DNB_UNIT_MODULE, with the modules below it and the cell library),
# names it DNB_UNIT_TOP and writes it as the canonical RTLIL of the unit's run (DNB_UNIT_RTLIL).
yosys read_rtlil $::env(DNB_ELAB_RTLIL)
yosys hierarchy -top $::env(DNB_UNIT_MODULE)
yosys rename -top $::env(DNB_UNIT_TOP)
yosys opt_clean -purge
yosys write_rtlil $::env(DNB_UNIT_RTLIL)
