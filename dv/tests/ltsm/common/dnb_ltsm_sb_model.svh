// dnb_ltsm_sb_model: model of the sideband controller and of the sideband wires between the
// unit and the partner model. In SBINIT it raises the unit's per-module receive lock and, 160
// cycles (32 alignment bytes) later, the transmit tail done; it reports the message module as
// the lowest module the unit marks up. Messages the unit offers are taken (tx_ready, with optional
// backpressure), get the module filled in (the named module for SBINIT_DONE_*, else the message
// module) and reach the partner after the one-way latency, in order, one packet time apart. The
// partner's messages reach the unit's TRAIN receive queue (RXQ_CAPACITY messages) the same way;
// a message on a module whose receiver is not locked is lost, as on the wire.
class dnb_ltsm_sb_model;

  localparam longint TAIL_CYCLES = SB_ALIGN_TAIL_BYTES * 5;  // sideband byte = 5 lclk cycles
  localparam longint WIRE_HDR = 60;
  localparam longint WIRE_DATA = 100;
  // The TRAIN class holds SB_RXQ_DEPTH messages in its queue and two in its receive-head register.
  localparam int RXQ_CAPACITY = SB_RXQ_DEPTH + 2;

  dnb_ltsm_scn scn;
  longint      sbinit_t0;
  bit          in_sbinit;
  bit          sbinit_seen;
  // Unit to partner
  sb_msg_t     d2p_q       [$];
  longint      d2p_t       [$];
  longint      d2p_last;
  sb_msg_t     p_rx        [$];  // arrived at the partner
  // Partner to unit
  sb_msg_t     p2d_q       [$];
  longint      p2d_t       [$];
  longint      p2d_last;
  sb_msg_t     rxq         [$];  // the unit's TRAIN receive queue
  int          overflow;
  int          lost;

  function new(dnb_ltsm_scn s);
    scn = s;
    sbinit_t0 = 0;
    in_sbinit = 0;
    sbinit_seen = 0;
    d2p_last = 0;
    p2d_last = 0;
    overflow = 0;
    lost = 0;
  endfunction

  function bit dut_locked(int m, longint now);
    if (!sbinit_seen || scn.dut_lock_cycles[m] < 0) return 0;
    return now >= sbinit_t0 + scn.dut_lock_cycles[m];
  endfunction

  function bit dut_tail_done(int m, longint now);
    if (!dut_locked(m, now)) return 0;
    return now >= sbinit_t0 + scn.dut_lock_cycles[m] + TAIL_CYCLES;
  endfunction

  // The partner's transmit tail on module m is done: it may send packets there.
  function bit partner_ready(int m, longint now);
    if (!sbinit_seen || scn.partner_ready_cycles[m] < 0) return 0;
    return now >= sbinit_t0 + scn.partner_ready_cycles[m];
  endfunction

  function bit partner_locked(int m, longint now);
    if (!sbinit_seen || scn.partner_ready_cycles[m] < 0) return 0;
    return now >= sbinit_t0 + scn.partner_ready_cycles[m] - TAIL_CYCLES;
  endfunction

  static function logic [1:0] lowest(logic [NM-1:0] mask);
    for (int m = 0; m < NM; m++) if (mask[m]) return 2'(unsigned'(m));
    return 2'd0;
  endfunction

  function void partner_send(sb_msg_t m, logic [1:0] module_idx, longint now);
    longint t;
    t = now + (m.has_data ? scn.sb_lat_data : scn.sb_lat_hdr) + longint'($urandom_range(3));
    if (t < p2d_last + (m.has_data ? WIRE_DATA : WIRE_HDR)) begin
      t = p2d_last + (m.has_data ? WIRE_DATA : WIRE_HDR);
    end
    p2d_last = t;
    m.hdr[21:20] = module_idx;
    p2d_q.push_back(m);
    p2d_t.push_back(t);
  endfunction

  // A message put straight into the unit's receive queue (test stimulus).
  function void inject_rx(sb_msg_t m);
    if (rxq.size() >= RXQ_CAPACITY) overflow++;
    else rxq.push_back(m);
  endfunction

  function void step(longint now, ltsm_out_t o, ltsm_in_t cur, ltsm_state_e st, ref ltsm_in_t nxt);
    logic [1:0] mod;
    sb_msg_t m;
    // SBINIT tracking: lock restarts at every SBINIT entry and clears in RESET and TRAINERROR.
    if (o.sbinit_active && !in_sbinit) begin
      sbinit_t0   = now;
      sbinit_seen = 1;
    end
    in_sbinit = o.sbinit_active;
    if (st == LTSM_RESET || st == LTSM_TRAINERROR) sbinit_seen = 0;
    // Unit transmit
    if (o.sb_tx_valid && cur.sb_tx_ready) begin
      m = o.sb_tx_msg;
      if (m.hdr[11:4] == SB_SBINIT_DONE_REQ || m.hdr[11:4] == SB_SBINIT_DONE_RSP) begin
        mod = m.hdr[21:20];
      end else begin
        mod = cur.sb_msg_module;
      end
      m.hdr[21:20] = mod;
      if (partner_locked(int'(mod), now) || !o.sbinit_active) begin
        longint t;
        t = now + (m.has_data ? scn.sb_lat_data : scn.sb_lat_hdr) + longint'($urandom_range(3));
        if (t < d2p_last + (m.has_data ? WIRE_DATA : WIRE_HDR)) begin
          t = d2p_last + (m.has_data ? WIRE_DATA : WIRE_HDR);
        end
        d2p_last = t;
        d2p_q.push_back(m);
        d2p_t.push_back(t);
      end else begin
        lost++;
      end
    end
    while (d2p_q.size() > 0 && d2p_t[0] <= now) begin
      p_rx.push_back(d2p_q.pop_front());
      void'(d2p_t.pop_front());
    end
    // Unit receive: pop, then arrivals
    if (cur.sb_rx_valid && o.sb_rx_ready && rxq.size() > 0) void'(rxq.pop_front());
    while (p2d_q.size() > 0 && p2d_t[0] <= now) begin
      m = p2d_q.pop_front();
      void'(p2d_t.pop_front());
      mod = m.hdr[21:20];
      if (o.sbinit_active && !dut_locked(int'(mod), now)) begin
        lost++;
      end else begin
        inject_rx(m);
      end
    end
    nxt.sb_rx_valid = (rxq.size() > 0);
    nxt.sb_rx_msg   = (rxq.size() > 0) ? rxq[0] : '0;
    nxt.sb_tx_ready = (int'($urandom_range(99)) < scn.tx_ready_pct);
    for (int k = 0; k < NM; k++) begin
      nxt.sb_rx_locked[k] = dut_locked(k, now);
      nxt.sb_tx_align_done[k] = dut_tail_done(k, now);
    end
    nxt.sb_msg_module = lowest(o.sb_module_up);
    nxt.sb_partner_restart = 1'b0;
  endfunction

endclass
