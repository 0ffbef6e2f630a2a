// dnb_fec_ref_pkg: reference model of the F256 FEC code, written from the chapter "Flit and
// message formats", section "F256 with FEC", independently of the RTL: symbols gathered by the
// byte formula b = 8 * (n div 2) + 2 * ((k - n div 16) mod 4) + n mod 2, parity by polynomial
// division by g(x) = x^2 + 0x03 x + 0x02, syndromes by Horner's rule, and the decoder by trying
// every position of the shortened code for a single error matching the two syndromes.
package dnb_fec_ref_pkg;

  typedef logic [255:0][7:0] flit_b_t;
  typedef logic [63:0][7:0] cw_t;

  typedef struct {
    flit_b_t    flit;
    logic [3:0] corrected;
    logic [3:0] uncorr;
  } dec_t;

  class dnb_fec_ref;

    // Multiply in GF(2^8) mod x^8 + x^4 + x^3 + x^2 + 1, Russian-peasant style.
    static function logic [7:0] mul(logic [7:0] a, logic [7:0] b);
      logic [7:0] r = 8'h00;
      logic [7:0] x = a;
      logic [7:0] y = b;
      while (y != 0) begin
        if (y[0]) r ^= x;
        x = {x[6:0], 1'b0} ^ (x[7] ? 8'h1D : 8'h00);
        y = y >> 1;
      end
      return r;
    endfunction

    static function int byte_of(int k, int n);
      return 8 * (n / 2) + 2 * ((k - n / 16 + 4) % 4) + n % 2;
    endfunction

    static function cw_t gather(flit_b_t f, int k);
      cw_t c;
      for (int n = 0; n < 64; n++) c[n] = f[byte_of(k, n)];
      return c;
    endfunction

    // Remainder of m(x) x^2 mod g(x), m = symbols 0..61 (symbol 0 highest degree): a two-stage
    // LFSR fed symbol by symbol. Returns {r1, r0}: symbol 62 = r1 (x^1), symbol 63 = r0.
    static function logic [15:0] parity(cw_t c);
      logic [7:0] r1 = 0;
      logic [7:0] r0 = 0;
      logic [7:0] fb;
      for (int n = 0; n < 62; n++) begin
        fb = c[n] ^ r1;
        r1 = r0 ^ mul(fb, 8'h03);
        r0 = mul(fb, 8'h02);
      end
      return {r1, r0};
    endfunction

    static function flit_b_t encode(flit_b_t f);
      flit_b_t o = f;
      logic [15:0] p;
      for (int k = 0; k < 4; k++) begin
        p = parity(gather(f, k));
        o[byte_of(k, 62)] = p[15:8];
        o[byte_of(k, 63)] = p[7:0];
      end
      return o;
    endfunction

    // Evaluate the codeword polynomial at x (Horner, symbol 0 first).
    static function logic [7:0] eval(cw_t c, logic [7:0] x);
      logic [7:0] acc = 0;
      for (int n = 0; n < 64; n++) acc = mul(acc, x) ^ c[n];
      return acc;
    endfunction

    static function dec_t decode(flit_b_t f);
      dec_t d;
      cw_t c;
      logic [7:0] s0;
      logic [7:0] s1;
      logic [7:0] w;
      int found;
      d.flit = f;
      d.corrected = '0;
      d.uncorr = '0;
      for (int k = 0; k < 4; k++) begin
        c  = gather(f, k);
        s0 = eval(c, 8'h01);
        s1 = eval(c, 8'h02);
        if (s0 == 0 && s1 == 0) continue;
        found = -1;
        // Error value e at symbol n gives s0 = e and s1 = e * alpha^(63-n).
        w = 8'h01;
        for (int n = 63; n >= 0; n--) begin
          if (s0 != 0 && mul(s0, w) == s1) found = n;
          w = mul(w, 8'h02);
        end
        if (found >= 0) begin
          d.flit[byte_of(k, found)] ^= s0;
          d.corrected[k] = 1'b1;
        end else begin
          d.uncorr[k] = 1'b1;
        end
      end
      return d;
    endfunction

    static function bit is_codeword(flit_b_t f);
      for (int k = 0; k < 4; k++) begin
        if (eval(gather(f, k), 8'h01) != 0 || eval(gather(f, k), 8'h02) != 0) return 1'b0;
      end
      return 1'b1;
    endfunction

  endclass

endpackage
