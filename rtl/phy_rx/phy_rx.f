rtl/phy_rx/dnb_phy_rx_pkg.sv
rtl/phy_rx/dnb_phy_rx_bit_align.sv
rtl/phy_rx/dnb_phy_rx_lane_check.sv
rtl/phy_rx/dnb_phy_rx_lane_fifo.sv
rtl/phy_rx/dnb_phy_rx_frontend.sv
rtl/phy_rx/dnb_phy_rx_deskew.sv
rtl/phy_rx/dnb_phy_rx_read.sv
rtl/phy_rx/dnb_phy_rx_popcount.sv
rtl/phy_rx/dnb_phy_rx_scr_sync.sv
rtl/phy_rx/dnb_phy_rx_frame.sv
rtl/phy_rx/dnb_phy_rx_cmp.sv
rtl/phy_rx/dnb_phy_rx_err_cnt.sv
rtl/phy_rx/dnb_phy_rx_err_report.sv
rtl/phy_rx/dnb_phy_rx_margin.sv
rtl/phy_rx/dnb_phy_rx_health.sv
rtl/phy_rx/dnb_phy_rx.sv
