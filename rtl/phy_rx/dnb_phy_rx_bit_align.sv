// dnb_phy_rx_bit_align: bit alignment and bit-lock hunt of one receive lane (data, spare, valid).
//
// Function: the aligned word is bits [o+15:o] of {w_cur, w_prev} (w_prev: previous receive word
//   of the lane), o = 1..16 (offset_q = o - 1): a lane without bit skew reads w_cur itself. Per
//   offset, sliding-window trees detect ALIGN_MARK and ALIGN_SPACE (none where all 16 offsets
//   show it: a run of 31 equal bits) and the words at most one bit away from each, registered at
//   the strobe. While hunt_en the lock rule of chapter "Logical PHY" runs: without a candidate the
//   lowest offset showing MARK (else SPACE) forms one, with the next one or two offsets as well
//   where the run of offsets showing it goes on; a marker word at some of them only keeps those.
//   The candidate counts its MARK word at its phase and its SPACE word at phase + 1; 3 words at one
//   offset, with MARK and SPACE each received or seen with one bit flipped, lock the lane. An
//   instance with neither word drops a one-word candidate, or one that missed the one before too.
//   After lock o and the phase are kept until hunt_start, and pos1 marks every strobe at phase +
//   1 (the position-1 word), whether or not the marker is received there, including the strobe
//   that locks.
// Latency: aligned is combinational from the receive word (written into the deskew FIFO at the
//   strobe). The detection vectors are registered at the strobe and evaluated in the next cycle
//   (stb_d1); pos1 is registered then, so it is high in the cycle after stb_d1.
// Handshakes: none; strobe qualifies raw; stb_d1, cnt_d1 and cnt_d1_prev (cnt_d1 - 1) come from
//   the module.
module dnb_phy_rx_bit_align (
    // Clock and reset
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Receive word of the lane and its strobe
    input  logic                                 strobe,
    input  logic [  dnb_phy_pkg::PHY_WORD_W-1:0] raw,
    // The module's strobe delayed by one cycle, the strobe count of that strobe and the count
    // before it
    input  logic                                 stb_d1,
    input  logic [dnb_phy_rx_pkg::STB_CNT_W-1:0] cnt_d1,
    input  logic [dnb_phy_rx_pkg::STB_CNT_W-1:0] cnt_d1_prev,
    // Hunt control: clear the lock (pulse), hunt enable (level)
    input  logic                                 hunt_start,
    input  logic                                 hunt_en,
    // Aligned word, previous receive word, lock state and the position-1 event
    output logic [  dnb_phy_pkg::PHY_WORD_W-1:0] aligned,
    output logic [  dnb_phy_pkg::PHY_WORD_W-1:0] w_prev,
    output logic                                 locked,
    output logic                                 pos1
);

  import dnb_phy_pkg::*;
  import dnb_phy_rx_pkg::*;

  localparam int W = PHY_WORD_W;
  localparam int NOFF = W;  // offsets 1..16, encoded 0..15
  localparam int HITS_W = 2;
  localparam int RUN_N = 3;  // offsets of a candidate: a flipped bit lengthens a run by up to 2
  localparam logic [RUN_N-1:0] RUN_ONE = RUN_N'(1);  // the candidate stands at offset_q only
  localparam logic [HITS_W-1:0] LOCK_WORDS = HITS_W'(ALIGN_LOCK_WORDS);

  if (ALIGN_LOCK_WORDS < 2 || ALIGN_LOCK_WORDS > 3) begin : g_bad_lock_words
    $error("dnb_phy_rx_bit_align: ALIGN_LOCK_WORDS must be 2 or 3");
  end

  logic [        W-1:0] w_prev_q;
  logic [      2*W-2:0] window;  // bits [31:1] of {raw, w_prev}: bit k starts offset k + 1
  logic [     NOFF-1:0] ones;  // aligned word at offset o is ALIGN_MARK
  logic [     NOFF-1:0] zeros;  // aligned word at offset o is ALIGN_SPACE
  logic [     NOFF-1:0] near_ones;  // aligned word at offset o has at most one bit 0
  logic [     NOFF-1:0] near_zeros;  // aligned word at offset o has at most one bit 1
  logic                 all_ones;  // all 16 offsets show ALIGN_MARK (31 ones: no marker word)
  logic                 all_zeros;  // all 16 offsets show ALIGN_SPACE
  logic [     NOFF-1:0] ones_q;  // marker words, registered at the strobe
  logic [     NOFF-1:0] zeros_q;
  logic [     NOFF-1:0] near_ones_q;
  logic [     NOFF-1:0] near_zeros_q;
  logic [          3:0] offset_q;
  logic [STB_CNT_W-1:0] phase_q;  // strobe count of the candidate's MARK word
  logic [   HITS_W-1:0] hits_q;  // marker words of the candidate
  logic                 mark_seen_q;  // the MARK word of the current instance was received
  logic                 got_mark_q;  // the candidate has shown MARK (received or one bit off)
  logic                 got_space_q;  // the candidate has shown SPACE (received or one bit off)
  logic                 missed_q;  // the candidate's previous instance had neither word
  logic [    RUN_N-1:0] run_q;  // bit i: the candidate stands at offset_q + i (bit 0 set)
  logic                 cand_q;
  logic                 locked_q;
  logic                 pos1_q;

  assign window  = {raw, w_prev_q[W-1:1]};

  // Aligned word: a 16:1 mux per bit on the registered offset.
  assign aligned = window[{1'b0, offset_q}+:W];

  // Sliding windows of 16 bits at the 16 offsets, sharing 2-, 4- and 8-bit windows: all ones
  // (AND) and at most one zero (a 2-bit window has at most one zero when either bit is 1; two
  // halves have at most one zero when one half has none and the other at most one).
  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    logic [2*W-2:0] b;
    logic [2*W-3:0] and2;
    logic [2*W-5:0] and4;
    logic [2*W-9:0] and8;
    logic [2*W-3:0] le2;  // at most one zero in 2 bits
    logic [2*W-5:0] le4;
    logic [2*W-9:0] le8;
    assign b = (pol == 0) ? window : ~window;
    for (genvar k = 0; k < 2 * W - 2; k++) begin : g_w2
      assign and2[k] = b[k] & b[k+1];
      assign le2[k]  = b[k] | b[k+1];
    end
    for (genvar k = 0; k < 2 * W - 4; k++) begin : g_w4
      assign and4[k] = and2[k] & and2[k+2];
      assign le4[k]  = (and2[k] & le2[k+2]) | (le2[k] & and2[k+2]);
    end
    for (genvar k = 0; k < 2 * W - 8; k++) begin : g_w8
      assign and8[k] = and4[k] & and4[k+4];
      assign le8[k]  = (and4[k] & le4[k+4]) | (le4[k] & and4[k+4]);
    end
    for (genvar o = 0; o < NOFF; o++) begin : g_w16
      if (pol == 0) begin : g_ones
        assign ones[o]      = and8[o] & and8[o+8];
        assign near_ones[o] = (and8[o] & le8[o+8]) | (le8[o] & and8[o+8]);
      end else begin : g_zeros
        assign zeros[o]      = and8[o] & and8[o+8];
        assign near_zeros[o] = (and8[o] & le8[o+8]) | (le8[o] & and8[o+8]);
      end
    end
  end

  // Offsets 1 and 16 together cover the whole 31-bit window.
  assign all_ones  = ones[0] & ones[NOFF-1];
  assign all_zeros = zeros[0] & zeros[NOFF-1];

  // Datapath registers of the strobe (no reset: consumed only while hunting or when locked)
  always_ff @(posedge clk) begin
    if (strobe) begin
      w_prev_q     <= raw;
      ones_q       <= all_ones ? '0 : ones;
      zeros_q      <= all_zeros ? '0 : zeros;
      near_ones_q  <= near_ones;
      near_zeros_q <= near_zeros;
    end
  end

  // Lock hunt, evaluated in the cycle after the strobe (stb_d1) on the registered vectors. The
  // offsets offset_q + 1 and + 2 of a candidate are read through the same mux as offset_q, on the
  // vectors shifted by one and by two.
  logic [NOFF-1:0] ones_up[RUN_N];  // ones_up[i][o] = ones_q[o + i]
  logic [NOFF-1:0] zeros_up[RUN_N];
  logic [NOFF-1:0] near_ones_up[RUN_N];
  logic [NOFF-1:0] near_zeros_up[RUN_N];
  logic at_mark;  // the strobe is the candidate's MARK strobe
  logic at_space;  // the strobe is the candidate's SPACE strobe (position 1)
  logic [RUN_N-1:0] word_at;  // bit i: the expected marker word at offset_q + i
  logic [RUN_N-1:0] near_at;  // bit i: that word with at most one bit flipped
  logic [RUN_N-1:0] recv;  // the offsets of the candidate that received the word
  logic hit;
  logic mark_hit;
  logic space_hit;
  logic [RUN_N-1:0] run_next;
  logic [1:0] shift_next;  // offset_q moves up to the lowest offset that received it
  logic near_mark;  // MARK strobe: MARK with at most one bit flipped
  logic near_space;  // SPACE strobe: SPACE with at most one bit flipped
  logic got_mark_next;
  logic got_space_next;
  logic miss;  // an instance of the candidate without either marker word
  logic drop;  // the miss ends the candidate
  logic lock_now;
  logic take_new;
  logic [HITS_W-1:0] hits_sum;  // saturating: a stuck-at-one lane keeps adding MARK words
  logic [HITS_W:0] hits_wide;
  logic any_ones;
  logic any_zeros;
  logic [3:0] lowest_ones;
  logic [3:0] lowest_zeros;
  logic [RUN_N-1:0] cand_ones;  // the run of offsets showing MARK from lowest_ones
  logic [RUN_N-1:0] cand_zeros;

  for (genvar i = 0; i < RUN_N; i++) begin : g_up
    assign ones_up[i] = ones_q >> i;
    assign zeros_up[i] = zeros_q >> i;
    assign near_ones_up[i] = near_ones_q >> i;
    assign near_zeros_up[i] = near_zeros_q >> i;
    assign word_at[i] = (at_mark && ones_up[i][offset_q]) || (at_space && zeros_up[i][offset_q]);
    assign near_at[i] = (at_mark && near_ones_up[i][offset_q]) ||
        (at_space && near_zeros_up[i][offset_q]);
  end

  assign at_mark = (cnt_d1 == phase_q);
  assign at_space = (cnt_d1_prev == phase_q);
  assign recv = run_q & word_at;
  assign hit = |recv;
  assign mark_hit = at_mark && hit;
  assign space_hit = at_space && hit;
  assign near_mark = at_mark && |(run_q & near_at);
  assign near_space = at_space && |(run_q & near_at);
  assign got_mark_next = got_mark_q || near_mark;
  assign got_space_next = got_space_q || near_space;
  assign miss = cand_q && at_space && !space_hit && !mark_seen_q;
  assign drop = miss && (missed_q || hits_q == HITS_W'(1'b1));
  assign hits_wide = {1'b0, hits_q} + (HITS_W + 1)'(mark_hit) + (HITS_W + 1)'(space_hit);
  assign hits_sum = hits_wide[HITS_W] ? '1 : hits_wide[HITS_W-1:0];
  assign lock_now = cand_q && !drop && (run_next == RUN_ONE) && (hits_sum >= LOCK_WORDS) &&
      got_mark_next && got_space_next;
  assign take_new = (!cand_q || drop) && (any_ones || any_zeros);

  // A word received at some offsets of the candidate keeps those; offset_q moves to the lowest.
  always_comb begin
    run_next   = run_q;
    shift_next = 2'd0;
    if (recv[0]) begin
      run_next = recv;
    end else if (recv[1]) begin
      run_next   = recv >> 1;
      shift_next = 2'd1;
    end else if (recv[2]) begin
      run_next   = RUN_ONE;
      shift_next = 2'd2;
    end
  end

  // Lowest offset showing MARK and lowest showing SPACE (candidates of a new hunt), and the run of
  // offsets above it showing the same marker (found in the same priority chain)
  always_comb begin
    any_ones = |ones_q;
    any_zeros = |zeros_q;
    lowest_ones = '0;
    lowest_zeros = '0;
    cand_ones = '0;
    cand_zeros = '0;
    for (int o = NOFF - 1; o >= 0; o--) begin
      if (ones_q[o]) begin
        lowest_ones = o[3:0];
        cand_ones   = {ones_up[1][o] && ones_up[2][o], ones_up[1][o], 1'b1};
      end
      if (zeros_q[o]) begin
        lowest_zeros = o[3:0];
        cand_zeros   = {zeros_up[1][o] && zeros_up[2][o], zeros_up[1][o], 1'b1};
      end
    end
  end

  // Lock state and position-1 event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      pos1_q   <= 1'b0;
    end else if (hunt_start) begin
      locked_q <= 1'b0;
      pos1_q   <= 1'b0;
    end else begin
      pos1_q <= stb_d1 && at_space && (locked_q || (hunt_en && lock_now));
      if (stb_d1 && hunt_en && !locked_q && lock_now) begin
        locked_q <= 1'b1;
      end
    end
  end

  // Candidate: offset, phase, marker words of the hunt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q    <= '0;
      phase_q     <= '0;
      hits_q      <= '0;
      mark_seen_q <= 1'b0;
      got_mark_q  <= 1'b0;
      got_space_q <= 1'b0;
      missed_q    <= 1'b0;
      run_q       <= RUN_ONE;
      cand_q      <= 1'b0;
    end else if (hunt_start) begin
      cand_q <= 1'b0;
    end else if (stb_d1 && hunt_en && !locked_q) begin
      if (take_new) begin
        cand_q      <= 1'b1;
        hits_q      <= HITS_W'(1);
        mark_seen_q <= any_ones;
        got_mark_q  <= any_ones;
        got_space_q <= !any_ones;
        missed_q    <= 1'b0;
        run_q       <= any_ones ? cand_ones : cand_zeros;
        offset_q    <= any_ones ? lowest_ones : lowest_zeros;
        phase_q     <= any_ones ? cnt_d1 : cnt_d1_prev;
      end else if (drop) begin
        cand_q <= 1'b0;
      end else if (cand_q) begin
        hits_q <= hits_sum;
        got_mark_q <= got_mark_next;
        got_space_q <= got_space_next;
        run_q <= run_next;
        offset_q <= offset_q + {2'b00, shift_next};
        if (at_space) begin
          missed_q <= miss;
        end
        if (at_mark) begin
          mark_seen_q <= mark_hit;
        end
      end
    end
  end

  assign w_prev = w_prev_q;
  assign locked = locked_q;
  assign pos1   = pos1_q;

endmodule
