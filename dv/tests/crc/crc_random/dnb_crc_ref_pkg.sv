// dnb_crc_ref_pkg: reference CRC of the CRC unit test, written from the chapter "Flit and message
// formats", section "CRC": the bit-serial definition (feedback = crc[W-1] ^ b, register shifted
// left, POLY added on feedback), bytes 0, 1, 2, ... each most significant bit first, initial
// value all ones, no final XOR; F256: CRC-32C 0x1EDC6F41 over bytes 0..251, crc[31:24] stored in
// byte 252 .. crc[7:0] in byte 255; F68: CRC-16-CCITT 0x1021 over bytes 0..65, crc[15:8] in byte
// 66, crc[7:0] in byte 67. Also the serial bit order used to place bursts, and self checks of
// the reference against published check values. No timing: functions only.
package dnb_crc_ref_pkg;

  localparam int FLIT_BITS = 2048;
  localparam int F256_FLIT_BYTES = 256;
  localparam int F256_COVERED = 252;
  localparam int F256_HDR = 4;
  localparam int F68_FLIT_BYTES = 68;
  localparam int F68_COVERED = 66;
  localparam int F68_HDR = 2;
  localparam int W32 = 32;
  localparam int W16 = 16;
  localparam logic [31:0] POLY32 = 32'h1EDC_6F41;
  localparam logic [31:0] POLY16 = 32'h0000_1021;
  localparam logic [31:0] INIT32 = 32'hFFFF_FFFF;
  localparam logic [31:0] INIT16 = 32'h0000_FFFF;

  typedef logic [FLIT_BITS-1:0] flit_t;

  // Bit-serial CRC of width w over bytes 0 .. nbytes-1 of msg.
  function automatic logic [31:0] crc_serial(input int w, input logic [31:0] poly,
                                             input logic [31:0] init, input flit_t msg,
                                             input int nbytes);
    logic [31:0] crc;
    logic [31:0] mask;
    logic        fb;
    mask = (w == 32) ? 32'hFFFF_FFFF : ((32'h1 << w) - 32'h1);
    crc  = init & mask;
    for (int k = 0; k < nbytes; k++) begin
      for (int j = 7; j >= 0; j--) begin
        fb  = crc[w-1] ^ msg[8*k+j];
        crc = ((crc << 1) ^ (fb ? poly : 32'h0)) & mask;
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_f256(input flit_t flit);
    return crc_serial(W32, POLY32, INIT32, flit, F256_COVERED);
  endfunction

  function automatic logic [31:0] crc_f68(input flit_t flit);
    return crc_serial(W16, POLY16, INIT16, flit, F68_COVERED);
  endfunction

  // CRC of the flit's format: F256 32 bits, F68 in bits 15:0, Raw (and anything else) 0.
  function automatic logic [31:0] crc_of(input dnb_pkg::flit_fmt_e fmt, input flit_t flit);
    case (fmt)
      dnb_pkg::FMT_F256: return crc_f256(flit);
      dnb_pkg::FMT_F68: return crc_f68(flit);
      dnb_pkg::FMT_RAW, dnb_pkg::FMT_NONE: return 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  // The check value the flit carries in its check bytes (most significant byte first).
  function automatic logic [31:0] carried(input dnb_pkg::flit_fmt_e fmt, input flit_t flit);
    logic [31:0] c;
    c = '0;
    case (fmt)
      dnb_pkg::FMT_F256: begin
        for (int k = 0; k < 4; k++) c[31-8*k-:8] = flit[8*(F256_COVERED+k)+:8];
      end
      dnb_pkg::FMT_F68: begin
        for (int k = 0; k < 2; k++) c[15-8*k-:8] = flit[8*(F68_COVERED+k)+:8];
      end
      dnb_pkg::FMT_RAW, dnb_pkg::FMT_NONE: c = '0;
      default: c = '0;
    endcase
    return c;
  endfunction

  // The flit with the check value placed in its check bytes.
  function automatic flit_t place(input dnb_pkg::flit_fmt_e fmt, input flit_t flit,
                                  input logic [31:0] crc);
    flit_t f;
    f = flit;
    case (fmt)
      dnb_pkg::FMT_F256: begin
        for (int k = 0; k < 4; k++) f[8*(F256_COVERED+k)+:8] = crc[31-8*k-:8];
      end
      dnb_pkg::FMT_F68: begin
        for (int k = 0; k < 2; k++) f[8*(F68_COVERED+k)+:8] = crc[15-8*k-:8];
      end
      dnb_pkg::FMT_RAW, dnb_pkg::FMT_NONE: f = flit;
      default: f = flit;
    endcase
    return f;
  endfunction

  // Flit bit index of serial (transmission order) position p: byte p/8, most significant first.
  function automatic int serial_bit(input int p);
    return 8 * (p / 8) + 7 - (p % 8);
  endfunction

  // Reference self check against published check values of the same algorithm family: the
  // ASCII string "123456789" gives 0x29B1 with poly 0x1021 / init 0xFFFF (CRC-16/IBM-3740) and
  // 0x0376E6E7 with poly 0x04C11DB7 / init 0xFFFFFFFF (CRC-32/MPEG-2), both non-reflected without
  // final XOR; and the known answers for the all-zero flits: F68 0xD5B6 (chapter "Die-to-die
  // adapter"), F256 0x7B359819 (CRC unit document, from an independent implementation).
  // Returns the number of mismatches.
  function automatic int self_check();
    flit_t s;
    int    bad;
    bad = 0;
    s   = '0;
    for (int k = 0; k < 9; k++) s[8*k+:8] = 8'(32'h31 + unsigned'(k));
    if (crc_serial(W16, POLY16, INIT16, s, 9) != 32'h29B1) bad++;
    if (crc_serial(W32, 32'h04C1_1DB7, INIT32, s, 9) != 32'h0376_E6E7) bad++;
    if (crc_f68('0) != 32'h0000_D5B6) bad++;
    if (crc_f256('0) != 32'h7B35_9819) bad++;
    return bad;
  endfunction

endpackage
