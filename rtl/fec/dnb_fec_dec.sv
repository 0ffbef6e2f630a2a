// dnb_fec_dec: FEC decoder of the F256 flit (four interleaved RS(64,62) codewords).
//
// Function: corrects one symbol error per codeword as the chapter "Flit and message formats",
//   section "F256 with FEC", defines it; the parity bytes pass as received. Stages (chapter "FEC
//   unit"): D1 syndrome partials over the four flit quarters (constant masks, at most 128
//   inputs); D2 syndromes S0 and S1 per codeword; D3 their logarithms (constant table); D4 error
//   position p = log S1 - log S0 mod 255 and the decision; D5 the correction (a byte is corrected
//   when its symbol index equals its codeword's error index).
// Outputs per flit: out_corrected (codeword k had one symbol corrected), out_uncorr_cw (codeword
//   k has an error the code cannot correct; its bytes pass unchanged), out_uncorrectable (any
//   codeword uncorrectable: the adapter treats the flit as a CRC error) and out_corr_count (the
//   number of symbols corrected in the flit, 0..4).
// Latency: five cycles, in_valid to out_valid; one flit per cycle.
// Handshakes: in_valid/out_valid, no backpressure (like the FDI receive side). Reset clears the
//   valid bits only.
module dnb_fec_dec (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // Received flit
    input  logic                           in_valid,
    input  logic [dnb_fec_pkg::FLIT_W-1:0] in_flit,
    // Corrected flit and its status
    output logic                           out_valid,
    output logic [dnb_fec_pkg::FLIT_W-1:0] out_flit,
    output logic [dnb_fec_pkg::NUM_CW-1:0] out_corrected,
    output logic [dnb_fec_pkg::NUM_CW-1:0] out_uncorr_cw,
    output logic                           out_uncorrectable,
    output logic [dnb_fec_pkg::CW_IDX_W:0] out_corr_count
);

  import dnb_fec_pkg::*;

  localparam gf_table_t LOG = gf_log_table();
  // Position field of stage D4: 0..254 needs 8 bits, the difference of two logs 9.
  localparam int LOG_W = SYM_W;

  // D1
  logic [NUM_QUARTERS-1:0][  CHECK_W-1:0] partial;
  logic [NUM_QUARTERS-1:0][  CHECK_W-1:0] d1_partial;
  logic                                   d1_valid;
  logic [      FLIT_W-1:0]                d1_flit;
  // D2
  logic [     CHECK_W-1:0]                syn;
  logic                                   d2_valid;
  logic [     CHECK_W-1:0]                d2_syn;
  logic [      FLIT_W-1:0]                d2_flit;
  // D3
  logic                                   d3_valid;
  logic [      NUM_CW-1:0][    LOG_W-1:0] d3_log0;
  logic [      NUM_CW-1:0][    LOG_W-1:0] d3_log1;
  logic [      NUM_CW-1:0]                d3_nz0;
  logic [      NUM_CW-1:0]                d3_nz1;
  logic [      NUM_CW-1:0][    SYM_W-1:0] d3_err;
  logic [      FLIT_W-1:0]                d3_flit;
  // D4
  logic [      NUM_CW-1:0][SYM_IDX_W-1:0] sym_idx;
  logic [      NUM_CW-1:0]                fix;
  logic [      NUM_CW-1:0]                bad;
  logic                                   d4_valid;
  logic [      NUM_CW-1:0][SYM_IDX_W-1:0] d4_idx;
  logic [      NUM_CW-1:0]                d4_fix;
  logic [      NUM_CW-1:0]                d4_bad;
  logic [      NUM_CW-1:0][    SYM_W-1:0] d4_err;
  logic [      FLIT_W-1:0]                d4_flit;
  // D5
  logic [      FLIT_W-1:0]                fixed_flit;
  logic [      CW_IDX_W:0]                count;
  logic                                   out_valid_q;
  logic [      FLIT_W-1:0]                out_flit_q;
  logic [      NUM_CW-1:0]                out_corrected_q;
  logic [      NUM_CW-1:0]                out_uncorr_cw_q;
  logic                                   out_uncorrectable_q;
  logic [      CW_IDX_W:0]                out_corr_count_q;

  // Valid bits of the five stages.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid    <= 1'b0;
      d2_valid    <= 1'b0;
      d3_valid    <= 1'b0;
      d4_valid    <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      d1_valid    <= in_valid;
      d2_valid    <= d1_valid;
      d3_valid    <= d2_valid;
      d4_valid    <= d3_valid;
      out_valid_q <= d4_valid;
    end
  end

  // D1: syndrome partials per quarter. Check bit 16k+t is bit t of codeword k's S0, 16k+8+t
  // bit t of its S1 (dnb_fec_pkg::syndrome_column).
  for (genvar i = 0; i < CHECK_W; i++) begin : g_bit
    localparam logic [FLIT_W-1:0] MASK = check_mask(1'b1, i);
    for (genvar q = 0; q < NUM_QUARTERS; q++) begin : g_quarter
      assign partial[q][i] = ^(in_flit[q*QUARTER_W+:QUARTER_W] & MASK[q*QUARTER_W+:QUARTER_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      d1_partial <= partial;
      d1_flit    <= in_flit;
    end
  end

  // D2: syndromes.
  always_comb begin
    syn = '0;
    for (int q = 0; q < NUM_QUARTERS; q++) syn = syn ^ d1_partial[q];
  end

  always_ff @(posedge clk) begin
    if (d1_valid) begin
      d2_syn  <= syn;
      d2_flit <= d1_flit;
    end
  end

  // D3: logarithms of the syndromes (a 256-entry constant table each) and their zero flags.
  always_ff @(posedge clk) begin
    if (d2_valid) begin
      for (int k = 0; k < NUM_CW; k++) begin
        d3_log0[k] <= LOG[d2_syn[k*CW_CHECK_W+:SYM_W]];
        d3_log1[k] <= LOG[d2_syn[k*CW_CHECK_W+SYM_W+:SYM_W]];
        d3_nz0[k]  <= d2_syn[k*CW_CHECK_W+:SYM_W] != '0;
        d3_nz1[k]  <= d2_syn[k*CW_CHECK_W+SYM_W+:SYM_W] != '0;
        d3_err[k]  <= d2_syn[k*CW_CHECK_W+:SYM_W];
      end
      d3_flit <= d2_flit;
    end
  end

  // D4: error position p = log S1 - log S0 mod 255 (p is the power of x, symbol index 63 - p).
  // A single error needs both syndromes nonzero and p inside the shortened code (p < 64).
  for (genvar k = 0; k < NUM_CW; k++) begin : g_locate
    logic [LOG_W:0] diff;
    logic [LOG_W:0] pos;
    assign diff = {1'b0, d3_log1[k]} - {1'b0, d3_log0[k]};
    // diff wraps below zero: adding 255 there is subtracting 1 in LOG_W + 1 bits.
    assign pos = diff[LOG_W] ? diff + (LOG_W + 1)'(unsigned'(GF_ORDER)) : diff;
    assign fix[k] = d3_nz0[k] && d3_nz1[k] && pos < (LOG_W + 1)'(unsigned'(CW_SYMS));
    assign bad[k] = (d3_nz0[k] || d3_nz1[k]) && !fix[k];
    assign sym_idx[k] = SYM_IDX_W'(unsigned'(CW_SYMS - 1)) - pos[SYM_IDX_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (d3_valid) begin
      d4_idx  <= sym_idx;
      d4_fix  <= fix;
      d4_bad  <= bad;
      d4_err  <= d3_err;
      d4_flit <= d3_flit;
    end
  end

  // D5: correction. Byte b of codeword k is symbol n; it takes the error value when k's error
  // index is n (a 6-bit compare per byte).
  for (genvar b = 0; b < FLIT_BYTES; b++) begin : g_byte
    localparam int K = cw_of_byte(b);
    localparam int N = sym_of_byte(b);
    logic hit;
    assign hit = d4_fix[K] && d4_idx[K] == SYM_IDX_W'(unsigned'(N));
    assign fixed_flit[8*b+:SYM_W] = d4_flit[8*b+:SYM_W] ^ (hit ? d4_err[K] : '0);
  end

  always_comb begin
    count = '0;
    for (int k = 0; k < NUM_CW; k++) count = count + (CW_IDX_W + 1)'(d4_fix[k]);
  end

  always_ff @(posedge clk) begin
    if (d4_valid) begin
      out_flit_q          <= fixed_flit;
      out_corrected_q     <= d4_fix;
      out_uncorr_cw_q     <= d4_bad;
      out_uncorrectable_q <= d4_bad != '0;
      out_corr_count_q    <= count;
    end
  end

  assign out_valid         = out_valid_q;
  assign out_flit          = out_flit_q;
  assign out_corrected     = out_corrected_q;
  assign out_uncorr_cw     = out_uncorr_cw_q;
  assign out_uncorrectable = out_uncorrectable_q;
  assign out_corr_count    = out_corr_count_q;

endmodule
