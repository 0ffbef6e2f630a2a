// dnb_flit_packer_sva: bound checker of dnb_flit_packer.
// Checks: the message inputs (valid held with stable data until ready, num_units equal to
//   dnb_pkg::msg_units_narrow of the header at the link's data-width ratio narrow_log2, header
//   type of the input's class); the arbitration (selects
//   one-hot, distinct, only to valid classes, at most two messages per cycle, ready only with
//   valid; a credit return never second, passed over in at most CRED_WAIT_MAX - 1 cycles that
//   take a message);
//   the FDI transmit handshake (lp_valid held with stable data and IDs until pl_trdy, protocol ID
//   0); the unit buffer never holding more than its ring; work conservation at the handshake, by
//   a model of the tail flit built from the messages taken: a message placed after a PAD only
//   when no other waiting message could have been placed without one (a credit return at its wait
//   bound excepted), the second message of a cycle never after a PAD, and the packer's tail
//   offset equal to the model's; and the packing rules on every transferred flit, by a
//   behavioural walk of the unit stream that carries the message in progress across flits: at
//   most 4 headers, 2 ends per class and 1 credit return per flit, no reserved type, PAD only
//   where a header starts with the rest of the flit zero, the units outside the payload zero, no
//   empty flit, and a flit ending in PAD only when it was closed by the partial-flit timeout with
//   nothing waiting or when the next message in the stream could not have been placed in it.
module dnb_flit_packer_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int S = dnb_pkg::fdi_units(CFG),
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int UW = dnb_pkg::UNIT_W,
    localparam int LEN_W = $clog2(M + 1),
    localparam int NCLS = dnb_pkg::NUM_CLASSES,
    localparam int FA_W = $clog2(4 * S / dnb_pkg::F68_PAYLOAD_UNITS) + 1,
    localparam int OFF_W = $clog2(S)
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 run,
    input logic                                                 is_f256,
    input logic                                                 is_fec,
    input logic                                                 is_f68,
    // Data-width ratio of a mixed pair (dnb_link_if.narrow_log2): message lengths on the link
    input logic [dnb_pkg::NARROW_LOG2_W-1:0]                    narrow_log2,
    // Class inputs
    input logic [                  NCLS-1:0]                    msg_valid,
    input logic [                  NCLS-1:0]                    msg_ready,
    input logic [                  NCLS-1:0][LEN_W-1:0]         msg_len,
    input logic [                  NCLS-1:0][    M-1:0][UW-1:0] msg_data,
    // Arbitration
    input logic                                                 take,
    input logic                                                 dual,
    input logic [                  NCLS-1:0]                    sel0,
    input logic [                  NCLS-1:0]                    sel1,
    // Unit buffer
    input logic [                  FA_W-1:0]                    head_fa,
    input logic [                  FA_W-1:0]                    tail_fa,
    input logic [                 OFF_W-1:0]                    tail_off,
    input logic                                                 cut,
    input logic                                                 close_now,
    // FDI transmit
    input logic                                                 lp_valid,
    input logic [                     S-1:0][   UW-1:0]         lp_data,
    input logic [                       1:0]                    lp_proto_id,
    input logic                                                 lp_stack_id,
    input logic                                                 pl_trdy
);

  import dnb_pkg::*;

  localparam int SUBS = S / F68_PAYLOAD_UNITS;
  localparam int NFLIT_F68 = 4 * SUBS;

  // -----------------------------------------------------------------------------------------
  // Message inputs and arbitration
  // -----------------------------------------------------------------------------------------

  for (genvar c = 0; c < NCLS; c++) begin : g_class
    // Outside run (link down) the packer discards what waits and the source may withdraw it
    // (rule P4 of the chapter "Protocol layer").
    a_input_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !run) msg_valid[c] &&
                     !msg_ready[c] |=> msg_valid[c] && $stable(
        msg_data[c]
    ) && $stable(
        msg_len[c]
    ))
    else $error("packer input %0d: valid dropped or data changed before ready", c);

    a_input_len :
    assert property (
        @(posedge clk) disable iff (!rst_n) msg_valid[c] |-> (int'(msg_len[c]) == msg_units_narrow(
        CFG, msg_data[c][0], int'(narrow_log2)
    )) && (msg_class(
        msg_type_e'(msg_data[c][0][3:0])
    ) == msg_class_e'(c)) && (msg_data[c][0][3:0] != 4'd0) && !msg_data[c][0][3])
    else $error("packer input %0d: num_units or header type does not match the class", c);

    a_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) msg_ready[c] |-> msg_valid[c])
    else $error("packer input %0d: ready without valid", c);
  end

  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sel0
  ) && $onehot0(
      sel1
  ) && ((sel0 & sel1) == '0))
  else $error("packer: class selects not one-hot or not distinct");

  a_take_sel :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> ((sel0 & msg_valid) != '0) && (!dual || ((sel1 & msg_valid) != '0)))
  else $error("packer: a message taken from a class without valid");

  a_dual_take :
  assert property (@(posedge clk) disable iff (!rst_n) dual |-> take)
  else $error("packer: second message without first");

  a_ready_count :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      msg_ready
  ) <= 2) && (msg_ready == ((take ? sel0 : '0) | (dual ? sel1 : '0))))
  else $error("packer: more than two messages taken, or ready not matching the grant");

  // Wait bound of a credit return (chapter "Protocol layer", rule P2): in the cycles that take a
  // message it is passed over at most CRED_WAIT_MAX - 1 times, so it is taken at the latest in the
  // CRED_WAIT_MAX-th. The count is the checker's own, from the handshakes.
  int cred_wait;
  bit cred_due_now;  // the checker's count has reached the bound
  bit cred_passed;

  assign cred_passed  = take && msg_valid[CLS_CRED] && !msg_ready[CLS_CRED];
  assign cred_due_now = msg_valid[CLS_CRED] && (cred_wait >= CRED_WAIT_MAX - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || !msg_valid[CLS_CRED] || msg_ready[CLS_CRED]) begin
      cred_wait <= 0;
    end else if (cred_passed) begin
      cred_wait <= cred_wait + 1;
    end
  end

  a_cred_wait :
  assert property (@(posedge clk) disable iff (!rst_n) cred_passed |-> !cred_due_now)
  else
    $error("packer: a credit return passed over in %0d cycles that took a message", cred_wait + 1);

  a_cred_due_first :
  assert property (@(posedge clk) disable iff (!rst_n) take && cred_due_now |-> sel0[CLS_CRED])
  else $error("packer: a credit return at its wait bound did not take the first place");

  c_cred_due :
  cover property (@(posedge clk) disable iff (!rst_n) take && cred_due_now);

  a_cred_not_second :
  assert property (@(posedge clk) disable iff (!rst_n) dual |-> !sel1[CLS_CRED])
  else $error("packer: a credit return took the second place");

  // -----------------------------------------------------------------------------------------
  // FDI transmit handshake
  // -----------------------------------------------------------------------------------------

  a_fdi_hold :
  assert property (
      @(posedge clk) disable iff (!rst_n || !run) lp_valid && !pl_trdy |=> lp_valid && $stable(
      lp_data
  ) && $stable(
      lp_stack_id
  ))
  else $error("packer FDI: lp_valid dropped or data changed before pl_trdy");

  a_fdi_proto :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid |-> lp_proto_id == 2'd0)
  else $error("packer FDI: protocol ID not 0");

  a_fdi_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> !lp_valid)
  else $error("packer FDI: lp_valid while the link is down");

  // -----------------------------------------------------------------------------------------
  // Unit buffer occupancy
  // -----------------------------------------------------------------------------------------

  logic [FA_W-1:0] used;
  int              used_flits;
  int              ring_flits;

  always_comb begin
    used       = tail_fa - head_fa;
    used_flits = is_f68 ? int'(used) : int'(used) / SUBS;
    ring_flits = is_f68 ? NFLIT_F68 : 4;
  end

  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !run) used_flits <= ring_flits)
  else $error("packer: unit buffer overrun (%0d flits)", used_flits);

  a_close_idle :
  assert property (@(posedge clk) disable iff (!rst_n) close_now |-> (msg_valid == '0))
  else $error("packer: partial flit closed while messages wait");

  // -----------------------------------------------------------------------------------------
  // Work conservation at the message handshake
  // -----------------------------------------------------------------------------------------

  // Model of the tail flit (the flit under construction) from the messages taken, in stream
  // order (first place, then second place), with the packing rules of the specification: a
  // message that would be a second credit return or a third end of its class in a partly filled
  // flit starts the next flit (PAD before it); a flit with 4 headers takes no further message and
  // is closed; a partial-flit close moves on to the next flit.
  typedef struct {
    int off;
    int hdrs;
    int creds;
    int ends[NCLS];
  } tail_m_t;

  function automatic tail_m_t tail_fresh();
    tail_m_t t;
    t.off   = 0;
    t.hdrs  = 0;
    t.creds = 0;
    for (int c = 0; c < NCLS; c++) t.ends[c] = 0;
    return t;
  endfunction

  function automatic bit needs_pad(input tail_m_t t, input int c, input int a, input int p);
    if (t.off == 0) return 1'b0;
    if (t.hdrs >= MAX_HDRS_PER_FLIT) return 1'b1;
    if (c == int'(CLS_CRED)) return t.creds >= MAX_CREDIT_MSGS_PER_FLIT;
    return (t.ends[c] >= MAX_CLASS_ENDS_PER_FLIT) && (t.off + a <= p);
  endfunction

  function automatic tail_m_t place(input tail_m_t t, input int c, input int a, input int p);
    tail_m_t r;
    int      x;
    r = needs_pad(t, c, a, p) ? tail_fresh() : t;
    x = r.off + a;
    r.hdrs++;
    if (c == int'(CLS_CRED)) r.creds++;
    while (x > p) begin
      x = x - p;
      r = tail_fresh();
    end
    r.ends[c]++;
    r.off = x;
    if (x == p || (r.hdrs >= MAX_HDRS_PER_FLIT)) r = tail_fresh();
    return r;
  endfunction

  function automatic int cls_of(input logic [NCLS-1:0] sel);
    int r;
    r = 0;
    for (int c = 0; c < NCLS; c++) begin
      if (sel[c]) r = c;
    end
    return r;
  endfunction

  tail_m_t tm_q;
  tail_m_t tm_first;  // after the first message of this cycle
  tail_m_t tm_d;
  int      pay;
  int      cls0;
  int      cls1;
  bit      pad0;
  bit      pad1;
  bit      fit_waiting;  // a waiting REQ, RSP or STRM message needs no PAD

  always_comb begin
    pay = is_fec ?
        F256_FEC_PAYLOAD_UNITS : (is_f256 ? F256_PAYLOAD_UNITS : (is_f68 ? F68_PAYLOAD_UNITS : S));
    cls0 = cls_of(sel0);
    cls1 = cls_of(sel1);
    pad0 = needs_pad(tm_q, cls0, int'(msg_len[cls0]), pay);
    tm_first = take ? place(tm_q, cls0, int'(msg_len[cls0]), pay) : tm_q;
    pad1 = needs_pad(tm_first, cls1, int'(msg_len[cls1]), pay);
    tm_d = dual ? place(tm_first, cls1, int'(msg_len[cls1]), pay) : tm_first;
    if (close_now) tm_d = tail_fresh();
    fit_waiting = 1'b0;
    for (int c = 0; c < NCLS; c++) begin
      if (msg_valid[c] && !needs_pad(tm_q, c, int'(msg_len[c]), pay)) begin
        fit_waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      tm_q <= tail_fresh();
    end else begin
      tm_q <= tm_d;
    end
  end

  // A credit return at its wait bound goes first even after a PAD (the one-credit-return limit).
  a_pad_forced :
  assert property (@(posedge clk) disable iff (!rst_n || !run) take && pad0 &&
                   !(sel0[CLS_CRED] && cred_due_now) |-> !fit_waiting)
  else $error("packer: message placed after a PAD while another waiting message would have fit");

  a_second_no_pad :
  assert property (@(posedge clk) disable iff (!rst_n || !run) dual |-> !pad1)
  else $error("packer: second message of a cycle placed where it needs a PAD");

  a_tail_model :
  assert property (@(posedge clk) disable iff (!rst_n || !run) int'(tail_off) == tm_q.off)
  else $error("packer: tail offset %0d, the packing rules give %0d", tail_off, tm_q.off);

  // -----------------------------------------------------------------------------------------
  // Packing rules on the transferred flits
  // -----------------------------------------------------------------------------------------

  // Flits closed by the partial-flit timeout, by flit address; the output flit's copy.
  logic [(1<<FA_W)-1:0] timeout_closed;
  logic                 out_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      timeout_closed <= '0;
      out_timeout    <= 1'b0;
    end else begin
      if (cut) begin
        out_timeout <= timeout_closed[head_fa] || (close_now && (tail_fa == head_fa));
        timeout_closed[head_fa] <= 1'b0;
      end
      if (close_now && !(cut && (tail_fa == head_fa))) begin
        timeout_closed[tail_fa] <= 1'b1;
      end
    end
  end

  typedef struct {
    int err;         // 0: no violation, else a code
    int carry;       // units of the last message still to come
    int carry_cls;
    int hdrs;
    int creds;
    int ends[NCLS];
    bit partial;     // the flit ends in PAD
    int free_units;  // units from the PAD to the flit end
    int first_cls;   // class and length of the first header (-1: none)
    int first_len;
  } walk_t;

  function automatic walk_t walk(input logic [S-1:0][UW-1:0] flit, input bit f256, input bit fec,
                                 input bit f68, input int carry_in, input int carry_cls_in,
                                 input int narrow);
    walk_t w;
    int    p;
    int    pos;
    p = fec ? F256_FEC_PAYLOAD_UNITS : (f256 ? F256_PAYLOAD_UNITS : (f68 ? F68_PAYLOAD_UNITS : S));
    w.err = 0;
    w.carry = 0;
    w.carry_cls = carry_cls_in;
    w.hdrs = 0;
    w.creds = 0;
    for (int c = 0; c < NCLS; c++) w.ends[c] = 0;
    w.partial    = 1'b0;
    w.free_units = 0;
    w.first_cls  = -1;
    w.first_len  = 0;
    pos          = 0;
    if (carry_in > 0) begin
      if (carry_in > p) begin
        pos     = p;
        w.carry = carry_in - p;
      end else begin
        pos = carry_in;
        w.ends[carry_cls_in]++;
      end
    end
    while (pos < p) begin
      logic [UW-1:0] hdr;
      int            len;
      int            cls;
      hdr = flit[pos];
      if (hdr[3:0] == 4'd0) begin
        if (pos == 0) w.err = 1;  // empty flit
        for (int k = pos; k < p; k++) begin
          if (flit[k] != '0) w.err = 2;  // PAD not all zero to the flit end
        end
        w.partial    = 1'b1;
        w.free_units = p - pos;
        pos          = p;
      end else if (hdr[3]) begin
        w.err = 3;  // reserved type
        pos   = p;
      end else begin
        len = msg_units_narrow(CFG, hdr, narrow);
        cls = int'(msg_class(msg_type_e'(hdr[3:0])));
        if (w.first_cls < 0) begin
          w.first_cls = cls;
          w.first_len = len;
        end
        w.hdrs++;
        if (cls == int'(CLS_CRED)) w.creds++;
        if (pos + len <= p) begin
          w.ends[cls]++;
          pos = pos + len;
        end else begin
          w.carry     = pos + len - p;
          w.carry_cls = cls;
          pos         = p;
        end
      end
    end
    if (w.hdrs > MAX_HDRS_PER_FLIT) w.err = 4;
    if (w.creds > MAX_CREDIT_MSGS_PER_FLIT) w.err = 5;
    for (int c = 0; c < NCLS; c++) begin
      if (w.ends[c] > MAX_CLASS_ENDS_PER_FLIT) w.err = 6;
    end
    for (int k = p; k < S; k++) begin
      if (flit[k] != '0) w.err = 7;  // unit outside the payload not zero
    end
    return w;
  endfunction

  // Stream state: the message in progress, and the last flit if it ended in PAD.
  int    carry_q;
  int    carry_cls_q;
  bit    pend_q;
  walk_t pend_walk_q;
  bit    pend_timeout_q;
  walk_t cur;
  bit    fire;
  bit    pad_justified;

  assign fire = run && lp_valid && pl_trdy;

  always_comb begin
    cur           = walk(lp_data, is_f256, is_fec, is_f68, carry_q, carry_cls_q, int'(narrow_log2));
    pad_justified = 1'b1;
    if (pend_q && !pend_timeout_q) begin
      pad_justified = (pend_walk_q.hdrs >= MAX_HDRS_PER_FLIT);
      if (cur.first_cls == int'(CLS_CRED)) begin
        pad_justified = pad_justified || (pend_walk_q.creds >= MAX_CREDIT_MSGS_PER_FLIT);
      end else if (cur.first_cls >= 0) begin
        pad_justified = pad_justified ||
            ((pend_walk_q.ends[cur.first_cls] >= MAX_CLASS_ENDS_PER_FLIT) &&
             (cur.first_len <= pend_walk_q.free_units));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      carry_q     <= 0;
      carry_cls_q <= 0;
      pend_q      <= 1'b0;
    end else if (fire) begin
      carry_q        <= cur.carry;
      carry_cls_q    <= cur.carry_cls;
      pend_q         <= cur.partial;
      pend_walk_q    <= cur;
      pend_timeout_q <= out_timeout;
    end
  end

  a_flit_rules :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> cur.err == 0)
  else $error("packer: flit breaks the packing rules (code %0d)", cur.err);

  a_flit_full :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> pad_justified)
  else $error("packer: flit ended in PAD although the next message would have fit");

endmodule

// Bound by dv/assertions/dnb_tb_bind.sv in the two-die bench (at dnb_d2d_top, where the link
// status gives narrow_log2) and by dv/tests/packer/common/dnb_pack_sva_bind.sv in the packer's
// unit benches (equal widths).
