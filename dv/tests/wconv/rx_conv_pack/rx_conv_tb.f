rtl/pkg/dnb_pkg.sv
rtl/tx_bridge/dnb_tx_pkg.sv
rtl/rx_bridge/dnb_rx_pkg.sv
rtl/rx_bridge/dnb_rx_conv_place.sv
rtl/rx_bridge/dnb_rx_r_pack.sv
dv/tests/wconv/rx_conv_pack/dnb_tb_rx_conv.sv
