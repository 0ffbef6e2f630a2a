rtl/lsm/dnb_lsm_pkg.sv
rtl/lsm/dnb_gearbox_f68_tx.sv
rtl/lsm/dnb_gearbox_tx.sv
rtl/lsm/dnb_gearbox_f68_rx.sv
rtl/lsm/dnb_gearbox_rx.sv
rtl/lsm/dnb_lsm_timers.sv
rtl/lsm/dnb_lsm_param.sv
rtl/lsm/dnb_lsm_sb.sv
rtl/lsm/dnb_lsm_state_if.sv
rtl/lsm/dnb_lsm_act_if.sv
rtl/lsm/dnb_lsm_msg.sv
rtl/lsm/dnb_lsm_phase.sv
rtl/lsm/dnb_lsm_px.sv
rtl/lsm/dnb_lsm_pm.sv
rtl/lsm/dnb_lsm_link_err.sv
rtl/lsm/dnb_adapter_lsm.sv
rtl/lsm/dnb_adapter.sv
