// dnb_ltsm_afe_model: the AFE transmit PLL and the forwarded-clock receivers. The PLL is locked
// at 2 GT/s after reset (or unlocked until the first relock request, knob pll_start_unlocked).
// On afe_pll_relock_req the lock drops 2 cycles later and returns pll_relock_cycles after the
// request (never, for a negative value); the knob sets a lock earlier than TMR_PLL_RELOCK to
// check that the timer, not the lock, ends the wait. The forwarded-clock lock rx_clk_lock[m], as
// the logical PHY receive gives it to the LTSM (synchronized there), is 1 for the active
// modules once the partner powered its mainband (MBINIT.CAL on), and low from the relock until
// rx_clk_extra_cycles after the PLL lock (the partner's forwarded clock relocks later).
class dnb_ltsm_afe_model;

  dnb_ltsm_scn scn;
  bit          locked;
  longint      drop_t;
  longint      lock_t;
  bit          relocking;
  longint      rx_low_from;
  longint      rx_low_until;

  function new(dnb_ltsm_scn s);
    scn = s;
    locked = !s.pll_start_unlocked;
    relocking = 0;
    rx_low_from = -1;
    rx_low_until = -1;
  endfunction

  function void step(longint now, ltsm_out_t o, ltsm_state_e partner_state, int active_m,
                     ref ltsm_in_t nxt);
    bit partner_on;
    if (o.afe_pll_relock_req) begin
      relocking = 1;
      drop_t = now + 2;
      lock_t = (scn.pll_relock_cycles < 0) ? -1 : now + scn.pll_relock_cycles;
      rx_low_from = now + 2;
      rx_low_until = (scn.pll_relock_cycles < 0) ? 64'sh7fff_ffff_ffff :
          now + scn.pll_relock_cycles + scn.rx_clk_extra_cycles;
    end
    if (relocking && now >= drop_t) locked = 0;
    if (relocking && lock_t >= 0 && now >= lock_t) begin
      locked = 1;
      relocking = 0;
    end
    nxt.afe_pll_lock = locked;
    partner_on = partner_state inside {[LTSM_MBINIT_CAL : LTSM_ACTIVE]};
    for (int m = 0; m < NM; m++) begin
      nxt.rx_clk_lock[m] = partner_on && (m < active_m) &&
          !(now >= rx_low_from && now < rx_low_until);
    end
  endfunction

endclass
