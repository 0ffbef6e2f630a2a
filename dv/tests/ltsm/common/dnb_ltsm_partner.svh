// dnb_ltsm_partner: the partner die's LTSM, as a model written from the specification. It runs
// the bring-up path SBINIT .. LINKINIT, ACTIVE with the handshake rules H1-H5 (no resend: a
// message the unit loses or never answers is not repaired by the partner), the attempt number
// A1, and the message acceptance table for the unit's messages (stale ones are counted, later
// ones imply the response, rule H3). It checks the fields of the unit's requests and results
// against the negotiation computed from both offers. Knobs: a silent state (stops answering), eager
// states (leaves when its own request is answered, without the unit's request: its next
// messages reach the unit early), and messages injected at entry to a state.
class dnb_ltsm_partner;

  dnb_ltsm_scn scn;
  dnb_ltsm_sb_model sb;
  neg_t neg;
  phy_param_t exp_offer;  // the unit's offer, as the specification gives it

  ltsm_state_e ps;
  logic [7:0] pa;
  longint entry_t;
  int entry_delay;
  bit own_sent;
  bit own_ans;
  bit peer_req;
  bit res_sent;
  bit res_ans[NM];
  bit peer_res[NM];
  bit cmp_started;
  longint cmp_due;
  // SBINIT, per module
  bit sb_req_sent[NM];
  bit sb_req_ans[NM];
  bit sb_peer_req[NM];
  bit sb_rsp_owed[NM];
  bit sb_any_up;
  longint sb_first_up;
  logic [7:0] dut_sbinit_att;
  bit dut_att_seen;
  logic [NM-1:0] up_mask;
  // Observations
  int stale_count;
  int implied_count;
  bit got_notify;
  logic [7:0] notify_code;
  longint reached_t[ltsm_state_e];

  function new(dnb_ltsm_scn s, dnb_ltsm_sb_model b, neg_t n);
    scn = s;
    sb = b;
    neg = n;
    exp_offer = dnb_ltsm_ref::local_offer(s.link_ctrl);
    pa = s.partner_attempt0;
    stale_count = 0;
    implied_count = 0;
    got_notify = 0;
    notify_code = 0;
    dut_att_seen = 0;
    sb_any_up = 0;
    up_mask = '0;
    for (int m = 0; m < NM; m++) begin
      sb_req_sent[m] = 0;
      sb_req_ans[m]  = 0;
      sb_peer_req[m] = 0;
      sb_rsp_owed[m] = 0;
    end
    ps = LTSM_RESET;
  endfunction

  static function bit pattern_state(ltsm_state_e s);
    return s inside {LTSM_MBINIT_REPAIRCLK, LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL,
                     LTSM_MBINIT_REPAIRMB, LTSM_MBTRAIN_DATATRAIN};
  endfunction

  static function bit per_module(ltsm_state_e s);
    return s inside {LTSM_MBINIT_REPAIRMB, LTSM_MBTRAIN_DATATRAIN};
  endfunction

  function int nres();
    return per_module(ps) ? neg.m : 1;
  endfunction

  function bit silent(silent_e mode);
    return (ps == scn.silent_state) && (scn.silent_mode == mode);
  endfunction

  function void send(logic [7:0] code, logic [39:0] info, logic [63:0] data, longint now,
                     int module_idx = -1);
    sb_msg_t m;
    logic [1:0] mod;
    mod = (module_idx >= 0) ? 2'(unsigned'(module_idx)) : dnb_ltsm_sb_model::lowest(up_mask);
    m   = dnb_ltsm_ref::make_msg(code, pa, mod, info, data);
    dnb_ltsm_log::info($sformatf("partner (state %0d) sends %s", ps, dnb_ltsm_ref::msg_str(m)), 2);
    sb.partner_send(m, mod, now);
  endfunction

  function void enter(ltsm_state_e s, longint now);
    dnb_ltsm_log::info($sformatf("partner enters state %0d (attempt %0d)", s, pa));
    ps = s;
    reached_t[s] = now;
    entry_t = now;
    entry_delay = scn.partner_min_delay +
        int'($urandom_range(unsigned'(scn.partner_max_delay - scn.partner_min_delay)));
    // An eager partner skips its own waits too (it runs ahead of the unit).
    if (s == LTSM_MBTRAIN_SPEEDCHANGE && !scn.eager.exists(s))
      entry_delay += 50 + int'($urandom_range(250));
    if (s == LTSM_MBINIT_CAL && !scn.eager.exists(s)) entry_delay += CAL_WAIT_CYCLES;
    own_sent = 0;
    own_ans = 0;
    peer_req = 0;
    res_sent = 0;
    cmp_started = 0;
    for (int m = 0; m < NM; m++) begin
      res_ans[m]  = 0;
      peer_res[m] = 0;
    end
    foreach (scn.injects[k]) begin
      if (scn.injects[k].in_state == s) begin
        sb_msg_t m;
        m = dnb_ltsm_ref::make_msg(
            scn.injects[k].code,
            8'(unsigned'(int'(pa) + scn.injects[k].attempt_delta)),
            dnb_ltsm_sb_model::lowest(
                up_mask
            ),
            scn.injects[k].info,
            64'd0
        );
        dnb_ltsm_log::info($sformatf("partner injects %s", dnb_ltsm_ref::msg_str(m)));
        sb.partner_send(m, dnb_ltsm_sb_model::lowest(up_mask),
                        now + longint'(scn.injects[k].delay));
      end
    end
  endfunction

  static function ltsm_state_e next_state(ltsm_state_e s);
    case (s)
      LTSM_SBINIT: return LTSM_MBINIT_PARAM;
      LTSM_MBINIT_PARAM: return LTSM_MBINIT_CAL;
      LTSM_MBINIT_CAL: return LTSM_MBINIT_REPAIRCLK;
      LTSM_MBINIT_REPAIRCLK: return LTSM_MBINIT_REPAIRVAL;
      LTSM_MBINIT_REPAIRVAL: return LTSM_MBINIT_REVERSAL;
      LTSM_MBINIT_REVERSAL: return LTSM_MBINIT_REPAIRMB;
      LTSM_MBINIT_REPAIRMB: return LTSM_MBTRAIN_SPEEDCHANGE;
      LTSM_MBTRAIN_SPEEDCHANGE: return LTSM_MBTRAIN_DATATRAIN;
      LTSM_MBTRAIN_DATATRAIN: return LTSM_LINKINIT;
      LTSM_LINKINIT: return LTSM_ACTIVE;
      LTSM_RESET, LTSM_RETRAIN, LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_ACTIVE,
          LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      return s;
      default: return s;
    endcase
  endfunction

  // Field checks of the unit's requests and results.
  function void check_req(sb_msg_t m);
    logic [7:0] code;
    code = dnb_ltsm_ref::msg_code(m);
    case (code)
      SB_PARAM_REQ: begin
        void'(dnb_ltsm_log::check(
            m.data == 64'(exp_offer),
            $sformatf(
                "unit PARAM_REQ offer 0x%016h, expected 0x%016h", m.data, 64'(exp_offer))
        ));
      end
      SB_SPEEDCHANGE_DONE_REQ: begin
        void'(dnb_ltsm_log::check(
            rate_e'(m.hdr[25:24]) == neg.rate,
            $sformatf(
                "unit SPEEDCHANGE_DONE_REQ rate %0d, negotiated %0d", m.hdr[25:24], neg.rate)
        ));
      end
      SB_LINKINIT_REQ: begin
        logic [3:0] mask;
        mask = 4'((32'd1 << neg.m) - 32'd1);
        void'(dnb_ltsm_log::check(
            rate_e'(m.hdr[25:24]) == neg.rate && width_e'(m.hdr[27:26]) == neg.width &&
                m.hdr[31:28] == mask,
            $sformatf(
                "unit LINKINIT_REQ rate %0d width %0d mask 0x%h, expected %0d %0d 0x%h",
                m.hdr[25:24],
                m.hdr[27:26],
                m.hdr[31:28],
                neg.rate,
                neg.width,
                mask)
        ));
      end
      SB_REPAIRCLK_RESULT_REQ, SB_REPAIRVAL_RESULT_REQ, SB_REVERSAL_RESULT_REQ: begin
        void'(dnb_ltsm_log::check(
            m.hdr[31:24] == 8'h00,
            $sformatf(
                "unit result %s: every check passed, expected fields 0", dnb_ltsm_ref::msg_str(m))
        ));
      end
      SB_REPAIRMB_RESULT_REQ, SB_DATATRAIN_RESULT_REQ: begin
        repair_rec_t r;
        repair_rec_t e;
        r = repair_rec_t'(m.data);
        e = dnb_ltsm_ref::pass_record();
        void'(dnb_ltsm_log::check(
            int'(m.hdr[25:24]) < neg.m,
            $sformatf(
                "unit record of module %0d, %0d modules active", m.hdr[25:24], neg.m)
        ));
        void'(dnb_ltsm_log::check(
            r.verdict == e.verdict && r.half_upper == e.half_upper &&
                r.valid_fail == e.valid_fail && r.count == e.count,
            $sformatf(
                "unit repair record 0x%016h, expected PASS, lower half, count 0", m.data)
        ));
      end
      default: ;
    endcase
  endfunction

  function void act(sb_msg_t m, longint now);
    logic [2:0] kind;
    int mod;
    kind = m.hdr[6:4];
    check_req(m);
    if (ps == LTSM_SBINIT) begin
      mod = int'(dnb_ltsm_ref::msg_module(m));
      if (kind == TK_REQ) begin
        dut_sbinit_att = dnb_ltsm_ref::msg_attempt(m);
        dut_att_seen = 1;
        sb_peer_req[mod] = 1;
        sb_rsp_owed[mod] = 1;
      end else if (kind == TK_RSP) begin
        sb_req_ans[mod] = 1;
      end
      return;
    end
    mod = per_module(ps) ? int'(m.hdr[25:24]) : 0;
    if (mod >= NM) mod = 0;
    case (kind)
      TK_REQ: begin
        peer_req = 1;
        if (!silent(SIL_NO_RSP) && !silent(SIL_ALL)) begin
          send({ps, TK_RSP}, 40'd0, 64'd0, now);
        end
        if (pattern_state(ps) && !cmp_started) begin
          cmp_started = 1;
          cmp_due = now + 150 + longint'($urandom_range(100));
        end
      end
      TK_RSP: own_ans = 1;
      TK_RESULT_REQ: begin
        peer_res[mod] = 1;
        if (!silent(SIL_NO_RSP) && !silent(SIL_ALL) && !(silent(SIL_RES_MOD1) && mod == 1)) begin
          send({ps, TK_RESULT_RSP}, 40'(unsigned'(mod)), 64'd0, now);
        end
      end
      TK_RESULT_RSP: res_ans[mod] = 1;
      default: ;
    endcase
  endfunction

  // A message at the head of the queue that must wait (of a later state or attempt): outside
  // SBINIT the unit has moved on, which implies its answers to the partner's request and results
  // already sent.
  function void wait_head();
    if (ps != LTSM_SBINIT && ((own_sent && !own_ans) || res_sent)) begin
      implied_count++;
      own_ans = own_sent;
      for (int k = 0; k < NM; k++) res_ans[k] = res_ans[k] | res_sent;
    end
  endfunction

  function void step(longint now);
    sb_msg_t m;
    acc_e acc;
    bit done;
    if (ps == LTSM_RESET || ps == LTSM_TRAINERROR) begin
      sb.p_rx.delete();
      return;
    end
    // Head of the partner's receive queue
    if (sb.p_rx.size() > 0) begin
      m   = sb.p_rx[0];
      acc = dnb_ltsm_ref::classify(ps, pa, m);
      case (acc)
        ACC_ACT: begin
          void'(sb.p_rx.pop_front());
          if (!silent(SIL_ALL)) act(m, now);
        end
        ACC_STALE: begin
          void'(sb.p_rx.pop_front());
          stale_count++;
          dnb_ltsm_log::info($sformatf(
                             "partner (state %0d) discards %s", ps, dnb_ltsm_ref::msg_str(m)), 2);
        end
        ACC_NOTIFY: begin
          void'(sb.p_rx.pop_front());
          got_notify  = 1;
          notify_code = m.hdr[31:24];
          dnb_ltsm_log::info($sformatf("partner got TRAINERROR_NOTIFY code 0x%02h", notify_code));
          ps = LTSM_TRAINERROR;
          reached_t[LTSM_TRAINERROR] = now;
          return;
        end
        // The partner model keeps no handshake of a state it left (classify without one never
        // gives ACC_AGAIN): a resent request of a state it left is stale to it.
        ACC_WAIT, ACC_AGAIN: wait_head();
        default: wait_head();
      endcase
    end
    if (ps == LTSM_SBINIT) begin
      for (int k = 0; k < NM; k++) begin
        if (sb.partner_ready(k, now)) begin
          if (!sb_req_sent[k]) begin
            logic [3:0] lk;
            lk = '0;
            for (int j = 0; j < NM; j++) lk[j] = sb.partner_locked(j, now);
            send(SB_SBINIT_DONE_REQ, 40'(lk), 64'd0, now, k);
            sb_req_sent[k] = 1;
          end
          if (sb_rsp_owed[k]) begin
            send(SB_SBINIT_DONE_RSP, 40'd0, 64'd0, now, k);
            sb_rsp_owed[k] = 0;
          end
        end
        if (sb_req_ans[k] && sb_peer_req[k] && !up_mask[k]) begin
          up_mask[k] = 1'b1;
          if (!sb_any_up) begin
            sb_any_up   = 1;
            sb_first_up = now;
          end
        end
      end
      if (sb_any_up && now >= sb_first_up + longint'(SB_SETTLE_CYCLES) && dut_att_seen) begin
        pa = dnb_ltsm_ref::newer(pa, dut_sbinit_att) + 8'd1;
        enter(LTSM_MBINIT_PARAM, now);
      end
      return;
    end
    if (ps == LTSM_ACTIVE) return;
    // Own request
    if (!own_sent && now >= entry_t + longint'(entry_delay) && !silent(
            SIL_ALL
        ) && !silent(
            SIL_NO_OWN
        )) begin
      case (ps)
        LTSM_MBINIT_PARAM: send(SB_PARAM_REQ, 40'd0, 64'(scn.partner_offer), now);
        LTSM_MBTRAIN_SPEEDCHANGE: send(SB_SPEEDCHANGE_DONE_REQ, 40'(neg.rate), 64'd0, now);
        LTSM_LINKINIT: begin
          logic [7:0] f;
          f = {4'((1 << neg.m) - 1), 2'(neg.width), 2'(neg.rate)};
          send(SB_LINKINIT_REQ, 40'(f), 64'd0, now);
        end
        LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_CAL, LTSM_MBINIT_REPAIRCLK, LTSM_MBINIT_REPAIRVAL,
            LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB, LTSM_RETRAIN, LTSM_MBTRAIN_DATATRAIN,
            LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_ACTIVE, LTSM_L1, LTSM_L2,
            LTSM_TRAINERROR:
        send({ps, TK_REQ}, 40'd0, 64'd0, now);
        default: send({ps, TK_REQ}, 40'd0, 64'd0, now);
      endcase
      own_sent = 1;
    end
    // Own result
    if (pattern_state(ps) && cmp_started && !res_sent && now >= cmp_due && !silent(SIL_ALL)) begin
      for (int k = 0; k < nres(); k++) begin
        if (per_module(ps)) begin
          send({ps, TK_RESULT_REQ}, 40'(unsigned'(k)),
               64'((ps == LTSM_MBINIT_REPAIRMB) ? scn.partner_repairmb_rec[k] :
                   dnb_ltsm_ref::pass_record()),
               now);
        end else begin
          send({ps, TK_RESULT_REQ}, 40'd0, 64'd0, now);
        end
      end
      res_sent = 1;
    end
    // Completion
    if (pattern_state(ps)) begin
      done = own_ans && peer_req && res_sent;
      for (int k = 0; k < nres(); k++) done = done && res_ans[k] && peer_res[k];
    end else begin
      done = own_ans && (peer_req || scn.eager.exists(ps));
    end
    // A silent partner stays in its state (it stopped, it does not run on).
    if (done && !(ps == scn.silent_state && scn.silent_mode != SIL_NONE))
      enter(next_state(ps), now);
  endfunction

  // Start of a training: the unit entered SBINIT.
  function void start(longint now);
    for (int m = 0; m < NM; m++) begin
      sb_req_sent[m] = 0;
      sb_req_ans[m]  = 0;
      sb_peer_req[m] = 0;
      sb_rsp_owed[m] = 0;
    end
    sb_any_up = 0;
    up_mask = '0;
    dut_att_seen = 0;
    enter(LTSM_SBINIT, now);
  endfunction

endclass
