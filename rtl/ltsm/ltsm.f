rtl/ltsm/dnb_ltsm_pkg.sv
rtl/ltsm/dnb_ltsm_timer.sv
rtl/ltsm/dnb_ltsm_negotiate.sv
rtl/ltsm/dnb_ltsm_lane_scan.sv
rtl/ltsm/dnb_ltsm_results.sv
rtl/ltsm/dnb_ltsm_map.sv
rtl/ltsm/dnb_ltsm_failover.sv
rtl/ltsm/dnb_ltsm_repair_status.sv
rtl/ltsm/dnb_ltsm_msg_rx.sv
rtl/ltsm/dnb_ltsm_handshake.sv
rtl/ltsm/dnb_ltsm_fsm_if.sv
rtl/ltsm/dnb_ltsm_fsm_core.sv
rtl/ltsm/dnb_ltsm_fsm_init.sv
rtl/ltsm/dnb_ltsm_fsm_train.sv
rtl/ltsm/dnb_ltsm_fsm_link.sv
rtl/ltsm/dnb_ltsm_fsm_error.sv
rtl/ltsm/dnb_ltsm_fsm.sv
rtl/ltsm/dnb_ltsm_drive.sv
rtl/ltsm/dnb_ltsm.sv
