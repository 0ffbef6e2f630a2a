rtl/tx_bridge/dnb_tx_pkg.sv
rtl/tx_bridge/dnb_tracker_if.sv
rtl/tx_bridge/dnb_tx_link_view.sv
rtl/tx_bridge/dnb_tx_tag_table.sv
rtl/tx_bridge/dnb_tx_tracker.sv
rtl/tx_bridge/dnb_tx_wconv_ax.sv
rtl/tx_bridge/dnb_tx_ax_intake.sv
rtl/tx_bridge/dnb_tx_wdb.sv
rtl/tx_bridge/dnb_tx_w_path.sv
rtl/tx_bridge/dnb_tx_rsp_intake.sv
rtl/tx_bridge/dnb_tx_axis_split.sv
rtl/tx_bridge/dnb_tx_strm_intake.sv
rtl/tx_bridge/dnb_tx_evt_cdc.sv
rtl/tx_bridge/dnb_tx_credits.sv
rtl/tx_bridge/dnb_tx_msg_out.sv
rtl/tx_bridge/dnb_tx_lclk.sv
rtl/tx_bridge/dnb_tx_bridge.sv
