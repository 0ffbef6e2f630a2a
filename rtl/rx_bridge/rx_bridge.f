rtl/rx_bridge/dnb_rx_pkg.sv
rtl/rx_bridge/dnb_rx_conv_place.sv
rtl/rx_bridge/dnb_rx_r_pack.sv
rtl/rx_bridge/dnb_rx_ingress.sv
rtl/rx_bridge/dnb_rx_credit_return.sv
rtl/rx_bridge/dnb_rx_lclk.sv
rtl/rx_bridge/dnb_rx_ax_issue.sv
rtl/rx_bridge/dnb_rx_w_issue.sv
rtl/rx_bridge/dnb_rx_issue_table.sv
rtl/rx_bridge/dnb_rx_tag_pick.sv
rtl/rx_bridge/dnb_rx_b_return.sv
rtl/rx_bridge/dnb_rx_rob.sv
rtl/rx_bridge/dnb_rx_r_return.sv
rtl/rx_bridge/dnb_rx_axis_pack.sv
rtl/rx_bridge/dnb_rx_strm_out.sv
rtl/rx_bridge/dnb_rx_evt_cdc.sv
rtl/rx_bridge/dnb_rx_bridge.sv
