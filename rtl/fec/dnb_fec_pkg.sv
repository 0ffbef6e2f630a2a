// dnb_fec_pkg: constants and elaboration-time functions of the F256 FEC code.
// The code of the chapter "Flit and message formats", section "F256 with FEC": four interleaved
// RS(64,62) codewords over GF(2^8) (field polynomial 0x11D, alpha = 0x02, generator
// (x + 1)(x + alpha)). Parity and syndromes are linear in the flit bits, so each of their bits is
// the XOR of a fixed set of flit bits; the functions below compute those sets once at elaboration.
// The decoder's logarithm table is computed here as well (a constant table, no generator file).
package dnb_fec_pkg;

  localparam int FLIT_BYTES = 256;
  localparam int FLIT_W = FLIT_BYTES * 8;
  localparam int SYM_W = 8;
  // Interleaved codewords per flit and symbols per codeword (62 data, 2 parity).
  localparam int NUM_CW = 4;
  localparam int CW_SYMS = 64;
  localparam int CW_PARITY = 2;
  localparam int CW_DATA = CW_SYMS - CW_PARITY;
  localparam int SYM_IDX_W = $clog2(CW_SYMS);
  localparam int CW_IDX_W = $clog2(NUM_CW);
  // Order of the multiplicative group of GF(2^8).
  localparam int GF_ORDER = 255;
  localparam logic [8:0] FIELD_POLY = 9'h11D;
  localparam logic [SYM_W-1:0] ALPHA = 8'h02;
  // Check bits per codeword (two parity symbols, or the two syndromes S0 and S1).
  localparam int CW_CHECK_W = CW_PARITY * SYM_W;
  localparam int CHECK_W = NUM_CW * CW_CHECK_W;
  // First byte of the parity group (bytes 248..255).
  localparam int PARITY_BYTE0 = FLIT_BYTES - NUM_CW * CW_PARITY;
  // Masked reductions run over quarters of the flit in the first stage: a codeword has 16 bytes
  // in each quarter, so each partial is an XOR of at most 128 flit bits.
  localparam int NUM_QUARTERS = 4;
  localparam int QUARTER_W = FLIT_W / NUM_QUARTERS;

  typedef logic [GF_ORDER:0][SYM_W-1:0] gf_table_t;

  // Codeword of flit byte b: (b[7:6] + b[2:1]) mod 4.
  function automatic int cw_of_byte(int b);
    return ((b / 64) + ((b / 2) % 4)) % NUM_CW;
  endfunction

  // Symbol index (0 = highest degree) of flit byte b within its codeword.
  function automatic int sym_of_byte(int b);
    return 2 * (b / 8) + (b % 2);
  endfunction

  // Product in GF(2^8) modulo FIELD_POLY (shift and add).
  function automatic logic [SYM_W-1:0] gf_mul(logic [SYM_W-1:0] a, logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] acc;
    logic [SYM_W-1:0] sh;
    acc = '0;
    sh  = a;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) acc = acc ^ sh;
      sh = sh[SYM_W-1] ? ((sh << 1) ^ FIELD_POLY[SYM_W-1:0]) : (sh << 1);
    end
    return acc;
  endfunction

  function automatic logic [SYM_W-1:0] gf_pow_alpha(int e);
    logic [SYM_W-1:0] x;
    x = 8'h01;
    for (int i = 0; i < e; i++) x = gf_mul(x, ALPHA);
    return x;
  endfunction

  function automatic logic [SYM_W-1:0] gf_inv(logic [SYM_W-1:0] a);
    logic [SYM_W-1:0] r;
    r = '0;
    for (int i = 1; i <= GF_ORDER; i++) begin
      if (gf_mul(a, SYM_W'(unsigned'(i))) == 8'h01) r = SYM_W'(unsigned'(i));
    end
    return r;
  endfunction

  // Logarithm to base alpha of every nonzero symbol (entry 0 is unused and 0).
  function automatic gf_table_t gf_log_table();
    gf_table_t t;
    logic [SYM_W-1:0] x;
    t = '0;
    x = 8'h01;
    for (int e = 0; e < GF_ORDER; e++) begin
      t[x] = SYM_W'(unsigned'(e));
      x = gf_mul(x, ALPHA);
    end
    return t;
  endfunction

  // Contribution of bit j of a data symbol of weight w = alpha^(63-n) to the parity of its
  // codeword: [15:8] to symbol 62 (coefficient of x^1), [7:0] to symbol 63 (x^0). With A the sum
  // of the data symbols and B their sum weighted by w: p62 = (A + B) / (alpha + 1) and
  // p63 = A + p62, which makes c(1) = c(alpha) = 0.
  function automatic logic [CW_CHECK_W-1:0] parity_column(logic [SYM_W-1:0] w, int j,
                                                          logic [SYM_W-1:0] inv_a1);
    logic [SYM_W-1:0] a;
    logic [SYM_W-1:0] p62;
    a   = SYM_W'(1'b1) << j;
    p62 = gf_mul(a ^ gf_mul(a, w), inv_a1);
    return {p62, a ^ p62};
  endfunction

  // Contribution of bit j of a symbol of weight w to the syndromes of its codeword: [15:8] to
  // S1 = c(alpha), [7:0] to S0 = c(1).
  function automatic logic [CW_CHECK_W-1:0] syndrome_column(logic [SYM_W-1:0] w, int j);
    logic [SYM_W-1:0] a;
    a = SYM_W'(1'b1) << j;
    return {gf_mul(a, w), a};
  endfunction

  // Dependency mask of check bit i (0..CHECK_W-1: codeword i / CW_CHECK_W, bit i % CW_CHECK_W of
  // its parity or syndrome pair) on the flit bits. Parity depends on the data bytes only; the
  // syndromes on all 64 bytes of the codeword.
  function automatic logic [FLIT_W-1:0] check_mask(bit syndrome, int i);
    logic [FLIT_W-1:0] mask;
    logic [CW_CHECK_W-1:0] col;
    logic [SYM_W-1:0] w;
    logic [SYM_W-1:0] inv_a1;
    int k;
    int n;
    mask   = '0;
    k      = i / CW_CHECK_W;
    inv_a1 = gf_inv(ALPHA ^ 8'h01);
    for (int b = 0; b < FLIT_BYTES; b++) begin
      n = sym_of_byte(b);
      if (cw_of_byte(b) == k && (syndrome || n < CW_DATA)) begin
        w = gf_pow_alpha(CW_SYMS - 1 - n);
        for (int j = 0; j < SYM_W; j++) begin
          col = syndrome ? syndrome_column(w, j) : parity_column(w, j, inv_a1);
          mask[8*b+j] = col[i%CW_CHECK_W];
        end
      end
    end
    return mask;
  endfunction

  // Flit byte of symbol n of codeword k.
  function automatic int byte_of_sym(int k, int n);
    int b;
    b = 0;
    for (int x = 0; x < FLIT_BYTES; x++) begin
      if (cw_of_byte(x) == k && sym_of_byte(x) == n) b = x;
    end
    return b;
  endfunction

endpackage
