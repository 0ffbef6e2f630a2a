// dnb_flit_pack_arb: class arbitration of the flit packer.
// Function: picks up to two messages per cycle, at most one per class, by weighted round robin
//   over the four classes REQ, RSP, STRM, CRED (dnb_wrr_arb, weights from class_weight): the first
//   place to the grant, the second place to the next class after the first that is eligible for
//   it in round-robin order (REQ, RSP, STRM cyclic; never CRED). Eligible for the first place is a
//   class whose message needs no PAD before it (first_ok), for the second place one that cannot
//   need a PAD after the first (second_ok). A grant to a class that is not eligible passes, for this cycle
//   only, to another eligible class; a per-class share balance has such places repaid later, so
//   the places follow the weighted grants within the balance range.
//   Wait bound: a credit return passed over in CRED_WAIT_MAX - 1 cycles that took a message is
//   urgent; it then takes the first place (after a PAD if the tail flit has one) and leaves the
//   weighted grant the second place, so it is taken at the latest in the CRED_WAIT_MAX-th such
//   cycle. The second place is used only when stage 1 allows two messages (dual_allowed). All
//   places are computed for every possible grant in parallel with the weighted arbiter and then
//   selected by the grant.
// Latency: combinational (grants, ready); the round-robin state, the share balances and the
//   credit-return wait count move on the clock edge.
// Handshakes: ready[c] is high only with valid[c]; valid never depends on ready.
module dnb_flit_pack_arb #(
    localparam int NCLS = dnb_pkg::NUM_CLASSES
) (
    // Clock and reset
    input  logic                 clk,
    input  logic                 rst_n,
    // Offered messages and stage-1 status
    input  logic [NCLS-1:0]      valid,
    input  logic [NCLS-1:0]      first_ok,
    input  logic [NCLS-1:0]      second_ok,
    input  logic                 take_allowed,
    input  logic                 dual_allowed,
    input  logic [NCLS-1:0][7:0] class_weight,  // REQ, RSP, STRM, CRED
    // Result
    output logic                 take,
    output logic                 dual,
    output logic [NCLS-1:0]      sel0,
    output logic [NCLS-1:0]      sel1,
    output logic [NCLS-1:0]      ready
);

  import dnb_pkg::*;

  localparam int CRED = int'(CLS_CRED);
  localparam logic [NCLS-1:0] CRED_MASK = NCLS'(1) << CRED;
  localparam int WAIT_W = $clog2(CRED_WAIT_MAX);

  if (CRED_WAIT_MAX < 2) begin : g_bad_wait
    $error("dnb_flit_pack_arb: CRED_WAIT_MAX must be at least 2");
  end

  // -----------------------------------------------------------------------------------------
  // Credit-return wait bound
  // -----------------------------------------------------------------------------------------

  // Cycles that took a message while the credit return waited and was passed over. It counts
  // only such cycles, so FDI backpressure (nothing taken) does not make the return urgent.
  logic [WAIT_W-1:0] cred_wait_q;
  logic [WAIT_W-1:0] cred_wait_d;
  logic              cred_urgent;  // the credit return has reached its wait bound

  assign cred_urgent = valid[CRED] && (cred_wait_q == WAIT_W'(unsigned'(CRED_WAIT_MAX - 1)));

  always_comb begin
    if (!valid[CRED] || ready[CRED]) begin
      cred_wait_d = '0;
    end else if (take && !cred_urgent) begin
      cred_wait_d = cred_wait_q + 1'b1;
    end else begin
      cred_wait_d = cred_wait_q;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Weighted round robin
  // -----------------------------------------------------------------------------------------

  logic [NCLS-1:0] wrr_req;
  logic [NCLS-1:0] wrr_gnt;
  logic            wrr_used;
  logic [NCLS-1:0] elig_first;
  logic [NCLS-1:0] elig_second;

  // An urgent credit return takes the first place outside the weighted order, so it does not
  // request there; the grant then names the class of the second place.
  assign wrr_req     = cred_urgent ? (valid & ~CRED_MASK) : valid;

  // Eligible waiting classes: from the registered tail counters and the offered lengths. A credit
  // return never takes the second place: taken there, it would fill the tail flit's one credit
  // return and so refuse its own weighted turn, which comes next after STRM, again and again.
  assign elig_first  = valid & first_ok;
  assign elig_second = valid & second_ok & ~CRED_MASK;

  dnb_wrr_arb #(
      .N       (NCLS),
      .WEIGHT_W(8)
  ) u_wrr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (wrr_req),
      .weight (class_weight),
      .advance(wrr_used),
      .gnt    (wrr_gnt)
  );

  // First class of mask after class w in round-robin order (REQ, RSP, STRM, CRED cyclic), w itself
  // excluded; one-hot or zero.
  function automatic logic [NCLS-1:0] next_in(input logic [NCLS-1:0] mask, input int w);
    logic [NCLS-1:0] r;
    int              i;
    r = '0;
    for (int k = NCLS - 1; k >= 1; k--) begin
      i = w + k;
      if (i >= NCLS) i = i - NCLS;
      if (mask[i]) begin
        r    = '0;
        r[i] = 1'b1;
      end
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Share balance
  // -----------------------------------------------------------------------------------------

  // Share balance per class: places a class took on behalf of another (negative) or gave to
  // another (positive). A grant to a class that would need a PAD passes to an eligible class; the
  // grant counts as used and one place moves from the receiver's balance to the holder's. A class
  // that owes places repays when it wins a grant while a class it owes is eligible: that class
  // takes the place and the grant counts as used. Every used grant is thus one place, taken by its
  // class or recorded, and the places of a class differ from its weighted grants by its balance,
  // at most BAL_MAX. A place passed on while the holder's or the receiver's balance is at the
  // limit is not recorded and does not use the grant: the holder keeps its turn.
  localparam int BAL_W = 4;
  localparam int BAL_MAX = (1 << (BAL_W - 1)) - 1;

  typedef logic signed [BAL_W-1:0] bal_t;

  bal_t [NCLS-1:0] bal_q;
  bal_t [NCLS-1:0] bal_d;
  logic [NCLS-1:0] owed;  // balance above 0
  logic [NCLS-1:0] owes;  // balance below 0
  logic [NCLS-1:0] inc_ok;  // balance below +BAL_MAX
  logic [NCLS-1:0] dec_ok;  // balance above -BAL_MAX

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      owed[c]   = (bal_q[c] > bal_t'(0));
      owes[c]   = (bal_q[c] < bal_t'(0));
      inc_ok[c] = (bal_q[c] < bal_t'(BAL_MAX));
      dec_ok[c] = (bal_q[c] > bal_t'(-BAL_MAX));
    end
  end

  // One place for grant w among the classes elig: the class that takes it, whether the grant is
  // used, and the balance to raise (inc) and to lower (dec).
  typedef struct packed {
    logic [NCLS-1:0] tgt;
    logic            used;
    logic [NCLS-1:0] inc;
    logic [NCLS-1:0] dec;
  } place_t;

  function automatic place_t place_for(input logic [NCLS-1:0] elig, input int w,
                                       input logic [NCLS-1:0] owed_m, input logic [NCLS-1:0] owes_m,
                                       input logic [NCLS-1:0] inc_m, input logic [NCLS-1:0] dec_m);
    place_t            p;
    logic   [NCLS-1:0] to_owed;
    p       = '0;
    to_owed = next_in(elig & owed_m, w);
    if (elig == '0) begin
      // No class is eligible: the PAD is forced by the per-flit limits.
      p.tgt[w] = 1'b1;
      p.used   = 1'b1;
    end else if (!elig[w]) begin
      // Passed on, preferably to a class that is owed places. Recorded in the balances, the place
      // uses a grant of w's turn and is repaid to w later; beyond the balance range it is not
      // recorded and the turn stays with w.
      p.tgt = (to_owed != '0) ? to_owed : next_in(elig, w);
      if (inc_m[w] && ((p.tgt & dec_m) != '0)) begin
        p.used   = 1'b1;
        p.inc[w] = 1'b1;
        p.dec    = p.tgt;
      end
    end else if (owes_m[w] && (to_owed != '0)) begin
      // Repayment: the owed class takes the place, the grant of w is used.
      p.tgt    = to_owed;
      p.used   = 1'b1;
      p.inc[w] = 1'b1;
      p.dec    = to_owed;
    end else begin
      p.tgt[w] = 1'b1;
      p.used   = 1'b1;
    end
    return p;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Places per possible grant
  // -----------------------------------------------------------------------------------------

  // For each possible grant w: the first place, and as second place the next class after the
  // first that is eligible for it; with an urgent credit return (first place CRED) the second
  // place for w among the other classes.
  place_t [NCLS-1:0]           first_w;
  place_t [NCLS-1:0]           urgent_w;
  logic   [NCLS-1:0][NCLS-1:0] second_w;

  always_comb begin
    for (int w = 0; w < NCLS; w++) begin
      first_w[w]  = place_for(elig_first, w, owed, owes, inc_ok, dec_ok);
      urgent_w[w] = place_for(elig_second, w, owed, owes, inc_ok, dec_ok);
      second_w[w] = '0;
      for (int f = 0; f < NCLS; f++) begin
        if (first_w[w].tgt[f]) second_w[w] = next_in(elig_second, f);
      end
    end
  end

  // Select by the weighted grant (AND-OR over the one-hot grant).
  place_t            first_sel;
  place_t            urgent_sel;
  logic   [NCLS-1:0] second_wrr;

  always_comb begin
    first_sel  = '0;
    urgent_sel = '0;
    second_wrr = '0;
    for (int w = 0; w < NCLS; w++) begin
      first_sel  = first_sel | (first_w[w] & place_t'({$bits(place_t) {wrr_gnt[w]}}));
      urgent_sel = urgent_sel | (urgent_w[w] & place_t'({$bits(place_t) {wrr_gnt[w]}}));
      second_wrr = second_wrr | (second_w[w] & {NCLS{wrr_gnt[w]}});
    end
  end

  logic [NCLS-1:0] first_cand;
  logic [NCLS-1:0] second_cand;
  logic            pair_ok;

  always_comb begin
    if (cred_urgent) begin
      first_cand  = CRED_MASK;
      second_cand = urgent_sel.tgt;
    end else begin
      first_cand  = first_sel.tgt;
      second_cand = second_wrr;
    end
    pair_ok = ((first_cand & first_ok) != '0) && ((second_cand & second_ok) != '0);
  end

  assign take  = take_allowed && (valid != '0);
  assign dual  = take && dual_allowed && pair_ok;
  assign sel0  = first_cand;
  assign sel1  = dual ? second_cand : '0;
  assign ready = (take ? sel0 : '0) | sel1;

  // -----------------------------------------------------------------------------------------
  // State update
  // -----------------------------------------------------------------------------------------

  // The weighted grant is used when its place is taken (first place, or the second place beside
  // an urgent credit return) and not passed on; the balances move with the place taken.
  logic            wrr_place;
  logic [NCLS-1:0] bal_inc;
  logic [NCLS-1:0] bal_dec;

  always_comb begin
    wrr_place = cred_urgent ? dual : take;
    wrr_used  = wrr_place && (cred_urgent ? urgent_sel.used : first_sel.used);
    bal_inc   = wrr_place ? (cred_urgent ? urgent_sel.inc : first_sel.inc) : '0;
    bal_dec   = wrr_place ? (cred_urgent ? urgent_sel.dec : first_sel.dec) : '0;
    for (int c = 0; c < NCLS; c++) begin
      bal_d[c] = bal_q[c];
      if (bal_inc[c]) begin
        bal_d[c] = bal_q[c] + bal_t'(1);
      end else if (bal_dec[c]) begin
        bal_d[c] = bal_q[c] - bal_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bal_q       <= '0;
      cred_wait_q <= '0;
    end else begin
      bal_q       <= bal_d;
      cred_wait_q <= cred_wait_d;
    end
  end

endmodule
