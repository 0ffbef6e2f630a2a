// dnb_retry_crc: reference CRC-32C of F256 flits, written from the chapter "Flit and message
// formats", section "CRC": polynomial 0x1EDC6F41, initial value all ones, bytes 0..251 in order,
// each byte most significant bit first, register shifted left, no final XOR; crc[31:24] stored in
// byte 252 down to crc[7:0] in byte 255. A byte table speeds it up; self_test() compares the table
// form with the bit-serial definition of the specification on random flits.
class dnb_retry_crc;

  localparam int FLIT_W = 2048;
  localparam int COVERED_BYTES = 252;
  localparam logic [31:0] POLY = 32'h1EDC_6F41;
  localparam logic [31:0] INIT = 32'hFFFF_FFFF;

  static logic [31:0] table_q[256];
  static bit table_built = 1'b0;

  static function void build();
    logic [31:0] c;
    for (int unsigned b = 0; b < 256; b++) begin
      c = b << 24;
      for (int i = 0; i < 8; i++) begin
        c = c[31] ? ((c << 1) ^ POLY) : (c << 1);
      end
      table_q[b] = c;
    end
    table_built = 1'b1;
  endfunction

  // CRC over bytes 0..251 of the flit (table form).
  static function logic [31:0] compute(logic [FLIT_W-1:0] flit);
    logic [31:0] c;
    logic [ 7:0] idx;
    if (!table_built) build();
    c = INIT;
    for (int k = 0; k < COVERED_BYTES; k++) begin
      idx = c[31:24] ^ flit[8*k+:8];
      c   = (c << 8) ^ table_q[idx];
    end
    return c;
  endfunction

  // Bit-serial definition of the specification.
  static function logic [31:0] compute_serial(logic [FLIT_W-1:0] flit);
    logic [31:0] c;
    logic        fb;
    c = INIT;
    for (int k = 0; k < COVERED_BYTES; k++) begin
      for (int i = 7; i >= 0; i--) begin
        fb = c[31] ^ flit[8*k+i];
        c  = (c << 1) ^ (fb ? POLY : 32'h0);
      end
    end
    return c;
  endfunction

  // The check bytes as stored: crc[31:24] in byte 252 .. crc[7:0] in byte 255.
  static function logic [31:0] stored(logic [FLIT_W-1:0] flit);
    return {flit[252*8+:8], flit[253*8+:8], flit[254*8+:8], flit[255*8+:8]};
  endfunction

  static function logic [FLIT_W-1:0] seal(logic [FLIT_W-1:0] flit);
    logic [31:0] c;
    c = compute(flit);
    flit[252*8+:8] = c[31:24];
    flit[253*8+:8] = c[23:16];
    flit[254*8+:8] = c[15:8];
    flit[255*8+:8] = c[7:0];
    return flit;
  endfunction

  static function bit check(logic [FLIT_W-1:0] flit);
    return compute(flit) == stored(flit);
  endfunction

  // Returns 0 when the table form disagrees with the bit-serial definition.
  static function bit self_test(int n);
    logic [FLIT_W-1:0] f;
    for (int t = 0; t < n; t++) begin
      for (int w = 0; w < FLIT_W / 32; w++) f[32*w+:32] = $urandom;
      if (compute(f) != compute_serial(f)) return 1'b0;
    end
    return 1'b1;
  endfunction

endclass
