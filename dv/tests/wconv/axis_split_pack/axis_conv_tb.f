-f rtl/pkg/pkg.f
rtl/tx_bridge/dnb_tx_pkg.sv
rtl/rx_bridge/dnb_rx_pkg.sv
rtl/tx_bridge/dnb_tx_axis_split.sv
rtl/tx_bridge/dnb_tx_strm_intake.sv
rtl/rx_bridge/dnb_rx_axis_pack.sv
rtl/rx_bridge/dnb_rx_strm_out.sv
dv/assertions/dnb_tx_axis_split_sva.sv
dv/assertions/dnb_rx_axis_pack_sva.sv
+incdir+dv/tests/wconv/axis_split_pack
dv/tests/wconv/axis_split_pack/dnb_axis_conv_tb_pkg.sv
dv/tests/wconv/axis_split_pack/dnb_tb_axis_conv.sv
