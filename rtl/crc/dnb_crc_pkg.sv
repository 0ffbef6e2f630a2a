// dnb_crc_pkg: constants and elaboration-time functions of the flit CRC unit.
// The CRCs of the chapter "Flit and message formats" are linear in the message bits and in the
// initial value, so each check bit is the XOR of a fixed set of flit bits plus a constant. The
// functions below compute, once at elaboration, the dependency mask of every check bit on every
// flit bit and the contribution of the initial value. The generator and the checker then reduce
// ^(flit & mask) per check bit, in byte groups (pipeline stage 1) and across groups (stage 2).
package dnb_crc_pkg;

  // Flit vectors are this wide in every configuration (a whole F256 flit).
  localparam int FLIT_W = dnb_pkg::F256_BYTES * 8;
  // Widest check value (CRC-32C).
  localparam int CRC_MAX_W = dnb_pkg::CRC32_W;
  localparam int CRC_BIT_W = $clog2(CRC_MAX_W);
  // Bytes reduced per partial XOR in pipeline stage 1 (a 128-input XOR tree, 7 levels).
  localparam int GROUP_BYTES = 16;
  localparam int GROUP_W = GROUP_BYTES * 8;

  // Bytes covered by each CRC: header and payload, not the check bytes.
  localparam int F256_COVER_BYTES = dnb_pkg::F256_BYTES - dnb_pkg::F256_CRC_BYTES;
  localparam int F68_COVER_BYTES = dnb_pkg::F68_BYTES - dnb_pkg::F68_CRC_BYTES;
  // Position of the check bytes in the flit.
  localparam int F256_CRC_LSB = F256_COVER_BYTES * 8;
  localparam int F68_CRC_LSB = F68_COVER_BYTES * 8;

  // F256 with FEC (chapter "Flit and message formats", section "F256 with FEC"): the CRC covers
  // bytes 0..243 and sits in bytes 244..247; bytes 244..251 (check bytes and the first four FEC
  // parity bytes) are outside the covered range, and the pipeline reads them as zero. The CRC
  // over bytes 0..243 is the CRC over bytes 0..251 of the same flit with bytes 244..251 zero,
  // taken back through FEC_SHIFT_BITS zero bits: CRC_244(m) = U(CRC_252(m, 0)), with U the
  // inverse of FEC_SHIFT_BITS zero steps (a constant 32 x 32 matrix, fec_unshift_row).
  localparam int F256_FEC_COVER_BYTES = 244;
  localparam int F256_FEC_CRC_LSB = F256_FEC_COVER_BYTES * 8;
  localparam int FEC_SHIFT_BITS = (F256_COVER_BYTES - F256_FEC_COVER_BYTES) * 8;

  // Bytes of the widest flit a configuration carries through the CRC pipeline: F256, F68 and the
  // Raw beat (one FDI beat). Stages are that wide; the rest of the flit vector is zero.
  function automatic int pipe_bytes(logic [dnb_pkg::FMT_MASK_W-1:0] formats, int fdi_bytes);
    int bytes;
    bytes = 0;
    if ((formats & dnb_pkg::FMT_MASK_F256) != 0) bytes = dnb_pkg::F256_BYTES;
    if ((formats & dnb_pkg::FMT_MASK_F68) != 0 && bytes < dnb_pkg::F68_BYTES) begin
      bytes = dnb_pkg::F68_BYTES;
    end
    if ((formats & dnb_pkg::FMT_MASK_RAW) != 0 && bytes < fdi_bytes) bytes = fdi_bytes;
    return bytes;
  endfunction

  // Number of stage-1 byte groups that cover a message of cover_bytes bytes.
  function automatic int num_groups(int cover_bytes);
    return (cover_bytes + GROUP_BYTES - 1) / GROUP_BYTES;
  endfunction

  // One bit-serial step with a zero message bit: the register shifted left, POLY added on feedback.
  function automatic logic [CRC_MAX_W-1:0] zero_step(logic [CRC_MAX_W-1:0] crc, int width,
                                                     logic [CRC_MAX_W-1:0] poly);
    logic [CRC_MAX_W-1:0] keep;
    logic [CRC_MAX_W-1:0] next;
    keep = '0;
    for (int i = 0; i < width; i++) begin
      keep[i] = 1'b1;
    end
    next = (crc << 1) & keep;
    if (crc[width-1]) begin
      next = next ^ poly;
    end
    return next & keep;
  endfunction

  // Dependency mask of check bit crc_bit: bit j is set when that check bit depends on flit bit j.
  // Message bits run byte 0 first, each byte most significant bit first, so message bit m is flit
  // bit 8*(m/8) + 7 - m%8. A lone one at message bit m, starting from a zero register, leaves POLY
  // in the register after that bit and is then shifted through the remaining zero bits; walking
  // the message from its last bit backwards gives each bit's column with one step per bit.
  function automatic logic [FLIT_W-1:0] data_mask(int width, logic [CRC_MAX_W-1:0] poly,
                                                  int cover_bytes, logic [CRC_BIT_W-1:0] crc_bit);
    logic [FLIT_W-1:0] mask;
    logic [CRC_MAX_W-1:0] column;
    mask   = '0;
    column = poly;
    for (int msg_bit = cover_bytes * 8 - 1; msg_bit >= 0; msg_bit--) begin
      mask[(msg_bit/8)*8+7-(msg_bit%8)] = column[crc_bit];
      column = zero_step(column, width, poly);
    end
    return mask;
  endfunction

  // Contribution of the initial value: the initial register shifted through cover_bytes zero bytes.
  function automatic logic [CRC_MAX_W-1:0] init_term(int width, logic [CRC_MAX_W-1:0] poly,
                                                     logic [CRC_MAX_W-1:0] init, int cover_bytes);
    logic [CRC_MAX_W-1:0] crc;
    crc = init;
    for (int msg_bit = 0; msg_bit < cover_bytes * 8; msg_bit++) begin
      crc = zero_step(crc, width, poly);
    end
    return crc;
  endfunction

  // One zero step taken back (CRC-32C): a step shifts left and adds POLY when the top bit was
  // set; POLY has bit 0 set, so bit 0 of the result tells whether it was.
  function automatic logic [dnb_pkg::CRC32_W-1:0] unstep32(logic [dnb_pkg::CRC32_W-1:0] crc);
    logic [dnb_pkg::CRC32_W-1:0] prev;
    if (crc[0]) begin
      prev = ((crc ^ dnb_pkg::CRC32_POLY) >> 1) | (32'h1 << (dnb_pkg::CRC32_W - 1));
    end else begin
      prev = crc >> 1;
    end
    return prev;
  endfunction

  // Row out_bit of U: bit j is set when bit out_bit of U(crc) depends on crc bit j.
  function automatic logic [dnb_pkg::CRC32_W-1:0] fec_unshift_row(logic [CRC_BIT_W-1:0] out_bit);
    logic [dnb_pkg::CRC32_W-1:0] row;
    logic [dnb_pkg::CRC32_W-1:0] col;
    row = '0;
    for (int j = 0; j < dnb_pkg::CRC32_W; j++) begin
      col = dnb_pkg::CRC32_W'(1'b1) << j;
      for (int n = 0; n < FEC_SHIFT_BITS; n++) col = unstep32(col);
      row[j] = col[out_bit];
    end
    return row;
  endfunction

endpackage
