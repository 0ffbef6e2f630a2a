// dnb_crc_stage1: first stage of the flit CRC pipeline, shared by the generator and the checker.
//
// Function: registers the partial XOR reductions of the CRC over 16-byte groups of in_flit
//   (dnb_crc_xor_groups; F256: CRC-32C over bytes 0..251, F68: CRC-16 over bytes 0..65) together
//   with the flit, its format and a user tag, and combines the registered partials with the
//   initial-value term into crc32 and crc16 (combinational from the stage registers; the caller
//   registers its stage-2 result). Only the partials of the flit's own format load. Only the low
//   pipe_bytes() bytes of the flit are carried. CHECK_FORMATS selects the formats whose CRC is
//   computed (default: every format of CFG); the other formats only pass through. in_fec selects
//   the F256 layout with FEC (bytes 244..251 read as zero, CRC over bytes 0..243 through the
//   constant matrix of dnb_crc_pkg::fec_unshift_row, which adds one XOR level of up to 32 inputs
//   behind the stage registers); s1_fec carries it.
// Latency: one advancing cycle to the stage registers; crc32 and crc16 follow them.
// Handshakes: advance moves the stage; with advance low every register holds; flush empties it.
module dnb_crc_stage1 #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int TAG_W = 1,
    parameter logic [dnb_pkg::FMT_MASK_W-1:0] CHECK_FORMATS = CFG.formats,
    localparam int PIPE_W = dnb_crc_pkg::pipe_bytes(CFG.formats, CFG.fdi_bytes) * 8
) (
    // Clock and reset
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Pipeline control: flush empties the stage (wins over advance)
    input  logic                                         flush,
    input  logic                                         advance,
    // Input flit. Bits above the widest flit of the configuration are zero by the format rules.
    input  logic                                         in_valid,
    input  dnb_pkg::flit_fmt_e                           in_fmt,
    input  logic                                         in_fec,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [dnb_crc_pkg::FLIT_W-1:0] in_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [              TAG_W-1:0] in_tag,
    // Stage registers
    output logic                                         s1_valid,
    output dnb_pkg::flit_fmt_e                           s1_fmt,
    output logic                                         s1_fec,
    output logic               [             PIPE_W-1:0] s1_flit,
    output logic               [              TAG_W-1:0] s1_tag,
    // Combined check values of the flit in the stage (valid for its own format)
    output logic               [   dnb_pkg::CRC32_W-1:0] crc32,
    output logic               [   dnb_pkg::CRC16_W-1:0] crc16
);

  import dnb_pkg::*;
  import dnb_crc_pkg::*;

  localparam bit HAS_F256 = (CFG.formats & CHECK_FORMATS & FMT_MASK_F256) != 0;
  localparam bit HAS_F68 = (CFG.formats & CHECK_FORMATS & FMT_MASK_F68) != 0;
  localparam int F256_GROUPS = num_groups(F256_COVER_BYTES);
  localparam int F68_GROUPS = num_groups(F68_COVER_BYTES);
  localparam logic [CRC_MAX_W-1:0] F256_INIT_TERM = init_term(
      CRC32_W, CRC32_POLY, CRC32_INIT, F256_COVER_BYTES
  );
  localparam logic [CRC_MAX_W-1:0] F68_INIT_TERM = init_term(
      CRC16_W, CRC_MAX_W'(CRC16_POLY), CRC_MAX_W'(CRC16_INIT), F68_COVER_BYTES
  );

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_crc_stage1: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end
  if (TAG_W < 1) begin : g_bad_tag
    $error("dnb_crc_stage1: TAG_W must be at least 1");
  end
  if (PIPE_W > FLIT_W) begin : g_bad_width
    $error("dnb_crc_stage1: flit wider than the flit vector");
  end

  logic load;

  assign load = advance && in_valid;

  // Control: the valid bit is reset; the rest is datapath, loaded with the flit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (flush) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      s1_fmt  <= in_fmt;
      s1_fec  <= in_fec;
      s1_tag  <= in_tag;
      s1_flit <= in_flit[PIPE_W-1:0];
    end
  end

  if (HAS_F256) begin : g_f256
    localparam int ZERO_LSB = F256_FEC_CRC_LSB;
    localparam int ZERO_W = F256_CRC_LSB - F256_FEC_CRC_LSB;
    logic [F256_GROUPS*GROUP_W-1:0]              covered;
    logic [        F256_GROUPS-1:0][CRC32_W-1:0] part_d;
    logic [        F256_GROUPS-1:0][CRC32_W-1:0] part_q;
    logic [            CRC32_W-1:0]              crc_full;

    // FEC layout: the check bytes and the first parity bytes are not covered.
    always_comb begin
      covered = in_flit[F256_GROUPS*GROUP_W-1:0];
      if (in_fec) begin
        covered[ZERO_LSB+:ZERO_W] = '0;
      end
    end

    dnb_crc_xor_groups #(
        .WIDTH      (CRC32_W),
        .POLY       (CRC32_POLY),
        .COVER_BYTES(F256_COVER_BYTES)
    ) u_groups (
        .flit   (covered),
        .partial(part_d)
    );

    always_ff @(posedge clk) begin
      if (load && in_fmt == FMT_F256) begin
        part_q <= part_d;
      end
    end

    always_comb begin
      crc_full = F256_INIT_TERM[CRC32_W-1:0];
      for (int g = 0; g < F256_GROUPS; g++) begin
        crc_full = crc_full ^ part_q[g];
      end
    end

    // CRC over bytes 0..243 (FEC layout): the constant matrix U applied to crc_full.
    for (genvar i = 0; i < CRC32_W; i++) begin : g_unshift
      localparam logic [CRC32_W-1:0] ROW = fec_unshift_row(CRC_BIT_W'(i));
      assign crc32[i] = s1_fec ? ^(crc_full & ROW) : crc_full[i];
    end
  end else begin : g_no_f256
    assign crc32 = '0;
  end

  if (HAS_F68) begin : g_f68
    logic [F68_GROUPS-1:0][CRC16_W-1:0] part_d;
    logic [F68_GROUPS-1:0][CRC16_W-1:0] part_q;

    dnb_crc_xor_groups #(
        .WIDTH      (CRC16_W),
        .POLY       (CRC_MAX_W'(CRC16_POLY)),
        .COVER_BYTES(F68_COVER_BYTES)
    ) u_groups (
        .flit   (in_flit[F68_GROUPS*GROUP_W-1:0]),
        .partial(part_d)
    );

    always_ff @(posedge clk) begin
      if (load && in_fmt == FMT_F68) begin
        part_q <= part_d;
      end
    end

    always_comb begin
      crc16 = F68_INIT_TERM[CRC16_W-1:0];
      for (int g = 0; g < F68_GROUPS; g++) begin
        crc16 = crc16 ^ part_q[g];
      end
    end
  end else begin : g_no_f68
    assign crc16 = '0;
  end

endmodule
