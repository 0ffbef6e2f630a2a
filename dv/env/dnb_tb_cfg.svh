// dnb_tb_cfg: the knobs of a run, with their defaults, each overridable by a plusarg (name in
// brackets). Created by the testbench top at time zero; apply_clocks() sets the clock periods and
// phases before the clocks start, apply_afe() writes the front-end and channel defaults into the
// knob interface of one direction. A test changes knobs afterwards through the die handles
// (dnb_die::afe_rx, afe_tx) in its configure() step or at any time in its body.
class dnb_tb_cfg;

  // Run control
  string test_name = "";  // [TEST]
  longint watchdog_cycles = 2_000_000;  // [WATCHDOG_CYCLES] die A link-clock cycles
  int link_up_timeout = 200_000;  // [LINK_UP_TIMEOUT] link-clock cycles, bring-up
  int apb_timeout = 2_000;  // [APB_TIMEOUT] APB clock cycles for PREADY
  int poll_interval = 20;  // [POLL_INTERVAL] APB clock cycles between status polls
  int drain_timeout = 100_000;  // [DRAIN_TIMEOUT] cycles for the end-of-test drain

  // Clocks (picoseconds). Both link clocks have the same period (frequency-locked dies) and a
  // fixed phase offset; the sideband clocks share one period as well; the others are free.
  int lclk_ps = 2000;  // [LCLK_PS]
  int lclk_b_phase_ps = 700;  // [LCLK_B_PHASE_PS] must not be 0 or a whole period
  int aclk_a_ps = 1960;  // [ACLK_A_PS]
  int aclk_b_ps = 2040;  // [ACLK_B_PS]
  int pclk_a_ps = 10000;  // [PCLK_A_PS]
  int pclk_b_ps = 9700;  // [PCLK_B_PS]
  int sbclk_ps = 10000;  // [SBCLK_PS]
  int sbclk_b_ps = 0;  // [SBCLK_B_PS] 0: same as SBCLK_PS
  int sbclk_b_phase_ps = 3300;  // [SBCLK_B_PHASE_PS]
  // Reset release: each domain of each die at a random time in this window (picoseconds).
  int rst_min_ps = 60_000;  // [RST_MIN_PS]
  int rst_max_ps = 300_000;  // [RST_MAX_PS]

  // Front end and channel defaults, both directions (see dnb_tb_afe_if for the meaning)
  int afe_latency = 6;  // [AFE_LATENCY] cycles
  int afe_skew_max_ui = 0;  // [AFE_SKEW_MAX_UI] random per-lane skew 0..this
  int afe_ber_ppm = 0;  // [AFE_BER_PPM] random errors per million words, data lanes
  int afe_pll_powerup = 64;  // [AFE_PLL_POWERUP] cycles
  int afe_pll_start_unlocked = 0;  // [AFE_PLL_START_UNLOCKED] 0 or 1
  int afe_pll_drop = 4;  // [AFE_PLL_DROP] cycles from request to lock low
  int afe_pll_relock = 100;  // [AFE_PLL_RELOCK] cycles unlocked
  int afe_fwd_lock = 16;  // [AFE_FWD_LOCK] cycles to forwarded-clock lock
  int afe_reversed_to_a = 0;  // [AFE_REVERSED_TO_A] module mask, direction B to A
  int afe_reversed_to_b = 0;  // [AFE_REVERSED_TO_B] module mask, direction A to B
  int afe_sb_delay = 2;  // [AFE_SB_DELAY] sideband words
  int afe_sb_offset = -1;  // [AFE_SB_OFFSET] 0..7, or -1: random per module and direction
  int afe_sb_ber_ppm = 0;  // [AFE_SB_BER_PPM] per million sideband words
  int afe_checks = 1;  // [AFE_CHECKS] AFE port rule checks on the dies' outputs

  function new();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("WATCHDOG_CYCLES=%d", watchdog_cycles));
    void'($value$plusargs("LINK_UP_TIMEOUT=%d", link_up_timeout));
    void'($value$plusargs("APB_TIMEOUT=%d", apb_timeout));
    void'($value$plusargs("POLL_INTERVAL=%d", poll_interval));
    void'($value$plusargs("DRAIN_TIMEOUT=%d", drain_timeout));
    void'($value$plusargs("LCLK_PS=%d", lclk_ps));
    void'($value$plusargs("LCLK_B_PHASE_PS=%d", lclk_b_phase_ps));
    void'($value$plusargs("ACLK_A_PS=%d", aclk_a_ps));
    void'($value$plusargs("ACLK_B_PS=%d", aclk_b_ps));
    void'($value$plusargs("PCLK_A_PS=%d", pclk_a_ps));
    void'($value$plusargs("PCLK_B_PS=%d", pclk_b_ps));
    void'($value$plusargs("SBCLK_PS=%d", sbclk_ps));
    void'($value$plusargs("SBCLK_B_PS=%d", sbclk_b_ps));
    void'($value$plusargs("SBCLK_B_PHASE_PS=%d", sbclk_b_phase_ps));
    void'($value$plusargs("RST_MIN_PS=%d", rst_min_ps));
    void'($value$plusargs("RST_MAX_PS=%d", rst_max_ps));
    void'($value$plusargs("AFE_LATENCY=%d", afe_latency));
    void'($value$plusargs("AFE_SKEW_MAX_UI=%d", afe_skew_max_ui));
    void'($value$plusargs("AFE_BER_PPM=%d", afe_ber_ppm));
    void'($value$plusargs("AFE_PLL_POWERUP=%d", afe_pll_powerup));
    void'($value$plusargs("AFE_PLL_START_UNLOCKED=%d", afe_pll_start_unlocked));
    void'($value$plusargs("AFE_PLL_DROP=%d", afe_pll_drop));
    void'($value$plusargs("AFE_PLL_RELOCK=%d", afe_pll_relock));
    void'($value$plusargs("AFE_FWD_LOCK=%d", afe_fwd_lock));
    void'($value$plusargs("AFE_REVERSED_TO_A=%d", afe_reversed_to_a));
    void'($value$plusargs("AFE_REVERSED_TO_B=%d", afe_reversed_to_b));
    void'($value$plusargs("AFE_SB_DELAY=%d", afe_sb_delay));
    void'($value$plusargs("AFE_SB_OFFSET=%d", afe_sb_offset));
    void'($value$plusargs("AFE_SB_BER_PPM=%d", afe_sb_ber_ppm));
    void'($value$plusargs("AFE_CHECKS=%d", afe_checks));
    if (sbclk_b_ps == 0) sbclk_b_ps = sbclk_ps;
    if (rst_max_ps < rst_min_ps) rst_max_ps = rst_min_ps;
  endfunction

  // Periods and phases of one die's clocks; die B's link clock is offset by lclk_b_phase_ps.
  function void apply_clocks(clkrst_vif_t vif, int die);
    vif.period_ps[vif.DOM_LCLK]  = lclk_ps;
    vif.period_ps[vif.DOM_ACLK]  = (die == DIE_A) ? aclk_a_ps : aclk_b_ps;
    vif.period_ps[vif.DOM_PCLK]  = (die == DIE_A) ? pclk_a_ps : pclk_b_ps;
    vif.period_ps[vif.DOM_SBCLK] = (die == DIE_A) ? sbclk_ps : sbclk_b_ps;
    vif.phase_ps[vif.DOM_LCLK]   = (die == DIE_A) ? 0 : lclk_b_phase_ps;
    vif.phase_ps[vif.DOM_ACLK]   = int'($urandom_range(unsigned'(vif.period_ps[vif.DOM_ACLK] - 1)));
    vif.phase_ps[vif.DOM_PCLK]   = int'($urandom_range(unsigned'(vif.period_ps[vif.DOM_PCLK] - 1)));
    vif.phase_ps[vif.DOM_SBCLK]  = (die == DIE_A) ? 0 : sbclk_b_phase_ps;
  endfunction

  // Random release times, one per domain, inside [rst_min_ps, rst_max_ps].
  function void reset_release_times(output int release_ps[4]);
    foreach (release_ps[d]) begin
      release_ps[d] = int'($urandom_range(unsigned'(rst_max_ps), unsigned'(rst_min_ps)));
    end
  endfunction

  // Defaults of one direction; to_die is the receiving die. Waits until the model has written
  // the dimensions of the receiving die (time zero).
  task apply_afe(afe_vif_t vif, int to_die);
    int reversed_mask;
    wait (vif.num_modules != 0);
    reversed_mask = (to_die == DIE_A) ? afe_reversed_to_a : afe_reversed_to_b;
    vif.latency_cycles = afe_latency;
    vif.pll_powerup_cycles = afe_pll_powerup;
    vif.pll_start_unlocked = afe_pll_start_unlocked != 0;
    vif.pll_drop_cycles = afe_pll_drop;
    vif.pll_relock_cycles = afe_pll_relock;
    vif.fwd_lock_cycles = afe_fwd_lock;
    vif.checks_en = afe_checks != 0;
    for (int m = 0; m < vif.num_modules; m++) begin
      vif.reversed[m] = reversed_mask[m];
      vif.sb_delay_words[m] = afe_sb_delay;
      vif.sb_bit_offset[m] = (afe_sb_offset < 0) ? int'($urandom_range(7)) : afe_sb_offset;
      vif.sb_err_ppm[m] = afe_sb_ber_ppm;
    end
    for (int x = 0; x < vif.lane_count(); x++) begin
      vif.skew_ui[x] = (afe_skew_max_ui == 0) ? 0 :
          int'($urandom_range(unsigned'(afe_skew_max_ui)));
    end
    for (int x = 0; x < vif.num_modules * vif.phys_lanes; x++) vif.err_ppm[x] = afe_ber_ppm;
  endtask

endclass
