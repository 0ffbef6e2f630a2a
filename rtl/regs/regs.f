rtl/regs/dnb_regs_pkg.sv
rtl/regs/dnb_regs_apb.sv
rtl/regs/dnb_regs_access.sv
rtl/regs/dnb_regs_ctrl.sv
rtl/regs/dnb_regs_status.sv
rtl/regs/dnb_regs_counters.sv
rtl/regs/dnb_regs_ferr.sv
rtl/regs/dnb_regs_mbox.sv
rtl/regs/dnb_regs_irq.sv
rtl/regs/dnb_regs_margin.sv
rtl/regs/dnb_regs_fec.sv
rtl/regs/dnb_regs.sv
