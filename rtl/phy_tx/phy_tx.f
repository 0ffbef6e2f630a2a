rtl/phy_tx/dnb_phy_tx_pkg.sv
rtl/phy_tx/dnb_phy_lfsr_bank.sv
rtl/phy_tx/dnb_phy_lane_sel.sv
rtl/phy_tx/dnb_phy_tx_ctrl.sv
rtl/phy_tx/dnb_phy_tx_stripe.sv
rtl/phy_tx/dnb_phy_tx_lane_map.sv
rtl/phy_tx/dnb_phy_tx.sv
