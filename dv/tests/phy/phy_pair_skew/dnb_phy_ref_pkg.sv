// dnb_phy_ref_pkg: reference functions of the logical PHY pair test, written from the chapter
// "Logical PHY": scrambler sequence x^23 + x^18 + 1 (word bits u_j = S[17-j] ^ S[22-j], state
// advanced by 16), per-lane seeds, byte-to-lane striping of one slice, the lane map position
// x(i) of a logical lane, lane ID words, pattern words and valid-lane codes. The self check
// compares the functions with the examples the chapter gives. No timing: functions only.
package dnb_phy_ref_pkg;

  localparam int WORD = 16;
  localparam int LFSR = 23;
  localparam int MAXP = 68;
  localparam int MAXR = 256;

  localparam logic [15:0] W_ALIGN_MARK = 16'hFFFF;
  localparam logic [15:0] W_ALIGN_SPACE = 16'h0000;
  localparam logic [15:0] W_ALIGN_FILL = 16'h5555;
  localparam logic [15:0] W_TRACK = 16'hAAAA;
  localparam logic [15:0] W_VALID_IDLE = 16'h0000;
  localparam logic [15:0] W_VALID_FIRST = 16'h00FF;

  typedef logic [LFSR-1:0] lfsr_t;
  typedef logic [MAXR*8-1:0] rdi_t;

  // seed(k) = (k * 0x2CB5A7 + 0x1FE341) mod 2^23, 0x7FFFFF where that is 0.
  function automatic lfsr_t seed(input int unsigned k);
    logic [63:0] v;
    v = 64'(k) * 64'h2C_B5A7 + 64'h1F_E341;
    return (v[LFSR-1:0] == '0) ? 23'h7F_FFFF : v[LFSR-1:0];
  endfunction

  // Seed index of the LFSR of physical lane a of module m (n data lanes per module): the data
  // lanes use their scrambler's index 64*m + a, the spare lanes 256 + 72*m + a. The PRBS pattern
  // of lane a is the sequence of this LFSR.
  function automatic int unsigned lane_index(input int m, input int a, input int n);
    return (a < n) ? unsigned'(64 * m + a) : unsigned'(256 + 72 * m + a);
  endfunction

  // The 16 sequence bits of the next word from state S.
  function automatic logic [15:0] word_of(input lfsr_t s);
    logic [15:0] u;
    for (int j = 0; j < WORD; j++) u[j] = s[17-j] ^ s[22-j];
    return u;
  endfunction

  // State after one word whose sequence bits were b: S'[k] = b[15-k] (k < 16), S[k-16] above.
  function automatic lfsr_t next_of(input lfsr_t s, input logic [15:0] b);
    lfsr_t n;
    for (int k = 0; k < WORD; k++) n[k] = b[15-k];
    for (int k = WORD; k < LFSR; k++) n[k] = s[k-WORD];
    return n;
  endfunction

  function automatic lfsr_t advance(input lfsr_t s);
    return next_of(s, word_of(s));
  endfunction

  // Lane word of logical lane i of module m for slice g of an RDI word: byte s of the slice goes
  // to lane s mod L of module (s div L) mod M, byte position s div (L*M).
  function automatic logic [15:0] stripe_word(input rdi_t word, input int g, input int m,
                                              input int i, input int mods, input int lanes);
    logic [15:0] w;
    int          bs;
    bs = 2 * mods * lanes;
    for (int j = 0; j < 2; j++) w[8*j+:8] = word[8*(g*bs+i+lanes*m+lanes*mods*j)+:8];
    return w;
  endfunction

  // Physical lane x(i) of logical lane i: the i-th lane at or above h with no failure; -1 when
  // there is none.
  function automatic int lane_pos(input logic [MAXP-1:0] fail, input int h, input int i,
                                  input int p);
    int cnt;
    cnt = 0;
    for (int x = h; x < p; x++) begin
      if (!fail[x]) begin
        if (cnt == i) return x;
        cnt++;
      end
    end
    return -1;
  endfunction

  function automatic logic [15:0] laneid(input int a);
    logic [7:0] id;
    id = 8'(unsigned'(a));
    return {~id, id};
  endfunction

  // Align pattern word at position p of the period.
  function automatic logic [15:0] align_word(input int p);
    if (p == 0) return W_ALIGN_MARK;
    if (p == 1) return W_ALIGN_SPACE;
    return W_ALIGN_FILL;
  endfunction

  // Check of the functions against the chapter's examples; returns the number of mismatches.
  function automatic int self_check();
    int   bad;
    rdi_t w;
    bad = 0;
    if (seed(0) != 23'h1F_E341) bad++;
    if (seed(1) != 23'h4C_98E8) bad++;
    if (seed(64) != 23'h4D_4D01) bad++;
    if (word_of(seed(0)) != 16'h68E3) bad++;
    if (advance(seed(0)) != 23'h41_C716) bad++;
    for (int unsigned k = 0; k < 512; k++) if (seed(k) == 23'h7F_FFFF) bad++;
    if (laneid(5) != 16'hFA05) bad++;
    if (laneid(67) != 16'hBC43) bad++;
    // Baseband-DFE full width: byte 70 to module 1 lane 6 bits [7:0], byte 200 to module 1 lane
    // 8 bits [15:8].
    w = '0;
    w[8*70+:8] = 8'hA5;
    w[8*200+:8] = 8'h3C;
    if (stripe_word(w, 0, 1, 6, 2, 64) != 16'h00A5) bad++;
    if (stripe_word(w, 0, 1, 8, 2, 64) != 16'h3C00) bad++;
    // Spare example: N = 16, S = 2, lane 5 failed: logical 5 on lane 6, logical 15 on lane 16.
    if (lane_pos(68'h20, 0, 5, 18) != 6) bad++;
    if (lane_pos(68'h20, 0, 15, 18) != 16) bad++;
    if (lane_pos(68'h20, 0, 4, 18) != 4) bad++;
    return bad;
  endfunction

endpackage
