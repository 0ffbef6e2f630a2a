// dnb_crc_chk: flit CRC checker (CRC-32C for F256, CRC-16 for F68).
//
// Function: recomputes the CRC over the covered bytes of a received flit (F256: bytes 0..251,
//   F68: bytes 0..65) and compares it with the check bytes the flit carries (F256: crc[31:24] in
//   byte 252 .. crc[7:0] in byte 255; F68: crc[15:8] in byte 66, crc[7:0] in byte 67). out_ok is
//   1 when they match, for Raw flits, which have no CRC, and for flits of a format outside
//   CHECK_FORMATS (default: every format of CFG), whose CRC was checked upstream and whose result
//   travels in the tag. in_fec selects the F256 layout with FEC (CRC over bytes 0..243 against
//   bytes 244..247, section "F256 with FEC"). The flit, its format and a user tag
//   pass alongside; only the low dnb_crc_pkg::pipe_bytes() bytes of the flit are carried, the rest
//   of out_flit is zero. Stage 1 registers partial XOR reductions over 16-byte groups
//   (dnb_crc_stage1), stage 2 combines them, compares and registers the outcome.
// Latency: two cycles (in_valid to out_valid).
// Handshakes: none; one flit per cycle, no backpressure.
module dnb_crc_chk #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int TAG_W = 1,
    parameter logic [dnb_pkg::FMT_MASK_W-1:0] CHECK_FORMATS = CFG.formats
) (
    // Clock and reset
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Received flit
    input  logic                                         in_valid,
    input  dnb_pkg::flit_fmt_e                           in_fmt,
    input  logic                                         in_fec,
    input  logic               [dnb_crc_pkg::FLIT_W-1:0] in_flit,
    input  logic               [              TAG_W-1:0] in_tag,
    // Result: flit, format and tag with the check outcome
    output logic                                         out_valid,
    output dnb_pkg::flit_fmt_e                           out_fmt,
    output logic                                         out_ok,
    output logic               [dnb_crc_pkg::FLIT_W-1:0] out_flit,
    output logic               [              TAG_W-1:0] out_tag
);

  import dnb_pkg::*;
  import dnb_crc_pkg::*;

  localparam bit HAS_F256 = (CFG.formats & CHECK_FORMATS & FMT_MASK_F256) != 0;
  localparam bit HAS_F68 = (CFG.formats & CHECK_FORMATS & FMT_MASK_F68) != 0;
  localparam int PIPE_W = pipe_bytes(CFG.formats, CFG.fdi_bytes) * 8;

  logic                    s1_valid;
  flit_fmt_e               s1_fmt;
  logic                    s1_fec;
  logic      [ PIPE_W-1:0] s1_flit;
  logic      [  TAG_W-1:0] s1_tag;
  logic      [CRC32_W-1:0] crc32;
  logic      [CRC16_W-1:0] crc16;
  logic      [CRC32_W-1:0] rx_crc32;
  logic      [CRC16_W-1:0] rx_crc16;
  logic                    ok_d;
  logic                    out_valid_q;
  flit_fmt_e               out_fmt_q;
  logic      [  TAG_W-1:0] out_tag_q;
  logic      [ PIPE_W-1:0] out_flit_q;
  logic                    out_ok_q;

  dnb_crc_stage1 #(
      .CFG          (CFG),
      .TAG_W        (TAG_W),
      .CHECK_FORMATS(CHECK_FORMATS)
  ) u_stage1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (1'b0),
      .advance (1'b1),
      .in_valid(in_valid),
      .in_fmt  (in_fmt),
      .in_fec  (in_fec),
      .in_flit (in_flit),
      .in_tag  (in_tag),
      .s1_valid(s1_valid),
      .s1_fmt  (s1_fmt),
      .s1_fec  (s1_fec),
      .s1_flit (s1_flit),
      .s1_tag  (s1_tag),
      .crc32   (crc32),
      .crc16   (crc16)
  );

  // Without F256 the FEC layout bit is not read.
  (* maybe_unused *) logic unused_fec;
  assign unused_fec = s1_fec;

  // Check bytes carried by the flit, most significant byte first (FEC layout: bytes 244..247).
  for (genvar k = 0; k < F256_CRC_BYTES; k++) begin : g_rx_crc32
    if (HAS_F256) begin : g_byte
      assign rx_crc32[CRC32_W-1-8*k-:8] = s1_fec ? s1_flit[F256_FEC_CRC_LSB+8*k+:8] :
          s1_flit[F256_CRC_LSB+8*k+:8];
    end else begin : g_none
      assign rx_crc32[CRC32_W-1-8*k-:8] = '0;
    end
  end
  for (genvar k = 0; k < F68_CRC_BYTES; k++) begin : g_rx_crc16
    if (HAS_F68) begin : g_byte
      assign rx_crc16[CRC16_W-1-8*k-:8] = s1_flit[F68_CRC_LSB+8*k+:8];
    end else begin : g_none
      assign rx_crc16[CRC16_W-1-8*k-:8] = '0;
    end
  end

  // Stage 2: compare the recomputed value with the received one of the flit's format.
  always_comb begin
    case (s1_fmt)
      FMT_F256: ok_d = !HAS_F256 || (crc32 == rx_crc32);
      FMT_F68: ok_d = !HAS_F68 || (crc16 == rx_crc16);
      FMT_RAW, FMT_NONE: ok_d = 1'b1;
      default: ok_d = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      out_fmt_q  <= s1_fmt;
      out_tag_q  <= s1_tag;
      out_flit_q <= s1_flit;
      out_ok_q   <= ok_d;
    end
  end

  assign out_valid = out_valid_q;
  assign out_fmt   = out_fmt_q;
  assign out_tag   = out_tag_q;
  assign out_ok    = out_ok_q;
  assign out_flit[PIPE_W-1:0] = out_flit_q;
  if (PIPE_W < FLIT_W) begin : g_flit_pad
    assign out_flit[FLIT_W-1:PIPE_W] = '0;
  end

endmodule
