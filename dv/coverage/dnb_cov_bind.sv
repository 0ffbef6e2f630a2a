// dnb_cov_bind: binds the coverage and measurement probes of the two-die testbench into the RTL:
// the FDI probe (dnb_fdi_probe) into every DUT top (dnb_d2d_top), on its FDI instance u_fdi, the
// credit-level coverage (dnb_cov_credit) into the TX bridge's credit counters (dnb_tx_credits),
// on their ports and the available counts, and the margin coverage (dnb_cov_margin) into the
// margin engine (dnb_phy_rx_margin), on its results RAM writes and status.

bind dnb_d2d_top dnb_fdi_probe u_fdi_probe (
    .clk     (lclk),
    .rst_n   (l_rst_n),
    .lp_valid(u_fdi.lp_valid),
    .pl_trdy (u_fdi.pl_trdy),
    .pl_valid(u_fdi.pl_valid)
);

bind dnb_tx_credits dnb_cov_credit u_cov_credit (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (link_up),
    .credits_load (credits_load),
    .partner_pools(partner_pools),
    .available    (available)
);

bind dnb_phy_rx_margin dnb_cov_margin u_cov_margin (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_we   (ram_we),
    .ram_step (ram_waddr[dnb_margin_pkg::MARGIN_STEP_W-1:0]),
    .ram_wdata(ram_wdata),
    .mode     (mode_q),
    .dir      (dir_q),
    .done     (done),
    .aborted  (aborted),
    .refused  (refused)
);
