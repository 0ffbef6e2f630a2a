// dnb_ltsm_ref: reference rules written from the specification: training attempt arithmetic
// (newer), the message acceptance table, the local capability offer, the negotiation of
// MBINIT.PARAM, the repair record of a compare without failures, and message helpers.
class dnb_ltsm_ref;

  // newer(a, b) of chapter "Link training state machine", "Training attempt number" (with the
  // tie-break of numbers 128 apart: the larger).
  static function logic [7:0] newer(logic [7:0] a, logic [7:0] b);
    logic [7:0] d;
    d = b - a;
    if (d == 8'd128) return (b > a) ? b : a;
    return (d >= 8'd1 && d <= 8'd127) ? b : a;
  endfunction

  static function ltsm_state_e msg_state(sb_msg_t m);
    return train_code_state(m.hdr[11:4]);
  endfunction

  static function logic [7:0] msg_code(sb_msg_t m);
    return m.hdr[11:4];
  endfunction

  static function logic [7:0] msg_attempt(sb_msg_t m);
    return m.hdr[19:12];
  endfunction

  static function logic [1:0] msg_module(sb_msg_t m);
    return m.hdr[21:20];
  endfunction

  // Rule H2: leaving state from for state to keeps its handshake for answering again when from
  // exits on its complete handshake (not RESET, SBINIT with its per-module handshakes, L1, L2 or
  // TRAINERROR) and to is not RETRAIN or TRAINERROR (entered on a request or a failure).
  static function bit keeps_handshake(ltsm_state_e from, ltsm_state_e to);
    return !(from inside {LTSM_RESET, LTSM_SBINIT, LTSM_L1, LTSM_L2, LTSM_TRAINERROR}) &&
        !(to inside {LTSM_RETRAIN, LTSM_TRAINERROR});
  endfunction

  // Message acceptance table: first matching row (the flush at SBINIT and TRAINERROR entry is
  // handled by the checker). prev_s and prev_att: the state left by the last transition and its
  // attempt, prev_ok when that transition keeps its handshake (keeps_handshake).
  static function acc_e classify(ltsm_state_e s, logic [7:0] att, sb_msg_t m,
                                 ltsm_state_e prev_s = LTSM_RESET, logic [7:0] prev_att = 8'd0,
                                 bit prev_ok = 1'b0);
    ltsm_state_e st;
    logic [7:0] d;
    logic [7:0] code;
    st = msg_state(m);
    code = msg_code(m);
    d = msg_attempt(m) - att;
    if (s == LTSM_RESET) return ACC_WAIT;
    if (s == LTSM_SBINIT) return (st == LTSM_SBINIT) ? ACC_ACT : ACC_WAIT;
    if (code == SB_TRAINERROR_NOTIFY && d <= 8'd127 && s != LTSM_TRAINERROR) return ACC_NOTIFY;
    if (prev_ok && s != LTSM_TRAINERROR && st == prev_s && msg_attempt(
            m
        ) == prev_att && (code[2:0] == TK_REQ || code[2:0] == TK_RESULT_REQ))
      return ACC_AGAIN;
    if (d >= 8'd128) return ACC_STALE;
    if (d == 8'd0) begin
      if (st < s) return ACC_STALE;
      if (st == s) return ACC_ACT;
      return ACC_WAIT;
    end
    return ACC_WAIT;
  endfunction

  // The local offer of MBINIT.PARAM (chapter "Sideband controller", phy_param_t).
  static function phy_param_t local_offer(ctrl_link_t lc);
    phy_param_t p;
    p = '0;
    p.max_rate = lc.max_rate;
    p.modules = lc.max_modules;
    p.lanes = 7'(unsigned'(NL) >> lc.max_width);
    p.spares = 3'(NS);
    p.pkg_style = CFG.pkg_style;
    p.axi_data_w = 11'(CFG.axi_data_w);
    p.rdi_code = 3'($clog2(RDI_B / 32));
    p.word_w = 5'(CFG.word_w);
    p.phys_lanes_cfg = 7'(NL);
    p.formats = lc.format_mask;
    p.version = PHY_PARAM_VERSION;
    return p;
  endfunction

  // Negotiation table of MBINIT.PARAM, computed by the local die (N = NL, S = NS).
  static function neg_t negotiate(phy_param_t loc, phy_param_t par);
    neg_t n;
    int   rp;
    int   gear;
    n.ok = 1;
    n.rate = (loc.max_rate < par.max_rate) ? loc.max_rate : par.max_rate;
    n.m = (loc.modules < par.modules) ? int'(loc.modules) : int'(par.modules);
    n.lb = (loc.lanes < par.lanes) ? int'(loc.lanes) : int'(par.lanes);
    n.sc = (NS < int'(par.spares)) ? NS : int'(par.spares);
    n.rev_allowed = (int'(par.phys_lanes_cfg) == NL) && (int'(par.spares) == NS);
    case (n.lb)
      NL: n.width = WIDTH_FULL;
      NL / 2: n.width = WIDTH_HALF;
      NL / 4: n.width = WIDTH_QUARTER;
      default: begin
        n.width = WIDTH_RSVD;
        n.ok = 0;
      end
    endcase
    rp = 32 << par.rdi_code;
    n.blk = (rp > RDI_B) ? $clog2(rp / RDI_B) : 0;
    if (n.blk > 3) n.ok = 0;
    if (!(n.m inside {1, 2, 4})) n.ok = 0;
    if (n.lb > 0) begin
      gear = (NM / ((n.m > 0) ? n.m : 1)) * (NL / n.lb);
      if (gear > 8) n.ok = 0;
    end
    if (par.word_w != loc.word_w || par.version != loc.version) n.ok = 0;
    return n;
  endfunction

  // Repair record of a module whose compare found no failed lane: PASS, lower half preferred.
  static function repair_rec_t pass_record();
    repair_rec_t r;
    r = '0;
    r.verdict = VERDICT_PASS;
    return r;
  endfunction

  static function sb_msg_t make_msg(logic [7:0] code, logic [7:0] attempt, logic [1:0] module_idx,
                                    logic [39:0] info, logic [63:0] data);
    sb_msg_t m;
    sb_hdr_t h;
    h = '0;
    h.msg_class = SB_CLS_TRAIN;
    h.has_data = sb_code_has_data(SB_CLS_TRAIN, code);
    h.code = code;
    h.attempt = attempt;
    h.sb_module = module_idx;
    h.info = info;
    m.hdr = h;
    m.data = h.has_data ? data : 64'd0;
    m.has_data = h.has_data;
    return m;
  endfunction

  static function string msg_str(sb_msg_t m);
    return $sformatf(
        "code 0x%02h (state %0d kind %0d) attempt %0d module %0d info 0x%010h data 0x%016h",
        m.hdr[11:4],
        m.hdr[11:7],
        m.hdr[6:4],
        m.hdr[19:12],
        m.hdr[21:20],
        m.hdr[63:24],
        m.data
    );
  endfunction

  // Fixed rate of the PHY strobes: cycles per word strobe.
  static function int strobe_period(rate_e r);
    case (r)
      RATE_GT8: return 1;
      RATE_GT4: return 2;
      RATE_GT2, RATE_RSVD: return 4;
      default: return 4;
    endcase
  endfunction

endclass
