// dnb_crc_gen: flit CRC generator (CRC-32C for F256, CRC-16 for F68).
//
// Function: computes the CRC over the covered bytes of in_flit (F256: bytes 0..251, F68: bytes
//   0..65) as the chapter "Flit and message formats" defines it, for the transmitter, which places
//   out_crc into the check bytes (F256: crc[31:24] in byte 252 .. crc[7:0] in byte 255; F68:
//   crc[15:8] in byte 66, crc[7:0] in byte 67). in_fec selects the F256 layout with FEC: CRC over
//   bytes 0..243 for bytes 244..247 (section "F256 with FEC"); out_fec carries it. Raw flits pass
//   with out_crc 0. The flit, its
//   format and a user tag pass alongside; only the low dnb_crc_pkg::pipe_bytes() bytes of the flit
//   are carried, the rest of out_flit is zero. Stage 1 registers partial XOR reductions over
//   16-byte groups (dnb_crc_stage1), stage 2 combines them and registers the result.
// Latency: two advancing cycles (in_valid with advance high to out_valid).
// Handshakes: advance moves every stage at once (tie high for a free-running pipeline); with
//   advance low all outputs hold. flush drops the flits in both stages (link changes). One flit
//   per cycle while advance is high.
module dnb_crc_gen #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int TAG_W = 1
) (
    // Clock and reset
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Pipeline control: flush empties both stages (wins over advance)
    input  logic                                            flush,
    input  logic                                            advance,
    // Input flit (check bytes ignored)
    input  logic                                            in_valid,
    input  dnb_pkg::flit_fmt_e                              in_fmt,
    input  logic                                            in_fec,
    input  logic               [   dnb_crc_pkg::FLIT_W-1:0] in_flit,
    input  logic               [                 TAG_W-1:0] in_tag,
    // Output: flit, format and tag with the CRC (F68: low 16 bits)
    output logic                                            out_valid,
    output dnb_pkg::flit_fmt_e                              out_fmt,
    output logic                                            out_fec,
    output logic               [dnb_crc_pkg::CRC_MAX_W-1:0] out_crc,
    output logic               [   dnb_crc_pkg::FLIT_W-1:0] out_flit,
    output logic               [                 TAG_W-1:0] out_tag
);

  import dnb_pkg::*;
  import dnb_crc_pkg::*;

  localparam int PIPE_W = pipe_bytes(CFG.formats, CFG.fdi_bytes) * 8;

  logic                      s1_valid;
  flit_fmt_e                 s1_fmt;
  logic                      s1_fec;
  logic      [   PIPE_W-1:0] s1_flit;
  logic      [    TAG_W-1:0] s1_tag;
  logic      [  CRC32_W-1:0] crc32;
  logic      [  CRC16_W-1:0] crc16;
  logic      [CRC_MAX_W-1:0] crc_d;
  logic                      out_valid_q;
  flit_fmt_e                 out_fmt_q;
  logic                      out_fec_q;
  logic      [    TAG_W-1:0] out_tag_q;
  logic      [   PIPE_W-1:0] out_flit_q;
  logic      [CRC_MAX_W-1:0] out_crc_q;

  dnb_crc_stage1 #(
      .CFG  (CFG),
      .TAG_W(TAG_W)
  ) u_stage1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .advance (advance),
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

  // Stage 2: select the check value of the flit's format.
  always_comb begin
    case (s1_fmt)
      FMT_F256: crc_d = crc32;
      FMT_F68: crc_d = CRC_MAX_W'(crc16);
      FMT_RAW, FMT_NONE: crc_d = '0;
      default: crc_d = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      out_fmt_q  <= s1_fmt;
      out_fec_q  <= s1_fec;
      out_tag_q  <= s1_tag;
      out_flit_q <= s1_flit;
      out_crc_q  <= crc_d;
    end
  end

  assign out_valid = out_valid_q;
  assign out_fmt = out_fmt_q;
  assign out_fec = out_fec_q;
  assign out_tag = out_tag_q;
  assign out_crc = out_crc_q;
  assign out_flit[PIPE_W-1:0] = out_flit_q;
  if (PIPE_W < FLIT_W) begin : g_flit_pad
    assign out_flit[FLIT_W-1:PIPE_W] = '0;
  end

endmodule
