// dnb_ltsm_checker: checks of the unit against the specification, every cycle, and the logs the
// tests inspect afterwards. Checked: the message acceptance table for every pop (with the flush
// at SBINIT and TRAINERROR entry), that a message the table says to pop is popped, that every
// acted-on request, and every request of the handshake that led into the state, is answered (H2)
// and no response is sent without one, the form, state and
// attempt of every transmitted message, SBINIT_DONE_REQ module and lock mask, the compare mode,
// length and error limit in each pattern substate and that a compare follows the partner's
// START_REQ, START_REQ only with the substate's pattern on the lanes, the ALIGN periods of
// DATATRAIN, the per-state outputs (RDI state, sideband status, power, pattern, scrambler, framing,
// presets), the relock floor of MBINIT.CAL and MBTRAIN.SPEEDCHANGE and the receive-clock wait, and
// the ACTIVE outputs against the negotiation. A state's outputs are checked 3 cycles after entry
// (AFE controls follow the state by a cycle); a pop is checked against the state of its cycle and
// of the next one (the state register and the status field may differ by a cycle).
class dnb_ltsm_checker;

  localparam longint SETTLE = 3;
  localparam longint POP_DEADLINE = 64;
  localparam longint RSP_DEADLINE = 40;
  localparam longint FLUSH_WINDOW = 24;

  typedef struct {
    logic [7:0] code;
    logic [1:0] module_idx;
    longint     cycle;
  } owe_t;

  typedef struct {
    longint      cycle;
    sb_msg_t     msg;
    ltsm_state_e state;
    logic [7:0]  attempt;
    ltsm_state_e prev_state;
    logic [7:0]  prev_attempt;
    bit          prev_ok;
  } pend_pop_t;

  dnb_ltsm_scn scn;
  neg_t neg;
  dnb_ltsm_partner partner;

  ltsm_state_e st;
  ltsm_state_e prev_st;
  logic [7:0] cur_att;  // attempt of the current state
  logic [7:0] prev_att;  // attempt of the state left by the last transition
  bit prev_ok;  // that transition keeps its handshake (dnb_ltsm_ref::keeps_handshake)
  longint st_since;
  bit first;
  bit flush_active;
  pend_pop_t pend[$];
  owe_t owed[$];
  longint head_wait;
  // Logs
  trans_rec_t trans[$];
  msg_rec_t txlog[$];
  msg_rec_t poplog[$];
  cmp_rec_t cmps[$];
  relock_rec_t relocks[$];
  err_rec_t errs[$];
  longint train_error_ev[$];
  int ev_stale;
  int exp_stale;
  int flushed;
  // Tracking
  bit prev_relock;
  rate_e prev_rate;
  bit rate_seen;  // prev_rate holds a sampled value (not before the first sample after rst_n)
  longint lock_since;
  longint rxclk_since;
  bit cal_locked_at_entry;
  int wraps_since_rsp;
  bit dt_rsp_popped;
  int start_pops;
  int cmp_count;
  bit sc_done_seen;
  bit cal_done_seen;
  bit dt_switched;
  longint active_t;
  longint early_seen[int];  // code -> first cycle at the head in an earlier state
  logic [7:0] dut_sbinit_att;  // attempt field of the unit's SBINIT_DONE_REQ
  bit dut_sbinit_seen;
  logic [7:0] p_sbinit_att;  // attempt field of the partner's SBINIT_DONE_REQ

  function new(dnb_ltsm_scn s, neg_t n, dnb_ltsm_partner p);
    scn = s;
    neg = n;
    partner = p;
    first = 1;
    prev_ok = 0;
    prev_att = 8'd0;
    cur_att = 8'd0;
    flush_active = 0;
    ev_stale = 0;
    exp_stale = 0;
    flushed = 0;
    head_wait = 0;
    prev_relock = 0;
    rate_seen = 0;
    lock_since = 0;
    rxclk_since = 0;
    active_t = -1;
  endfunction

  static function bit pattern_state(ltsm_state_e s);
    return dnb_ltsm_partner::pattern_state(s);
  endfunction

  static function cmp_mode_e exp_cmp(ltsm_state_e s);
    case (s)
      LTSM_MBINIT_REPAIRCLK: return CMP_TRACK;
      LTSM_MBINIT_REPAIRVAL: return CMP_ALIGN;
      LTSM_MBINIT_REVERSAL: return CMP_LANEID;
      LTSM_MBINIT_REPAIRMB: return CMP_PRBS;
      LTSM_MBTRAIN_DATATRAIN: return CMP_ALIGN_PRBS;
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_RETRAIN,
          LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_LINKINIT,
          LTSM_ACTIVE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      return CMP_NONE;
      default: return CMP_NONE;
    endcase
  endfunction

  static function train_pattern_e exp_pattern(ltsm_state_e s);
    case (s)
      LTSM_MBINIT_REPAIRCLK: return PAT_CLOCK;
      LTSM_MBINIT_REPAIRVAL: return PAT_ALIGN;
      LTSM_MBINIT_REVERSAL: return PAT_LANEID;
      LTSM_MBINIT_REPAIRMB: return PAT_PRBS;
      LTSM_MBTRAIN_DATATRAIN: return PAT_ALIGN;
      LTSM_LINKINIT, LTSM_ACTIVE, LTSM_RETRAIN: return PAT_DATA;
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_MBTRAIN_SPEEDCHANGE,
          LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      return PAT_QUIET;
      default: return PAT_QUIET;
    endcase
  endfunction

  function logic [3:0] mask_m();
    return 4'((32'd1 << neg.m) - 32'd1);
  endfunction

  function int count_tx(logic [7:0] code);
    int n;
    n = 0;
    foreach (txlog[k]) if (txlog[k].msg.hdr[11:4] == code) n++;
    return n;
  endfunction

  function longint first_tx(logic [7:0] code);
    foreach (txlog[k]) if (txlog[k].msg.hdr[11:4] == code) return txlog[k].cycle;
    return -1;
  endfunction

  function longint entered(ltsm_state_e s);
    foreach (trans[k]) if (trans[k].state == s) return trans[k].cycle;
    return -1;
  endfunction

  // Pops of the previous cycle, checked against the state then and now.
  function void check_pops(ltsm_state_e s_now, logic [7:0] a_now);
    while (pend.size() > 0) begin
      pend_pop_t p;
      acc_e a0;
      acc_e a1;
      acc_e a;
      msg_rec_t r;
      p = pend.pop_front();
      a0 = dnb_ltsm_ref::classify(p.state, p.attempt, p.msg, p.prev_state, p.prev_attempt,
                                  p.prev_ok);
      // The state register may already be one state on: the state of the pop is then its past.
      if (s_now != p.state) begin
        a1 = dnb_ltsm_ref::classify(s_now, a_now, p.msg, p.state, p.attempt,
                                    dnb_ltsm_ref::keeps_handshake(p.state, s_now));
      end else begin
        a1 = a0;
      end
      a = (a0 != ACC_WAIT) ? a0 : a1;
      r.cycle = p.cycle;
      r.msg = p.msg;
      r.state = p.state;
      r.attempt = p.attempt;
      r.acc = a;
      poplog.push_back(r);
      if (a == ACC_WAIT) begin
        dnb_ltsm_log::fail($sformatf(
                           "unit popped a message it must leave (state %0d, attempt %0d): %s",
                           p.state,
                           p.attempt,
                           dnb_ltsm_ref::msg_str(
                               p.msg
                           )
                           ));
      end else if (a == ACC_STALE) begin
        exp_stale++;
      end else if (a == ACC_AGAIN) begin
        owe_t o;
        ltsm_state_e ms;
        ms = dnb_ltsm_ref::msg_state(p.msg);
        o.cycle = p.cycle;
        o.code = p.msg.hdr[11:4] + 8'd1;
        o.module_idx = (dnb_ltsm_partner::per_module(ms) && p.msg.hdr[6:4] == TK_RESULT_REQ) ?
            p.msg.hdr[25:24] : 2'd0;
        owed.push_back(o);
      end else if (a == ACC_ACT) begin
        logic [2:0] kind;
        ltsm_state_e ms;
        owe_t o;
        kind = p.msg.hdr[6:4];
        ms = dnb_ltsm_ref::msg_state(p.msg);
        o.cycle = p.cycle;
        o.code = p.msg.hdr[11:4] + 8'd1;
        if (ms == LTSM_SBINIT) o.module_idx = p.msg.hdr[21:20];
        else if (dnb_ltsm_partner::per_module(ms)) o.module_idx = p.msg.hdr[25:24];
        else o.module_idx = 2'd0;
        if (kind == TK_REQ || kind == TK_RESULT_REQ) owed.push_back(o);
        if (p.msg.hdr[11:4] == train_code(LTSM_MBTRAIN_DATATRAIN, TK_RSP)) begin
          dt_rsp_popped   = 1;
          wraps_since_rsp = 0;
        end
        if (kind == TK_REQ && pattern_state(ms)) start_pops++;
        if (p.msg.hdr[11:4] == SB_SBINIT_DONE_REQ) p_sbinit_att = p.msg.hdr[19:12];
      end
    end
  endfunction

  function void check_tx(longint now, ltsm_out_t o, ltsm_in_t cur);
    sb_msg_t m;
    sb_hdr_t h;
    ltsm_state_e ms;
    msg_rec_t r;
    m = o.sb_tx_msg;
    h = sb_hdr_t'(m.hdr);
    ms = dnb_ltsm_ref::msg_state(m);
    r.cycle = now;
    r.msg = m;
    r.state = st;
    r.attempt = o.phy_status.attempt;
    r.acc = ACC_ACT;
    txlog.push_back(r);
    dnb_ltsm_log::info($sformatf("unit (state %0d) sends %s", st, dnb_ltsm_ref::msg_str(m)), 2);
    void'(dnb_ltsm_log::check(
        h.msg_class == SB_CLS_TRAIN && sb_code_known(
            SB_CLS_TRAIN, h.code
        ) && h.has_data == sb_code_has_data(
            SB_CLS_TRAIN, h.code
        ) && m.has_data == h.has_data && h.rsvd3 == 1'b0 && h.rsvd22 == 2'b00 &&
            (h.has_data || m.data == 64'd0),
        $sformatf(
            "malformed message from the unit: %s (has_data %0d)",
            dnb_ltsm_ref::msg_str(
                m
            ),
            m.has_data)
    ));
    void'(dnb_ltsm_log::check(
        ms == st || ms == prev_st,
        $sformatf(
            "unit in state %0d sends a message of state %0d: %s", st, ms, dnb_ltsm_ref::msg_str(m))
    ));
    if (!(st inside {LTSM_RESET, LTSM_SBINIT}) && ms != LTSM_SBINIT) begin
      // A message of the state left carries that state's attempt.
      void'(dnb_ltsm_log::check(
          h.attempt == o.phy_status.attempt || (ms == prev_st && ms != st && h.attempt == prev_att),
          $sformatf(
              "message attempt %0d differs from TRAIN_STATUS.ATTEMPT %0d",
              h.attempt,
              o.phy_status.attempt)
      ));
    end
    if (h.code == SB_SBINIT_DONE_REQ) begin
      int mm;
      if (dut_sbinit_seen) begin
        void'(dnb_ltsm_log::check(h.attempt == dut_sbinit_att,
                                  "SBINIT_DONE_REQ attempt changes within SBINIT"));
      end
      dut_sbinit_att = h.attempt;
      dut_sbinit_seen = 1;
      mm = int'(h.sb_module);
      if (dnb_ltsm_log::check(mm < NM, $sformatf("SBINIT_DONE_REQ on module %0d", mm))) begin
        void'(dnb_ltsm_log::check(
            cur.sb_rx_locked[mm] && cur.sb_tx_align_done[mm],
            $sformatf(
                "SBINIT_DONE_REQ on module %0d before its lock and tail", mm)
        ));
        void'(dnb_ltsm_log::check(
            m.hdr[24+mm] && (m.hdr[27:24] & ~4'(cur.sb_rx_locked)) == 0,
            $sformatf(
                "SBINIT_DONE_REQ lock mask 0x%h, receivers locked 0x%h",
                m.hdr[27:24],
                cur.sb_rx_locked)
        ));
      end
    end
    // Responses
    if (h.code[2:0] == TK_RSP || h.code[2:0] == TK_RESULT_RSP) begin
      logic [1:0] mod;
      int idx;
      if (ms == LTSM_SBINIT) mod = h.sb_module;
      else if (dnb_ltsm_partner::per_module(ms) && h.code[2:0] == TK_RESULT_RSP) mod = m.hdr[25:24];
      else mod = 2'd0;
      idx = -1;
      foreach (owed[k]) begin
        if (idx < 0 && owed[k].code == h.code && owed[k].module_idx == mod) idx = k;
      end
      if (idx < 0) begin
        dnb_ltsm_log::fail(
            $sformatf("unit sends a response no request asked for: %s", dnb_ltsm_ref::msg_str(m)));
      end else begin
        owed.delete(idx);
      end
      if (h.code[2:0] == TK_RSP && pattern_state(ms) && ms == st) begin
        void'(dnb_ltsm_log::check(cmp_count > 0, $sformatf(
                                  "START_RSP of state %0d sent before the compare started", ms)));
      end
    end
    // Requests that wait for a local condition
    if (pattern_state(ms) && h.code[2:0] == TK_REQ) begin
      void'(dnb_ltsm_log::check(
          cur.tx_pattern_cur == exp_pattern(
              ms
          ),
          $sformatf(
              "START_REQ of state %0d with pattern %0d on the lanes, expected %0d",
              ms,
              cur.tx_pattern_cur,
              exp_pattern(
                  ms
              ))
      ));
    end
    if (h.code == SB_CAL_DONE_REQ && !cal_done_seen) begin
      cal_done_seen = 1;
      void'(dnb_ltsm_log::check(
          now - st_since >= longint'(CAL_WAIT_CYCLES),
          $sformatf(
              "CAL_DONE_REQ %0d cycles after MBINIT.CAL entry, CAL_WAIT_CYCLES %0d",
              now - st_since,
              CAL_WAIT_CYCLES)
      ));
      // MBINIT.CAL runs at 2 GT/s: a die that kept another rate through RESET has relocked by
      // now (every rate change comes with a relock request, checked in step()).
      void'(dnb_ltsm_log::check(
          o.afe_rate == RATE_GT2, $sformatf("CAL_DONE_REQ with afe_rate %0d", o.afe_rate)
      ));
      if (!cal_locked_at_entry) begin
        void'(dnb_ltsm_log::check(
            relocks.size() > 0 && relocks[$].cycle >= st_since - 1,
            "PLL unlocked at MBINIT.CAL entry and no relock request"
        ));
      end
      if (relocks.size() > 0 && relocks[$].cycle >= st_since - 1) begin
        void'(dnb_ltsm_log::check(
            now - relocks[$].cycle >= longint'(scn.ltsm_ctrl.pll_relock),
            $sformatf(
                "CAL_DONE_REQ %0d cycles after the relock request, TMR_PLL_RELOCK %0d",
                now - relocks[$].cycle,
                scn.ltsm_ctrl.pll_relock)
        ));
        void'(dnb_ltsm_log::check(
            cur.afe_pll_lock && now - lock_since >= 2, "CAL_DONE_REQ without PLL lock"
        ));
      end
    end
    if (h.code == SB_SPEEDCHANGE_DONE_REQ && !sc_done_seen) begin
      bit relocked;
      sc_done_seen = 1;
      relocked = relocks.size() > 0 && relocks[$].cycle >= st_since - 1;
      if (neg.rate != RATE_GT2) begin
        if (dnb_ltsm_log::check(
                relocked, "no relock request in MBTRAIN.SPEEDCHANGE to a new rate"
            )) begin
          void'(dnb_ltsm_log::check(
              relocks[$].rate == neg.rate,
              $sformatf(
                  "relock to rate %0d, negotiated %0d", relocks[$].rate, neg.rate)
          ));
          void'(dnb_ltsm_log::check(
              now - relocks[$].cycle >= longint'(scn.ltsm_ctrl.pll_relock),
              $sformatf(
                  "SPEEDCHANGE_DONE_REQ %0d cycles after relock, TMR_PLL_RELOCK %0d (lock at %0d)",
                  now - relocks[$].cycle,
                  scn.ltsm_ctrl.pll_relock,
                  scn.pll_relock_cycles)
          ));
        end
      end else begin
        void'(
            dnb_ltsm_log::check(!relocked, "relock request in SPEEDCHANGE without a rate change"));
      end
      void'(dnb_ltsm_log::check(
          cur.afe_pll_lock && now - lock_since >= 2, "SPEEDCHANGE_DONE_REQ without PLL lock"
      ));
      void'(dnb_ltsm_log::check(
          (cur.rx_clk_lock & NM'(mask_m())) == NM'(mask_m()) && now - rxclk_since >= 1,
          "SPEEDCHANGE_DONE_REQ before the receive clock lock of every active module"
      ));
    end
  endfunction

  function void check_outputs(longint now, ltsm_out_t o);
    train_pattern_e ep;
    bit mb_on;
    if (now - st_since < SETTLE) return;
    // RDI state (first training only in these tests)
    case (st)
      LTSM_ACTIVE:
      void'(dnb_ltsm_log::check(
          o.pl_state_sts == RDI_STS_ACTIVE, $sformatf("pl_state_sts %0d in ACTIVE", o.pl_state_sts)
      ));
      LTSM_TRAINERROR:
      void'(dnb_ltsm_log::check(
          o.pl_state_sts == RDI_STS_LINKERROR,
          $sformatf(
              "pl_state_sts %0d in TRAINERROR", o.pl_state_sts)
      ));
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_MBINIT_REPAIRCLK,
          LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB, LTSM_RETRAIN,
          LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_DATATRAIN, LTSM_MBTRAIN_REPAIR,
          LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_LINKINIT, LTSM_L1, LTSM_L2:
      void'(dnb_ltsm_log::check(
          o.pl_state_sts == RDI_STS_RESET,
          $sformatf(
              "pl_state_sts %0d in state %0d of a first training", o.pl_state_sts, st)
      ));
      default:
      void'(dnb_ltsm_log::check(
          o.pl_state_sts == RDI_STS_RESET,
          $sformatf(
              "pl_state_sts %0d in state %0d of a first training", o.pl_state_sts, st)
      ));
    endcase
    void'(dnb_ltsm_log::check(o.pl_stall_req == 1'b0, "pl_stall_req without leaving ACTIVE"));
    void'(dnb_ltsm_log::check(
        o.sbinit_active == (st == LTSM_SBINIT),
        $sformatf(
            "sbinit_active %0d in state %0d", o.sbinit_active, st)
    ));
    if (st inside {LTSM_RESET, LTSM_SBINIT}) begin
      void'(dnb_ltsm_log::check(!o.sb_up && !o.phy_status.sb_up,
                                $sformatf("sb_up in state %0d", st)));
    end else if (st inside {[LTSM_MBINIT_PARAM : LTSM_ACTIVE]}) begin
      void'(dnb_ltsm_log::check(o.sb_up && o.phy_status.sb_up,
                                $sformatf("sb_up 0 in state %0d", st)));
    end
    void'(dnb_ltsm_log::check(
        o.tx_data_en == (st == LTSM_ACTIVE),
        $sformatf(
            "tx_data_en %0d in state %0d", o.tx_data_en, st)
    ));
    void'(dnb_ltsm_log::check(
        o.scr_init ==
            !(st inside {LTSM_MBTRAIN_DATATRAIN, LTSM_LINKINIT, LTSM_ACTIVE, LTSM_RETRAIN}),
        $sformatf(
            "scr_init %0d in state %0d", o.scr_init, st)
    ));
    mb_on = st inside {[LTSM_MBINIT_CAL : LTSM_ACTIVE]};
    for (int m = 0; m < NM; m++) begin
      mb_power_e e;
      e = (mb_on && m < neg.m) ? MB_ON : MB_OFF;
      if (st inside {LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_TRAINERROR} || mb_on) begin
        void'(dnb_ltsm_log::check(
            mb_power_e'(o.afe_mb_power[2*m+:2]) == e,
            $sformatf(
                "afe_mb_power[%0d] %0d in state %0d, expected %0d",
                m,
                o.afe_mb_power[2*m+:2],
                st,
                e)
        ));
      end
    end
    ep = exp_pattern(st);
    if (st == LTSM_MBTRAIN_DATATRAIN) begin
      void'(dnb_ltsm_log::check(
          o.tx_pattern inside {PAT_ALIGN, PAT_PRBS},
          $sformatf(
              "tx_pattern %0d in DATATRAIN", o.tx_pattern)
      ));
    end else if (st != LTSM_RETRAIN) begin
      void'(dnb_ltsm_log::check(
          o.tx_pattern == ep,
          $sformatf(
              "tx_pattern %0d in state %0d, expected %0d", o.tx_pattern, st, ep)
      ));
    end
    if (st inside {LTSM_LINKINIT, LTSM_ACTIVE}) begin
      void'(dnb_ltsm_log::check(o.rx_frame_en, $sformatf("rx_frame_en 0 in state %0d", st)));
    end else if (st inside {[LTSM_SBINIT : LTSM_MBINIT_REPAIRMB], LTSM_MBTRAIN_SPEEDCHANGE,
                            LTSM_MBTRAIN_DATATRAIN}) begin
      void'(dnb_ltsm_log::check(!o.rx_frame_en, $sformatf("rx_frame_en 1 in state %0d", st)));
    end
    // Presets: 2 GT/s in MBINIT.CAL, the current rate from DATATRAIN on
    if (st == LTSM_MBINIT_CAL ||
        st inside {LTSM_MBTRAIN_DATATRAIN, LTSM_LINKINIT, LTSM_ACTIVE}) begin
      int r;
      r = (st == LTSM_MBINIT_CAL) ? int'(RATE_GT2) : int'(o.rate);
      for (int m = 0; m < neg.m; m++) begin
        void'(dnb_ltsm_log::check(
            o.afe_tx_eq_preset[4*m+:4] == scn.eq_ctrl.tx_preset[m][r] &&
                o.afe_rx_eq_preset[4*m+:4] == scn.eq_ctrl.rx_preset[m][r],
            $sformatf(
                "module %0d presets tx %0d rx %0d in state %0d, expected %0d %0d (rate %0d)",
                m,
                o.afe_tx_eq_preset[4*m+:4],
                o.afe_rx_eq_preset[4*m+:4],
                st,
                scn.eq_ctrl.tx_preset[m][r],
                scn.eq_ctrl.rx_preset[m][r],
                r)
        ));
      end
    end
    if (st == LTSM_ACTIVE) check_active(o);
  endfunction

  function void check_active(ltsm_out_t o);
    status_phy_t s;
    s = o.phy_status;
    void'(dnb_ltsm_log::check(
        o.pl_rate == neg.rate && o.pl_width == neg.width && o.pl_modules == mask_m(),
        $sformatf(
            "RDI in ACTIVE: rate %0d width %0d modules 0x%h, expected %0d %0d 0x%h",
            o.pl_rate,
            o.pl_width,
            o.pl_modules,
            neg.rate,
            neg.width,
            mask_m())
    ));
    void'(dnb_ltsm_log::check(
        o.rate == neg.rate && o.width == neg.width && o.module_active == NM'(mask_m()) &&
            o.blk_words_log2 == 2'(unsigned'(neg.blk)) && o.afe_rate == neg.rate,
        $sformatf(
            "PHY in ACTIVE: rate %0d width %0d mods 0x%h blk %0d afe %0d, exp %0d %0d 0x%h %0d",
            o.rate,
            o.width,
            o.module_active,
            o.blk_words_log2,
            o.afe_rate,
            neg.rate,
            neg.width,
            mask_m(),
            neg.blk)
    ));
    void'(dnb_ltsm_log::check(
        o.tx_fail == '0 && o.rx_fail == '0 && o.tx_reversed == '0 && o.tx_half_upper == '0 &&
            o.rx_half_upper == '0,
        "lane maps in ACTIVE not straight and without failed lanes"
    ));
    void'(dnb_ltsm_log::check(o.scr_en, "scr_en 0 in ACTIVE"));
    void'(dnb_ltsm_log::check(
        s.rate == neg.rate && s.width == neg.width && s.module_mask == mask_m() &&
            int'(s.active_lanes) == (NL >> neg.width),
        $sformatf(
            "status in ACTIVE: rate %0d width %0d mask 0x%h lanes %0d, expected %0d %0d 0x%h %0d",
            s.rate,
            s.width,
            s.module_mask,
            s.active_lanes,
            neg.rate,
            neg.width,
            mask_m(),
            NL >> neg.width)
    ));
    void'(dnb_ltsm_log::check(
        s.reversed == '0 && s.repaired == '0, "status in ACTIVE: reversed or repaired lanes"
    ));
    void'(dnb_ltsm_log::check(
        s.partner.valid && s.partner.modules == scn.partner_offer.modules && s.partner.lanes ==
            scn.partner_offer.lanes && s.partner.spares == scn.partner_offer.spares &&
            s.partner.max_rate == scn.partner_offer.max_rate && s.partner.word_w ==
            CAP_PHY_WORD_W_W'(scn.partner_offer.word_w) && s.partner.pkg_style ==
            scn.partner_offer.pkg_style && s.partner.axi_data_w == scn.partner_offer.axi_data_w,
        $sformatf(
            "status.partner 0x%h does not hold the partner's offer 0x%016h",
            s.partner,
            64'(scn.partner_offer))
    ));
  endfunction

  function void step(longint now, ltsm_out_t o, ltsm_in_t cur);
    ltsm_state_e s;
    s = ltsm_state_e'(o.phy_status.ltsm_state);
    check_pops(s, o.phy_status.attempt);
    if (first || s != st) begin
      trans_rec_t t;
      t.cycle = now;
      t.state = s;
      trans.push_back(t);
      dnb_ltsm_log::info($sformatf("unit enters state %0d (attempt %0d)", s, o.phy_status.attempt));
      prev_ok = !first && dnb_ltsm_ref::keeps_handshake(st, s);
      prev_st = first ? s : st;
      prev_att = first ? o.phy_status.attempt : cur_att;
      cur_att = o.phy_status.attempt;
      st = s;
      st_since = now;
      first = 0;
      sc_done_seen = 0;
      cal_done_seen = 0;
      start_pops = 0;
      cmp_count = 0;
      dt_switched = 0;
      if (s == LTSM_SBINIT || s == LTSM_TRAINERROR) flush_active = 1;
      if (s == LTSM_TRAINERROR || s == LTSM_RESET) owed.delete();
      if (s == LTSM_MBINIT_CAL) cal_locked_at_entry = cur.afe_pll_lock;
      if (s == LTSM_MBTRAIN_DATATRAIN) begin
        dt_rsp_popped   = 0;
        wraps_since_rsp = 0;
      end
      if (s == LTSM_ACTIVE) active_t = now;
      if (s == LTSM_SBINIT) dut_sbinit_seen = 0;
      if (s == LTSM_MBINIT_PARAM) begin
        logic [7:0] a1;
        a1 = dnb_ltsm_ref::newer(dut_sbinit_att, p_sbinit_att) + 8'd1;
        void'(dnb_ltsm_log::check(
            dut_sbinit_seen && o.phy_status.attempt == a1,
            $sformatf(
                "attempt %0d after SBINIT, rule A1 gives %0d (unit %0d, partner %0d)",
                o.phy_status.attempt,
                a1,
                dut_sbinit_att,
                p_sbinit_att)
        ));
      end
    end
    // Lock tracking (inputs as the unit sees them): afe_pll_lock passes the unit's two-stage
    // synchronizer, rx_clk_lock comes synchronized, so a message that depends on either can leave
    // at the earliest 2 and 1 cycles after it rose.
    if (!cur.afe_pll_lock) lock_since = now + 1;
    if ((cur.rx_clk_lock & NM'(mask_m())) != NM'(mask_m())) rxclk_since = now + 1;
    if (cur.tx_align_wrap) wraps_since_rsp++;
    // Events and error reports
    if (o.phy_events.stale_msg) ev_stale++;
    if (o.phy_events.train_error) train_error_ev.push_back(now);
    if (o.err_report.valid) begin
      err_rec_t e;
      e.cycle = now;
      e.rep   = o.err_report;
      errs.push_back(e);
      dnb_ltsm_log::info(
          $sformatf(
          "unit reports error 0x%02h context 0x%08h", o.err_report.code, o.err_report.err_context));
    end
    // Relock requests and rate changes
    if (o.afe_pll_relock_req) begin
      relock_rec_t r;
      r.cycle = now;
      r.rate  = o.afe_rate;
      relocks.push_back(r);
      void'(dnb_ltsm_log::check(!prev_relock, "afe_pll_relock_req longer than one cycle"));
    end
    // afe_rate changes only with a relock request, in every state (RESET keeps the rate the PLL
    // runs at; MBINIT.CAL relocks to 2 GT/s when needed).
    // rst_n sets RATE_GT2 (section RESET); this is checked on the first sample after reset.
    if (!rate_seen) begin
      void'(dnb_ltsm_log::check(o.afe_rate == RATE_GT2,
                                $sformatf("afe_rate %0d after rst_n", o.afe_rate)));
    end
    if (rate_seen && o.afe_rate != prev_rate) begin
      void'(dnb_ltsm_log::check(
          o.afe_pll_relock_req || prev_relock,
          $sformatf(
              "afe_rate changes %0d -> %0d without a relock request", prev_rate, o.afe_rate)
      ));
    end
    prev_relock = o.afe_pll_relock_req;
    prev_rate   = o.afe_rate;
    rate_seen   = 1;
    // Compares
    if (o.cmp_start) begin
      cmp_rec_t c;
      c.cycle = now;
      c.mode  = o.cmp_mode;
      c.state = st;
      cmps.push_back(c);
      cmp_count++;
      void'(dnb_ltsm_log::check(
          pattern_state(
              st
          ) && o.cmp_mode == exp_cmp(
              st
          ),
          $sformatf(
              "compare mode %0d started in state %0d", o.cmp_mode, st)
      ));
      void'(dnb_ltsm_log::check(
          cmp_count <= start_pops,
          $sformatf(
              "compare in state %0d without the partner's START_REQ", st)
      ));
      void'(dnb_ltsm_log::check(
          o.cmp_length == scn.ltsm_ctrl.compare_length &&
              o.cmp_err_limit == scn.ltsm_ctrl.lane_err_limit,
          $sformatf(
              "cmp_length %0d err_limit %0d, registers %0d %0d",
              o.cmp_length,
              o.cmp_err_limit,
              scn.ltsm_ctrl.compare_length,
              scn.ltsm_ctrl.lane_err_limit)
      ));
    end
    // DATATRAIN: PRBS only after ALIGN_TX_PERIODS more ALIGN periods
    if (st == LTSM_MBTRAIN_DATATRAIN && o.tx_pattern == PAT_PRBS && !dt_switched) begin
      dt_switched = 1;
      void'(dnb_ltsm_log::check(
          dt_rsp_popped && wraps_since_rsp >= ALIGN_TX_PERIODS,
          $sformatf(
              "DATATRAIN switches to PRBS after %0d ALIGN periods (START_RSP seen %0d)",
              wraps_since_rsp,
              dt_rsp_popped)
      ));
    end
    // Transmit
    if (o.sb_tx_valid && cur.sb_tx_ready) check_tx(now, o, cur);
    // Pops: checked next cycle
    if (cur.sb_rx_valid && o.sb_rx_ready) begin
      if (flush_active && now - st_since <= FLUSH_WINDOW) begin
        msg_rec_t r;
        r.cycle = now;
        r.msg = cur.sb_rx_msg;
        r.state = st;
        r.attempt = o.phy_status.attempt;
        r.acc = ACC_STALE;
        poplog.push_back(r);
        exp_stale++;
        flushed++;
      end else begin
        pend_pop_t p;
        p.cycle = now;
        p.msg = cur.sb_rx_msg;
        p.state = st;
        p.attempt = o.phy_status.attempt;
        p.prev_state = prev_st;
        p.prev_attempt = prev_att;
        p.prev_ok = prev_ok;
        pend.push_back(p);
      end
      head_wait = 0;
    end else if (cur.sb_rx_valid) begin
      acc_e a;
      a = dnb_ltsm_ref::classify(st, o.phy_status.attempt, cur.sb_rx_msg, prev_st, prev_att,
                                 prev_ok);
      if (a != ACC_WAIT && !(flush_active && now - st_since <= FLUSH_WINDOW)) begin
        head_wait++;
        if (head_wait == POP_DEADLINE) begin
          dnb_ltsm_log::fail($sformatf(
                             "unit keeps a message it must pop %0d cycles (state %0d att %0d): %s",
                             POP_DEADLINE,
                             st,
                             o.phy_status.attempt,
                             dnb_ltsm_ref::msg_str(
                                 cur.sb_rx_msg
                             )
                             ));
        end
      end else begin
        head_wait = 0;
        if (dnb_ltsm_ref::msg_state(
                cur.sb_rx_msg
            ) > st && !(st inside {LTSM_RESET, LTSM_SBINIT}) && !early_seen.exists(
                int'(cur.sb_rx_msg.hdr[11:4])
            )) begin
          early_seen[int'(cur.sb_rx_msg.hdr[11:4])] = now;
        end
      end
    end else begin
      head_wait = 0;
    end
    if (!cur.sb_rx_valid || now - st_since > FLUSH_WINDOW) flush_active = 0;
    // Responses owed
    foreach (owed[k]) begin
      if (now - owed[k].cycle == RSP_DEADLINE) begin
        dnb_ltsm_log::fail($sformatf(
                           "no answer in %0d cycles: response 0x%02h module %0d owed since %0d",
                           RSP_DEADLINE,
                           owed[k].code,
                           owed[k].module_idx,
                           owed[k].cycle
                           ));
      end
    end
    check_outputs(now, o);
  endfunction

endclass
