rtl/pkg/dnb_pkg.sv
rtl/pkg/dnb_phy_pkg.sv
rtl/pkg/dnb_reg_pkg.sv
rtl/phy_rx/dnb_margin_pkg.sv
rtl/pkg/dnb_fdi_if.sv
rtl/pkg/dnb_rdi_if.sv
rtl/pkg/dnb_msg_if.sv
rtl/pkg/dnb_msg_rx_if.sv
rtl/pkg/dnb_credit_if.sv
rtl/pkg/dnb_sb_msg_if.sv
rtl/pkg/dnb_reg_if.sv
rtl/pkg/dnb_link_if.sv
rtl/pkg/dnb_phy_ctrl_if.sv
