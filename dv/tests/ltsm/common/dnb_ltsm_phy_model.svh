// dnb_ltsm_phy_model: the logical PHY as the LTSM sees it through dnb_phy_ctrl_if (chapter
// "Logical PHY"). Transmit: word strobes at the rate's spacing; a tx_pattern change takes effect
// at the next strobe, except that PAT_ALIGN is left only after position 63 and entered at
// position 0; tx_pattern_cur reports the pattern on the lanes and tx_align_wrap pulses in the
// strobe that sends position 63. Receive: a compare runs from cmp_start and ends with a cmp_done
// pulse, results held until the next cmp_start; every lane passes. CMP_ALIGN ends after the
// alignment (align_done); CMP_ALIGN_PRBS aligns, sets rx_scr_sync at the end of ALIGN, then
// compares cmp_length cycles. rx_scr_sync clears with scr_init and at a CMP_ALIGN_PRBS start.
class dnb_ltsm_phy_model;

  train_pattern_e cur;
  int             align_pos;
  int             strobe_phase;
  bit             busy;
  longint         done_t;
  longint         sync_t;
  cmp_mode_e      mode;
  bit             align_done;
  bit             scr_sync;
  int             wraps;  // tx_align_wrap pulses sent

  function new();
    cur = PAT_QUIET;
    align_pos = 0;
    strobe_phase = 0;
    busy = 0;
    align_done = 0;
    scr_sync = 0;
    wraps = 0;
  endfunction

  function void step(longint now, ltsm_out_t o, ref ltsm_in_t nxt);
    int per;
    bit strobe;
    per = dnb_ltsm_ref::strobe_period(o.rate);
    strobe_phase = (strobe_phase + 1) % per;
    strobe = (strobe_phase == 0);
    nxt.tx_align_wrap = 1'b0;
    if (strobe) begin
      if (!(cur == PAT_ALIGN && align_pos != 0) && o.tx_pattern != cur) begin
        cur = o.tx_pattern;
        align_pos = 0;
      end
      if (cur == PAT_ALIGN) begin
        if (align_pos == ALIGN_PERIOD - 1) begin
          nxt.tx_align_wrap = 1'b1;
          wraps++;
        end
        align_pos = (align_pos + 1) % ALIGN_PERIOD;
      end
    end
    nxt.tx_pattern_cur = cur;
    // Compare
    nxt.cmp_done = 1'b0;
    if (o.scr_init) scr_sync = 0;
    if (o.cmp_start) begin
      busy = 1;
      mode = o.cmp_mode;
      case (o.cmp_mode)
        CMP_ALIGN: begin
          align_done = 0;
          done_t = now + 100 + longint'($urandom_range(150));
        end
        CMP_ALIGN_PRBS: begin
          align_done = 0;
          scr_sync = 0;
          sync_t = now + 100 + longint'($urandom_range(100));
          done_t = sync_t + longint'(o.cmp_length) + longint'(2 * per) +
              longint'($urandom_range(10));
        end
        CMP_NONE, CMP_TRACK, CMP_LANEID, CMP_PRBS:
        done_t = now + longint'(o.cmp_length) + 4 + longint'($urandom_range(16));
        default: done_t = now + longint'(o.cmp_length) + 4 + longint'($urandom_range(16));
      endcase
      nxt.cmp_lane_fail   = '0;
      nxt.cmp_lane_mirror = '0;
      nxt.cmp_lane_skew   = '0;
      nxt.cmp_valid_fail  = '0;
      nxt.cmp_track_fail  = '0;
    end else if (busy) begin
      if (mode == CMP_ALIGN_PRBS && now == sync_t) begin
        align_done = 1;
        scr_sync   = 1;
      end
      if (now >= done_t) begin
        busy = 0;
        nxt.cmp_done = 1'b1;
        if (mode == CMP_ALIGN || mode == CMP_ALIGN_PRBS) align_done = 1;
      end
    end
    nxt.align_done  = align_done;
    nxt.rx_scr_sync = scr_sync;
  endfunction

endclass
