// dnb_ltsm_scn: knobs of one scenario: register control values, the partner's offer and
// behaviour (silent or eager states, injected messages, its MBINIT.REPAIRMB result records),
// sideband lock times and the AFE PLL model's timing. The test tops fill one per scenario;
// defaults give a clean bring-up.
class dnb_ltsm_scn;

  string name;
  // Register control
  ctrl_link_t link_ctrl;
  ctrl_ltsm_t ltsm_ctrl;
  ctrl_eq_t eq_ctrl;
  // Partner
  phy_param_t partner_offer;
  logic [7:0] partner_attempt0;
  ltsm_state_e silent_state;
  silent_e silent_mode;
  bit eager[ltsm_state_e];  // states the partner leaves without the unit's request
  inject_t injects[$];
  int partner_min_delay;  // partner's delay before its own request, per state
  int partner_max_delay;
  repair_rec_t partner_repairmb_rec[NM];  // the partner's MBINIT.REPAIRMB result per module
  // Sideband lock (cycles after SBINIT entry); a negative value never locks
  longint dut_lock_cycles[NM];
  longint partner_ready_cycles[NM];
  // AFE PLL
  bit pll_start_unlocked;
  longint pll_relock_cycles;  // lock low after a relock request; negative: never again
  longint rx_clk_extra_cycles;  // forwarded clock relocks this much after the PLL
  // Sideband latency (lclk cycles one way)
  longint sb_lat_hdr;
  longint sb_lat_data;
  int tx_ready_pct;

  function new(string n);
    name = n;
    link_ctrl = '0;
    link_ctrl.link_en = 1'b1;
    link_ctrl.format_mask = CFG.formats;
    link_ctrl.max_rate = CFG.max_rate;
    link_ctrl.max_modules = 3'(NM);
    link_ctrl.max_width = WIDTH_FULL;
    ltsm_ctrl.sbinit_timeout = TMR_SBINIT_TIMEOUT_TEST;
    ltsm_ctrl.mbinit_timeout = TMR_MBINIT_TIMEOUT_TEST;
    ltsm_ctrl.mbtrain_timeout = TMR_MBTRAIN_TIMEOUT_TEST;
    ltsm_ctrl.linkinit_timeout = TMR_LINKINIT_TIMEOUT_TEST;
    ltsm_ctrl.resend_timeout = TMR_RESEND_TIMEOUT_TEST;
    ltsm_ctrl.resend_limit = TMR_RESEND_LIMIT_TEST;
    ltsm_ctrl.pll_relock = TMR_PLL_RELOCK_TEST;
    ltsm_ctrl.compare_length = TMR_COMPARE_LENGTH_TEST;
    ltsm_ctrl.lane_err_limit = 16'd3;
    for (int m = 0; m < NUM_MODULE_SLOTS; m++) begin
      for (int r = 0; r < NUM_RATES; r++) begin
        eq_ctrl.tx_preset[m][r] = 4'($urandom_range(15));
        eq_ctrl.rx_preset[m][r] = 4'($urandom_range(15));
      end
    end
    partner_offer = dnb_ltsm_ref::local_offer(link_ctrl);
    // Any start, 128 included (the unit starts from 0; rule A1's tie-break for numbers 128
    // apart), and 128 itself in one run out of four.
    partner_attempt0 = 8'($urandom_range(255));
    if ($urandom_range(3) == 0) partner_attempt0 = 8'd128;
    silent_state = LTSM_RESET;
    silent_mode = SIL_NONE;
    eager = '{default: 1'b0};  // no eager state
    injects = {};  // no injected message
    partner_min_delay = 2;
    for (int m = 0; m < NM; m++) partner_repairmb_rec[m] = dnb_ltsm_ref::pass_record();
    partner_max_delay = 40;
    for (int m = 0; m < NM; m++) begin
      dut_lock_cycles[m] = 40 + longint'($urandom_range(60));
      partner_ready_cycles[m] = 200 + longint'($urandom_range(80));
    end
    pll_start_unlocked = 0;
    pll_relock_cycles = 60;
    rx_clk_extra_cycles = 10;
    sb_lat_hdr = 65;
    sb_lat_data = 105;
    tx_ready_pct = 100;
  endfunction

endclass
