// dnb_flit_pack_place: stage 1 of the flit packer: places the messages taken this cycle in the
//   unit stream and keeps the state of the flit under construction (the tail flit).
// Function: the tail is a flit address (ring of NSLOT slots of S units; in F68 each slot holds
//   S/8 flits) and a unit offset. For each class and each pair of classes the stream position after
//   the message(s) is computed in parallel from the registered tail; the arbitration result then
//   selects one candidate, so the adder chain of two messages never follows the grant. Per tail
//   flit it counts headers, credit returns and messages ending per class, and enforces the packing
//   rules: a 4th header closes the flit at once; a credit return into a flit that has one, or a
//   3rd end of a class, is preceded by PAD to the flit end (only when the message would end there).
//   Such a message is taken alone; two messages are taken only when neither can need a PAD.
//   The tail flit is closed with PAD when nothing waits and partial_timeout cycles have passed
//   since the last message was taken.
// Outputs: slot, start unit and end unit (exclusive, relative to the slot start) of each message,
//   for the unit buffer stage; space and rule status for the arbiter; the tail address.
// Latency: placement registered state changes at the clock edge of the taking cycle.
module dnb_flit_pack_place #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int S = dnb_pkg::fdi_units(CFG),
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int LEN_W = $clog2(M + 1),
    localparam int NSLOT = 4,
    localparam int SUBS = S / dnb_pkg::F68_PAYLOAD_UNITS,
    localparam int FA_W = $clog2(NSLOT * SUBS) + 1,  // flit address plus a wrap bit
    localparam int SLOT_W = $clog2(NSLOT),
    localparam int OFF_W = $clog2(S),
    localparam int EDGE_W = OFF_W + 1,
    localparam int NCLS = dnb_pkg::NUM_CLASSES
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Control: run low flushes the state to empty
    input logic run,
    input logic is_f256,
    input logic is_fec,  // F256 with FEC: 30 payload units (implies is_f256)
    input logic is_f68,
    input logic [dnb_reg_pkg::TIMER_W-1:0] partial_timeout,
    // Offered messages and the arbitration result of this cycle
    input logic [NCLS-1:0][LEN_W-1:0] num_units,
    input logic any_valid,
    input logic take,  // first message taken
    input logic dual,  // second message taken too
    input logic [NCLS-1:0] sel0,  // class of the first message, one-hot
    input logic [NCLS-1:0] sel1,  // class of the second message, one-hot
    // Head of the unit buffer (next flit to cut)
    input logic [FA_W-1:0] head_fa,
    // Status toward the arbiter
    output logic [NCLS-1:0] first_ok,  // as first message: needs no PAD
    output logic [NCLS-1:0] second_ok,  // as second message: cannot need one
    output logic hdr_room2,  // two more headers fit the tail flit
    output logic space_single,
    output logic space_dual,
    // Tail and partial-flit close toward the unit buffer
    output logic [FA_W-1:0] tail_fa,
    output logic close_now,
    // Placement of the first and second message
    output logic [1:0][SLOT_W-1:0] place_slot,
    output logic [1:0][OFF_W-1:0] place_start,
    output logic [1:0][EDGE_W-1:0] place_end
);

  import dnb_pkg::*;

  // -----------------------------------------------------------------------------------------
  // Format constants
  // -----------------------------------------------------------------------------------------

  localparam int X_W = OFF_W + 2;  // offset plus two messages: below 4*S
  localparam int SUB_SH = $clog2(SUBS);
  localparam int P_F256 = F256_PAYLOAD_UNITS;
  localparam int P_FEC = F256_FEC_PAYLOAD_UNITS;
  localparam int P_F68 = F68_PAYLOAD_UNITS;
  localparam int P_RAW = S;
  localparam int NF_F68 = NSLOT * SUBS;
  localparam int NF_WIDE = NSLOT;
  // Two messages per cycle only where a message never spans more than one flit boundary.
  localparam bit DUAL_F256 = (M < P_F256);
  localparam bit DUAL_FEC = (M < P_FEC);
  localparam bit DUAL_RAW = (M < P_RAW);
  localparam bit DUAL_F68 = (M < P_F68);
  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != '0;

  // Space rule: the messages taken in a cycle may write up to flit tail + hi, where hi depends on
  // the tail offset: two messages (never after a PAD) up to (off + 2M - 1) / P, one message up to
  // (off + M - 1) / P, or 1 + (M - 1) / P after a PAD. Taking is allowed while tail + hi stays
  // below head + ring flits, so a write never reaches the head flit; the tail then stays within
  // one ring of the head, which the wrap bit of the flit addresses tells apart from empty.
  function automatic int hi_single(input int off, input int p);
    int a;
    int b;
    a = (off + M - 1) / p;
    b = 1 + (M - 1) / p;
    return (a > b) ? a : b;
  endfunction

  function automatic int hi_dual(input int off, input int p);
    return (off + 2 * M - 1) / p;
  endfunction

  // An empty ring must always take a message, whatever the tail offset.
  if (NF_WIDE - 1 - hi_single(
          P_RAW - 1, P_RAW
      ) < 0 || NF_F68 - 1 - hi_single(
          P_F68 - 1, P_F68
      ) < 0 || (HAS_F256 && NF_WIDE - 1 - hi_single(
          P_F256 - 1, P_F256
      ) < 0) || (HAS_F256 && NF_WIDE - 1 - hi_single(
          P_FEC - 1, P_FEC
      ) < 0)) begin : g_bad_ring
    $error("dnb_flit_pack_place: unit buffer too small for the longest message");
  end
  // A message after a PAD starts at unit 0 and must end inside the flit (sum_pad folds to no
  // crossing), in both F256 layouts.
  if (HAS_F256 && M >= P_FEC) begin : g_bad_fec_msg
    $error("dnb_flit_pack_place: the longest message must be shorter than a FEC flit payload");
  end
  if (HAS_F256 && S != 32) begin : g_bad_f256
    $error("dnb_flit_pack_place: F256 needs a 32-unit FDI beat");
  end

  // -----------------------------------------------------------------------------------------
  // Types
  // -----------------------------------------------------------------------------------------

  // Stream position after a run of units, split into flits crossed and offset in the last flit.
  typedef struct packed {
    logic [1:0]       flits;
    logic [OFF_W-1:0] off;
  } pos_t;

  // State of the tail flit plus the number of flits the tail moves on.
  typedef struct packed {
    logic [OFF_W-1:0] off;
    logic [1:0]       hdrs;  // headers started (a 4th closes the flit)
    logic             cred;  // a credit return is in the flit
    logic [NCLS-1:0]  end1;  // a message of the class ends in the flit (CRED bit unused)
    logic [NCLS-1:0]  end2;  // two messages of the class end in the flit (CRED bit unused)
    logic [1:0]       adv;   // flits the tail advances
  } tail_t;

  localparam tail_t TAIL_FRESH = '0;

  // -----------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------

  logic  [                FA_W-1:0] tail_fa_q;
  logic  [               OFF_W-1:0] off_q;
  logic  [                     1:0] hdrs_q;
  logic                             cred_q;
  logic  [                NCLS-1:0] end1_q;
  logic  [                NCLS-1:0] end2_q;
  logic  [dnb_reg_pkg::TIMER_W-1:0] idle_q;
  tail_t                            cur;
  tail_t                            nxt;
  logic                             partial;

  always_comb begin
    cur.off  = off_q;
    cur.hdrs = hdrs_q;
    cur.cred = cred_q;
    cur.end1 = end1_q;
    cur.end2 = end2_q;
    cur.adv  = '0;
  end

  assign partial = (off_q != '0);
  assign tail_fa = tail_fa_q;

  // -----------------------------------------------------------------------------------------
  // Position arithmetic
  // -----------------------------------------------------------------------------------------

  // Flits crossed and offset for a run ending at x (x1 = x + d, x2 = x + 2d computed in
  // parallel, d = S - P). F256 (P = S - 1, d = 1) and F256 with FEC (P = S - 2, d = 2): x >= P
  // exactly when x + d >= S, x >= 2P when x + 2d >= 2S. F68 (P = 8) and Raw (P = S) are powers of
  // two.
  function automatic pos_t fold(input logic f256, input logic f68, input logic [X_W-1:0] x,
                                input logic [X_W-1:0] x1, input logic [X_W-1:0] x2);
    pos_t p;
    if (f256) begin
      if (x2[X_W-1]) begin
        p.flits = 2'd2;
        p.off   = x2[OFF_W-1:0];
      end else if (x1[X_W-1:OFF_W] != '0) begin
        p.flits = 2'd1;
        p.off   = x1[OFF_W-1:0];
      end else begin
        p.flits = 2'd0;
        p.off   = x[OFF_W-1:0];
      end
    end else if (f68) begin
      p.flits    = x[4:3];
      p.off      = '0;
      p.off[2:0] = x[2:0];
    end else begin
      p.flits = x[OFF_W+:2];
      p.off   = x[OFF_W-1:0];
    end
    return p;
  endfunction

  // x minus one flit (x known to be at least one flit; x1 = x + d as in fold).
  function automatic logic [X_W-1:0] minus_flit(input logic f256, input logic f68,
                                                input logic [X_W-1:0] x, input logic [X_W-1:0] x1);
    logic [X_W-1:0] r;
    if (f256) begin
      r = x1 - X_W'(unsigned'(S));
    end else if (f68) begin
      r = x - X_W'(unsigned'(P_F68));
    end else begin
      r = x - X_W'(unsigned'(P_RAW));
    end
    return r;
  endfunction

  // Candidate sums: one message of each class after the tail offset, one message at offset 0
  // (after a PAD), and each pair of classes after the tail offset.
  logic [NCLS-1:0][ X_W-1:0]          sum1;
  logic [NCLS-1:0][ X_W-1:0]          sum1_p1;
  logic [NCLS-1:0][ X_W-1:0]          sum_pad;
  logic [NCLS-1:0][NCLS-1:0][X_W-1:0] sum2;
  logic [NCLS-1:0][NCLS-1:0][X_W-1:0] sum2_p1;
  logic [NCLS-1:0][NCLS-1:0][X_W-1:0] sum2_p2;
  pos_t [NCLS-1:0]                    pos1;
  pos_t [NCLS-1:0]                    pos_pad;
  pos_t [NCLS-1:0][NCLS-1:0]          pos2;

  // d of fold: the units after the payload in an F256 flit (1, or 2 with FEC).
  logic [ X_W-1:0]                    d1;
  logic [ X_W-1:0]                    d2;

  assign d1 = is_fec ? X_W'(unsigned'(2)) : X_W'(unsigned'(1));
  assign d2 = is_fec ? X_W'(unsigned'(4)) : X_W'(unsigned'(2));

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      sum1[c]    = X_W'(off_q) + X_W'(num_units[c]);
      sum1_p1[c] = X_W'(off_q) + X_W'(num_units[c]) + d1;
      sum_pad[c] = X_W'(num_units[c]);
      pos1[c]    = fold(is_f256, is_f68, sum1[c], sum1_p1[c], '0);
      pos_pad[c] = fold(is_f256, is_f68, sum_pad[c], '0, '0);
    end
  end

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      for (int d = 0; d < NCLS; d++) begin
        sum2[c][d]    = '0;
        sum2_p1[c][d] = '0;
        sum2_p2[c][d] = '0;
        if (c < d) begin
          sum2[c][d] = X_W'(off_q) + X_W'(num_units[c]) + X_W'(num_units[d]);
          sum2_p1[c][d] = X_W'(off_q) + X_W'(num_units[c]) + X_W'(num_units[d]) + d1;
          sum2_p2[c][d] = X_W'(off_q) + X_W'(num_units[c]) + X_W'(num_units[d]) + d2;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      for (int d = 0; d < NCLS; d++) begin
        if (c < d) begin
          pos2[c][d] = fold(is_f256, is_f68, sum2[c][d], sum2_p1[c][d], sum2_p2[c][d]);
        end else begin
          pos2[c][d] = fold(is_f256, is_f68, sum2[d][c], sum2_p1[d][c], sum2_p2[d][c]);
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Packing rules
  // -----------------------------------------------------------------------------------------

  // A message ends in the tail flit when its run ends at or before the flit end.
  logic [NCLS-1:0] ends_in_tail;
  logic [NCLS-1:0] pad_before;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      ends_in_tail[c] = (pos1[c].flits == 2'd0) || ((pos1[c].flits == 2'd1) && (pos1[c].off == '0));
      if (c == int'(CLS_CRED)) begin
        pad_before[c] = partial && cred_q;
      end else begin
        pad_before[c] = partial && end2_q[c] && ends_in_tail[c];
      end
    end
  end

  // Two messages are taken only when neither needs a PAD: the first exactly (pad_before); the
  // second, which starts after the first, cannot end in the tail flit once its length alone
  // reaches the flit end, and a first message that leaves the tail flit starts it in a fresh one.
  // A credit return is never the second message.
  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      first_ok[c] = !pad_before[c];
      if (c == int'(CLS_CRED)) begin
        second_ok[c] = 1'b0;
      end else begin
        second_ok[c] = !end2_q[c] || (pos1[c].flits != 2'd0);
      end
    end
  end

  assign hdr_room2 = (hdrs_q <= 2'd2);

  // -----------------------------------------------------------------------------------------
  // Next tail state, per candidate
  // -----------------------------------------------------------------------------------------

  // One message of class c.
  tail_t [NCLS-1:0] nxt_single;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      tail_t base;
      pos_t  p;
      base = pad_before[c] ? TAIL_FRESH : cur;
      p    = pad_before[c] ? pos_pad[c] : pos1[c];
      if (p.flits == 2'd0) begin
        if (base.hdrs == 2'd3) begin
          // Fourth header: the flit can take no further message; close it now.
          nxt_single[c]     = TAIL_FRESH;
          nxt_single[c].adv = pad_before[c] ? 2'd2 : 2'd1;
        end else begin
          nxt_single[c]      = base;
          nxt_single[c].off  = p.off;
          nxt_single[c].hdrs = base.hdrs + 2'd1;
          nxt_single[c].adv  = pad_before[c] ? 2'd1 : 2'd0;
          if (c == int'(CLS_CRED)) begin
            nxt_single[c].cred = 1'b1;
          end else begin
            nxt_single[c].end2[c] = base.end1[c];
            nxt_single[c].end1[c] = 1'b1;
          end
        end
      end else begin
        // The message reaches a later flit: that flit holds only its end (if anything).
        nxt_single[c]     = TAIL_FRESH;
        nxt_single[c].off = p.off;
        nxt_single[c].adv = p.flits + (pad_before[c] ? 2'd1 : 2'd0);
        if ((p.off != '0) && (c != int'(CLS_CRED))) begin
          nxt_single[c].end1[c] = 1'b1;
        end
      end
    end
  end

  // First message of class c, second of class d (d never CRED: a credit return goes first).
  tail_t [NCLS-1:0][NCLS-1:0] nxt_dual;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      for (int d = 0; d < NCLS; d++) begin
        pos_t p0;
        pos_t p;
        p0             = pos1[c];
        p              = pos2[c][d];
        nxt_dual[c][d] = TAIL_FRESH;
        if ((c != d) && (d != int'(CLS_CRED))) begin
          if (p.flits == 2'd0) begin
            if (hdrs_q == 2'd2) begin
              nxt_dual[c][d].adv = 2'd1;  // fourth header: close the flit
            end else begin
              nxt_dual[c][d]         = cur;
              nxt_dual[c][d].off     = p.off;
              nxt_dual[c][d].hdrs    = hdrs_q + 2'd2;
              nxt_dual[c][d].end2[d] = end1_q[d];
              nxt_dual[c][d].end1[d] = 1'b1;
              if (c == int'(CLS_CRED)) begin
                nxt_dual[c][d].cred = 1'b1;
              end else begin
                nxt_dual[c][d].end2[c] = end1_q[c];
                nxt_dual[c][d].end1[c] = 1'b1;
              end
            end
          end else begin
            nxt_dual[c][d].off = p.off;
            nxt_dual[c][d].adv = p.flits;
            if (p.off != '0) begin
              nxt_dual[c][d].end1[d] = 1'b1;
              if (p0.flits == p.flits) begin
                // The second message starts in the new tail flit; the first may end there.
                nxt_dual[c][d].hdrs = 2'd1;
                if ((p0.off != '0) && (c != int'(CLS_CRED))) begin
                  nxt_dual[c][d].end1[c] = 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  // Select the candidate of this cycle's grant (AND-OR over the one-hot selects).
  tail_t sel_single;
  tail_t sel_dual;

  always_comb begin
    sel_single = '0;
    sel_dual   = '0;
    for (int c = 0; c < NCLS; c++) begin
      sel_single = sel_single | (nxt_single[c] & tail_t'({$bits(tail_t) {sel0[c]}}));
      for (int d = 0; d < NCLS; d++) begin
        sel_dual = sel_dual | (nxt_dual[c][d] & tail_t'({$bits(tail_t) {sel0[c] && sel1[d]}}));
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Buffer space and partial-flit close
  // -----------------------------------------------------------------------------------------

  logic [FA_W-1:0] used_fa;
  logic [FA_W-1:0] used_flits;
  int              thr_single;  // highest used_flits that still allows one message
  int              thr_dual;  // ... two messages (negative: never)
  int              ring_flits;
  logic            close_room;
  logic            timeout_done;

  // Thresholds by tail offset: constant tables, selected by the registered offset.
  always_comb begin
    thr_single = -1;
    thr_dual   = -1;
    for (int o = 0; o < S; o++) begin
      if (int'(off_q) == o) begin
        if (is_fec) begin
          thr_single = NF_WIDE - 1 - hi_single(o, P_FEC);
          thr_dual   = DUAL_FEC ? NF_WIDE - 1 - hi_dual(o, P_FEC) : -1;
        end else if (is_f256) begin
          thr_single = NF_WIDE - 1 - hi_single(o, P_F256);
          thr_dual   = DUAL_F256 ? NF_WIDE - 1 - hi_dual(o, P_F256) : -1;
        end else if (is_f68) begin
          thr_single = NF_F68 - 1 - hi_single(o, P_F68);
          thr_dual   = DUAL_F68 ? NF_F68 - 1 - hi_dual(o, P_F68) : -1;
        end else begin
          thr_single = NF_WIDE - 1 - hi_single(o, P_RAW);
          thr_dual   = DUAL_RAW ? NF_WIDE - 1 - hi_dual(o, P_RAW) : -1;
        end
      end
    end
  end

  always_comb begin
    used_fa      = tail_fa_q - head_fa;
    used_flits   = is_f68 ? used_fa : (used_fa >> SUB_SH);
    ring_flits   = is_f68 ? NF_F68 : NF_WIDE;
    space_single = (int'(used_flits) <= thr_single);
    space_dual   = (int'(used_flits) <= thr_dual);
    close_room   = (int'(used_flits) <= ring_flits - 1);
  end

  assign timeout_done = (idle_q >= partial_timeout);
  assign close_now    = run && partial && !any_valid && timeout_done && close_room;

  // -----------------------------------------------------------------------------------------
  // Next state
  // -----------------------------------------------------------------------------------------

  always_comb begin
    if (!run) begin
      nxt = TAIL_FRESH;
    end else if (take && dual) begin
      nxt = sel_dual;
    end else if (take) begin
      nxt = sel_single;
    end else if (close_now) begin
      nxt     = TAIL_FRESH;
      nxt.adv = 2'd1;
    end else begin
      nxt = cur;
    end
  end

  // Tail address candidates: the tail plus 0..3 flits.
  logic [     3:0][FA_W-1:0] tail_plus;
  logic [FA_W-1:0]           step;

  always_comb begin
    step = is_f68 ? FA_W'(unsigned'(1)) : FA_W'(unsigned'(SUBS));
    for (int n = 0; n < 4; n++) begin
      tail_plus[n] = tail_fa_q + FA_W'(unsigned'(n)) * step;
    end
  end

  logic [FA_W-1:0] tail_fa_d;
  logic [dnb_reg_pkg::TIMER_W-1:0] idle_d;

  always_comb begin
    tail_fa_d = run ? tail_plus[nxt.adv] : '0;
  end

  always_comb begin
    if (!run || take) begin
      idle_d = '0;
    end else if (idle_q != '1) begin
      idle_d = idle_q + 1'b1;
    end else begin
      idle_d = idle_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_fa_q <= '0;
      off_q     <= '0;
      hdrs_q    <= '0;
      cred_q    <= 1'b0;
      end1_q    <= '0;
      end2_q    <= '0;
      idle_q    <= '0;
    end else begin
      tail_fa_q <= tail_fa_d;
      off_q     <= nxt.off;
      hdrs_q    <= nxt.hdrs;
      cred_q    <= nxt.cred;
      end1_q    <= nxt.end1;
      end2_q    <= nxt.end2;
      idle_q    <= idle_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Placement of the messages of this cycle
  // -----------------------------------------------------------------------------------------

  // Unit of a flit address and offset inside its slot (F68: S/8 flits per slot).
  function automatic logic [OFF_W-1:0] slot_unit(input logic f68, input logic [FA_W-1:0] fa,
                                                 input logic [OFF_W-1:0] off);
    logic [OFF_W-1:0] sub_base;
    sub_base = OFF_W'({fa & FA_W'(unsigned'(SUBS - 1)), 3'b000});
    return f68 ? (sub_base | off) : off;
  endfunction

  // End edge (exclusive) of a run ending at x of the flit at fa, relative to its slot start. A run
  // ends below 2*S, so x fits EDGE_W bits.
  function automatic logic [EDGE_W-1:0] slot_edge(input logic f68, input logic [FA_W-1:0] fa,
                                                  input logic [EDGE_W-1:0] x);
    logic [EDGE_W-1:0] sub_base;
    sub_base = EDGE_W'({fa & FA_W'(unsigned'(SUBS - 1)), 3'b000});
    return f68 ? (x + sub_base) : x;
  endfunction

  // First message: at the tail, or at the next flit start after a PAD.
  logic [NCLS-1:0][  FA_W-1:0] first_fa;
  logic [NCLS-1:0][ OFF_W-1:0] first_start;
  logic [NCLS-1:0][EDGE_W-1:0] first_end;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      if (pad_before[c]) begin
        first_fa[c]    = tail_plus[1];
        first_start[c] = slot_unit(is_f68, tail_plus[1], '0);
        first_end[c]   = slot_edge(is_f68, tail_plus[1], sum_pad[c][EDGE_W-1:0]);
      end else begin
        first_fa[c]    = tail_fa_q;
        first_start[c] = slot_unit(is_f68, tail_fa_q, off_q);
        first_end[c]   = slot_edge(is_f68, tail_fa_q, sum1[c][EDGE_W-1:0]);
      end
    end
  end

  // Second message: where the first ends (it never needs a PAD).
  logic [NCLS-1:0][NCLS-1:0][  FA_W-1:0] second_fa;
  logic [NCLS-1:0][NCLS-1:0][ OFF_W-1:0] second_start;
  logic [NCLS-1:0][NCLS-1:0][EDGE_W-1:0] second_end;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      for (int d = 0; d < NCLS; d++) begin
        logic [X_W-1:0] run_end;
        logic [X_W-1:0] run_end_p1;
        if (c < d) begin
          run_end    = sum2[c][d];
          run_end_p1 = sum2_p1[c][d];
        end else begin
          run_end    = sum2[d][c];
          run_end_p1 = sum2_p1[d][c];
        end
        if (pos1[c].flits != 2'd0) begin
          second_fa[c][d]    = tail_plus[1];
          second_start[c][d] = slot_unit(is_f68, tail_plus[1], pos1[c].off);
          run_end            = minus_flit(is_f256, is_f68, run_end, run_end_p1);
          second_end[c][d]   = slot_edge(is_f68, tail_plus[1], run_end[EDGE_W-1:0]);
        end else begin
          second_fa[c][d]    = tail_fa_q;
          second_start[c][d] = slot_unit(is_f68, tail_fa_q, pos1[c].off);
          second_end[c][d]   = slot_edge(is_f68, tail_fa_q, run_end[EDGE_W-1:0]);
        end
      end
    end
  end

  always_comb begin
    place_slot  = '0;
    place_start = '0;
    place_end   = '0;
    for (int c = 0; c < NCLS; c++) begin
      if (sel0[c]) begin
        place_slot[0]  = place_slot[0] | SLOT_W'(first_fa[c] >> SUB_SH);
        place_start[0] = place_start[0] | first_start[c];
        place_end[0]   = place_end[0] | first_end[c];
      end
      for (int d = 0; d < NCLS; d++) begin
        if (sel0[c] && sel1[d]) begin
          place_slot[1]  = place_slot[1] | SLOT_W'(second_fa[c][d] >> SUB_SH);
          place_start[1] = place_start[1] | second_start[c][d];
          place_end[1]   = place_end[1] | second_end[c][d];
        end
      end
    end
  end

endmodule
