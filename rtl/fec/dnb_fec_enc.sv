// dnb_fec_enc: FEC encoder of the F256 flit (four interleaved RS(64,62) codewords).
//
// Function: computes the eight parity bytes of in_flit as the chapter "Flit and message formats",
//   section "F256 with FEC", defines them and places them in bytes 248..255 of out_flit; bytes
//   0..247 pass unchanged and in_flit's bytes 248..255 are ignored. Each parity bit is the XOR of
//   the flit bits of a constant mask (dnb_fec_pkg::check_mask). Stage 1 registers partial
//   reductions over the four 64-byte quarters of the flit (at most 128 inputs each: a codeword has
//   16 bytes per quarter); stage 2 combines the four partials and registers the flit.
// Latency: two advancing cycles, in_valid to out_valid; one flit per cycle while advance is high.
// Handshakes: in_valid/out_valid; advance moves both stages at once (tie high for a free-running
//   pipeline; low holds every register, the transmit path's backpressure); flush drops the flits
//   of both stages (wins over advance). Reset clears the valid bits only.
module dnb_fec_enc (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // Pipeline control
    input  logic                           advance,
    input  logic                           flush,
    // Input flit (bytes 248..255 ignored)
    input  logic                           in_valid,
    input  logic [dnb_fec_pkg::FLIT_W-1:0] in_flit,
    // Output flit with its parity
    output logic                           out_valid,
    output logic [dnb_fec_pkg::FLIT_W-1:0] out_flit
);

  import dnb_fec_pkg::*;

  localparam int PARITY_LSB = PARITY_BYTE0 * 8;

  logic [    NUM_QUARTERS-1:0][  CHECK_W-1:0]            partial;
  logic [    NUM_QUARTERS-1:0][  CHECK_W-1:0]            s1_partial;
  logic                                                  s1_valid;
  logic [      PARITY_LSB-1:0]                           s1_data;
  logic [         CHECK_W-1:0]                           parity;
  logic [          NUM_CW-1:0][CW_PARITY-1:0][SYM_W-1:0] parity_sym;
  logic [NUM_CW*CW_PARITY-1:0][    SYM_W-1:0]            parity_bytes;
  logic                                                  out_valid_q;
  logic [          FLIT_W-1:0]                           out_flit_q;

  // Stage 1: masked reductions per quarter.
  for (genvar i = 0; i < CHECK_W; i++) begin : g_bit
    localparam logic [FLIT_W-1:0] MASK = check_mask(1'b0, i);
    for (genvar q = 0; q < NUM_QUARTERS; q++) begin : g_quarter
      assign partial[q][i] = ^(in_flit[q*QUARTER_W+:QUARTER_W] & MASK[q*QUARTER_W+:QUARTER_W]);
    end
  end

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
    if (advance && in_valid) begin
      s1_partial <= partial;
      s1_data    <= in_flit[PARITY_LSB-1:0];
    end
  end

  // Stage 2: combine the quarters. Check bit 16k+8+t is bit t of codeword k's symbol 62, bit
  // 16k+t of its symbol 63 (dnb_fec_pkg::parity_column).
  always_comb begin
    parity = '0;
    for (int q = 0; q < NUM_QUARTERS; q++) parity = parity ^ s1_partial[q];
  end

  for (genvar k = 0; k < NUM_CW; k++) begin : g_cw
    // Parity symbol 62 and 63 of codeword k and the bytes that hold them.
    localparam int B62 = byte_of_sym(k, CW_SYMS - 2);
    localparam int B63 = byte_of_sym(k, CW_SYMS - 1);
    if (B62 < PARITY_BYTE0 || B63 < PARITY_BYTE0) begin : g_bad_map
      $error("dnb_fec_enc: parity of codeword %0d outside bytes 248..255", k);
    end
    assign parity_sym[k][0] = parity[k*CW_CHECK_W+SYM_W+:SYM_W];
    assign parity_sym[k][1] = parity[k*CW_CHECK_W+:SYM_W];
    assign parity_bytes[B62-PARITY_BYTE0] = parity_sym[k][0];
    assign parity_bytes[B63-PARITY_BYTE0] = parity_sym[k][1];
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
      out_flit_q <= {parity_bytes, s1_data};
    end
  end

  assign out_valid = out_valid_q;
  assign out_flit  = out_flit_q;

endmodule
