// dnb_ltsm_harness: the LTSM unit (dnb_ltsm, Baseband-DFE) with its interfaces, its inputs taken
// from one record and its outputs gathered into another (dnb_ltsm_tb_pkg::ltsm_in_t and
// ltsm_out_t), so the test environment drives and samples it as plain data. No logic of its own.
module dnb_ltsm_harness (
    // Clock and reset
    input  logic                       clk,
    input  logic                       rst_n,
    // Unit inputs and outputs as records
    input  dnb_ltsm_tb_pkg::ltsm_in_t  din,
    output dnb_ltsm_tb_pkg::ltsm_out_t dout
);

  localparam dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE;

  dnb_phy_ctrl_if #(.CFG(CFG)) u_phy ();
  dnb_rdi_if #(.CFG(CFG)) u_rdi ();
  dnb_sb_msg_if u_sb ();

  // Inputs
  assign u_sb.tx_ready         = din.sb_tx_ready;
  assign u_sb.rx_valid         = din.sb_rx_valid;
  assign u_sb.rx_msg           = din.sb_rx_msg;
  assign u_phy.tx_pattern_cur  = din.tx_pattern_cur;
  assign u_phy.tx_align_wrap   = din.tx_align_wrap;
  assign u_phy.cmp_done        = din.cmp_done;
  assign u_phy.cmp_lane_fail   = din.cmp_lane_fail;
  assign u_phy.cmp_lane_mirror = din.cmp_lane_mirror;
  assign u_phy.cmp_lane_skew   = din.cmp_lane_skew;
  assign u_phy.cmp_valid_fail  = din.cmp_valid_fail;
  assign u_phy.cmp_track_fail  = din.cmp_track_fail;
  assign u_phy.align_done      = din.align_done;
  assign u_phy.rx_scr_sync     = din.rx_scr_sync;
  assign u_phy.rx_clk_lock     = din.rx_clk_lock;
  assign u_rdi.lp_state_req    = din.lp_state_req;
  assign u_rdi.lp_stall_ack    = din.lp_stall_ack;
  // Unused RDI data signals of the interface
  assign u_rdi.lp_valid        = 1'b0;
  assign u_rdi.lp_data         = '0;
  assign u_rdi.pl_trdy         = 1'b0;
  assign u_rdi.pl_valid        = 1'b0;
  assign u_rdi.pl_data         = '0;
  assign u_rdi.pl_frame_err    = 1'b0;

  // Outputs
  assign dout.sb_tx_valid      = u_sb.tx_valid;
  assign dout.sb_tx_msg        = u_sb.tx_msg;
  assign dout.sb_rx_ready      = u_sb.rx_ready;
  assign dout.rate             = u_phy.rate;
  assign dout.width            = u_phy.width;
  assign dout.module_active    = u_phy.module_active;
  assign dout.blk_words_log2   = u_phy.blk_words_log2;
  assign dout.scr_en           = u_phy.scr_en;
  assign dout.scr_init         = u_phy.scr_init;
  assign dout.tx_pattern       = u_phy.tx_pattern;
  assign dout.tx_data_en       = u_phy.tx_data_en;
  assign dout.tx_reversed      = u_phy.tx_reversed;
  assign dout.tx_half_upper    = u_phy.tx_half_upper;
  assign dout.tx_fail          = u_phy.tx_fail;
  assign dout.rx_half_upper    = u_phy.rx_half_upper;
  assign dout.rx_fail          = u_phy.rx_fail;
  assign dout.rx_frame_en      = u_phy.rx_frame_en;
  assign dout.cmp_mode         = u_phy.cmp_mode;
  assign dout.cmp_start        = u_phy.cmp_start;
  assign dout.cmp_length       = u_phy.cmp_length;
  assign dout.cmp_err_limit    = u_phy.cmp_err_limit;
  assign dout.pl_state_sts     = u_rdi.pl_state_sts;
  assign dout.pl_stall_req     = u_rdi.pl_stall_req;
  assign dout.pl_rate          = u_rdi.pl_rate;
  assign dout.pl_width         = u_rdi.pl_width;
  assign dout.pl_modules       = u_rdi.pl_modules;

  dnb_ltsm #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .phy               (u_phy.ltsm),
      .rdi               (u_rdi.phy_state),
      .sb_train          (u_sb.client),
      .sb_rx_locked      (din.sb_rx_locked),
      .sb_tx_align_done  (din.sb_tx_align_done),
      .sb_msg_module     (din.sb_msg_module),
      .sb_partner_restart(din.sb_partner_restart),
      .sbinit_active     (dout.sbinit_active),
      .sb_module_up      (dout.sb_module_up),
      .sb_up             (dout.sb_up),
      .afe_rate          (dout.afe_rate),
      .afe_pll_relock_req(dout.afe_pll_relock_req),
      .afe_pll_lock      (din.afe_pll_lock),
      .afe_tx_eq_preset  (dout.afe_tx_eq_preset),
      .afe_rx_eq_preset  (dout.afe_rx_eq_preset),
      .afe_mb_power      (dout.afe_mb_power),
      .link_ctrl         (din.link_ctrl),
      .ltsm_ctrl         (din.ltsm_ctrl),
      .eq_ctrl           (din.eq_ctrl),
      .phy_status        (dout.phy_status),
      .phy_events        (dout.phy_events),
      .err_report        (dout.err_report)
  );

endmodule
