// dnb_retry_pkg: constants and width functions of the retry engine.
// Field positions of the flit payload (chapter "Flit and message formats") and the widths of the
// retry buffer entry and of the transmit candidate record, derived from the configuration's
// formats and FDI width. The header layouts themselves are dnb_pkg::f256_hdr_t and f68_hdr_t.
package dnb_retry_pkg;

  // Flit vectors are this wide in every configuration (a whole F256 flit).
  localparam int FLIT_W = dnb_pkg::F256_BYTES * 8;

  // Payload of each sequenced format and its position in the flit (after the header).
  localparam int F256_PAYLOAD_W = dnb_pkg::F256_PAYLOAD_UNITS * dnb_pkg::UNIT_W;
  localparam int F68_PAYLOAD_W = dnb_pkg::F68_PAYLOAD_UNITS * dnb_pkg::UNIT_W;
  localparam int F256_HDR_W = dnb_pkg::F256_HDR_BYTES * 8;
  localparam int F68_HDR_W = dnb_pkg::F68_HDR_BYTES * 8;
  localparam int F256_PAYLOAD_LSB = F256_HDR_W;
  localparam int F68_PAYLOAD_LSB = F68_HDR_W;
  // Check bytes: F256 crc[31:24] in byte 252 .. crc[7:0] in byte 255; F68 crc[15:8] in byte 66.
  localparam int F256_CRC_LSB = F256_HDR_W + F256_PAYLOAD_W;
  localparam int F68_CRC_LSB = F68_HDR_W + F68_PAYLOAD_W;
  // F256 with FEC: 30 payload units, crc[31:24] in byte 244 .. crc[7:0] in byte 247.
  localparam int F256_FEC_PAYLOAD_W = dnb_pkg::F256_FEC_PAYLOAD_UNITS * dnb_pkg::UNIT_W;
  localparam int F256_FEC_CRC_LSB = F256_HDR_W + F256_FEC_PAYLOAD_W;

  // A number s with (s - expected) mod 256 below this is ahead of the expected one (a gap);
  // from it on it is behind (a duplicate). Half the sequence space; windows are at most 128.
  localparam int SEQ_HALF = 1 << (dnb_pkg::SEQ_W - 1);

  // Header fields kept in a retry buffer entry beside the payload: sequence, stack and protocol ID.
  localparam int ENTRY_HDR_W = dnb_pkg::SEQ_W + 1 + 2;

  // Payload bits stored per retry buffer entry: the widest sequenced payload of the configuration.
  // A configuration without F256 and F68 never writes the buffer; it keeps one unit of width.
  function automatic int stored_payload_w(logic [dnb_pkg::FMT_MASK_W-1:0] formats);
    if ((formats & dnb_pkg::FMT_MASK_F256) != 0) return F256_PAYLOAD_W;
    if ((formats & dnb_pkg::FMT_MASK_F68) != 0) return F68_PAYLOAD_W;
    return dnb_pkg::UNIT_W;
  endfunction

  // Payload bits of a transmit candidate: a stored payload or a whole Raw FDI beat.
  function automatic int cand_payload_w(logic [dnb_pkg::FMT_MASK_W-1:0] formats, int fdi_bytes);
    int width;
    width = stored_payload_w(formats);
    if ((formats & dnb_pkg::FMT_MASK_RAW) != 0 && fdi_bytes * 8 > width) width = fdi_bytes * 8;
    return width;
  endfunction

endpackage
