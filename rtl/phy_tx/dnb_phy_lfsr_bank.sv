// dnb_phy_lfsr_bank: a bank of 23-bit lane LFSRs (x^23 + x^18 + 1), one per lane; the transmit
//   unit's bank (scramblers of the data lanes and the PRBS pattern of every physical lane) and
//   the receive unit's descramblers are instances of it.
//
// Function: lane l of module m holds a state S and presents word = scr_word(S), the 16 sequence
//   bits of its next lane word. Its seed is dnb_phy_pkg::scr_seed(lane_lfsr_index(m, l,
//   DATA_LANES)): 64*m + l for the data lanes (l < DATA_LANES), 256 + 72*m + l for spare lanes.
//   With 16 < 18 the word and the step are plain XORs of state slices: the sequence bits
//   u = S[17:2] ^ S[22:7] (word bit j = u[15-j]) and the next state {S[6:0], u}, one XOR2 per word
//   bit shared by the word and the step, so the bank is one shallow stage.
// Latency: word is combinational from the state; the state moves on the clock edge.
// Control: hold_seed (level) keeps every state at its seed; otherwise with advance the state
//   steps by one word, or reloads its seed when reload is also high. Reset loads the seeds.
module dnb_phy_lfsr_bank #(
    parameter int NUM_MOD = 1,
    parameter int LANES = 16,
    parameter int DATA_LANES = 16
) (
    // Clock and reset
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    // Control
    input  logic                                                       hold_seed,
    input  logic                                                       advance,
    input  logic                                                       reload,
    // Next word of every lane, [module][lane]
    output logic [NUM_MOD-1:0][LANES-1:0][dnb_phy_pkg::PHY_WORD_W-1:0] word
);

  import dnb_phy_pkg::*;

  localparam int NL = NUM_MOD * LANES;
  // State slices of the sequence bits: u[t] = S[t + TAP_LO - W] ^ S[t + TAP_HI - W]
  localparam int W = PHY_WORD_W;
  localparam int LO_LSB = SCR_TAP_LO - W;  // 2
  localparam int HI_LSB = SCR_TAP_HI - W;  // 7
  localparam int KEEP_W = SCR_W - W;  // 7 state bits move up by a word

  if (NUM_MOD < 1 || NUM_MOD > PHY_MAX_MODULES || LANES < 1 || LANES > PHY_MAX_PHYS_LANES ||
      DATA_LANES < 1 || DATA_LANES > PHY_MAX_LANES) begin : g_bad_size
    $error("dnb_phy_lfsr_bank: NUM_MOD, LANES or DATA_LANES out of range");
  end
  if (SCR_TAP_LO <= W || SCR_TAP_HI != SCR_W) begin : g_bad_taps
    $error("dnb_phy_lfsr_bank: the word must be shorter than the low tap");
  end

  typedef logic [SCR_W-1:0] seed_table_t[NL];

  // Seed of every lane, lane l of module m at index m * LANES + l.
  function automatic seed_table_t seed_table();
    seed_table_t t;
    for (int m = 0; m < NUM_MOD; m++) begin
      for (int l = 0; l < LANES; l++) begin
        t[m*LANES+l] = scr_seed(lane_lfsr_index(unsigned'(m), unsigned'(l), DATA_LANES));
      end
    end
    return t;
  endfunction

  localparam seed_table_t SEEDS = seed_table();

  // One procedural loop over the lanes (each lane on its own array element).
  logic [SCR_W-1:0] state_q[NL];
  logic [    W-1:0] seq    [NL];

  always_comb begin
    for (int n = 0; n < NL; n++) begin
      seq[n] = state_q[n][LO_LSB+:W] ^ state_q[n][HI_LSB+:W];
    end
  end

  // Word bit j is sequence bit W - 1 - j (the first bit in time is the oldest sequence bit).
  function automatic logic [W-1:0] bit_reverse(logic [W-1:0] v);
    logic [W-1:0] r;
    for (int j = 0; j < W; j++) begin
      r[j] = v[W-1-j];
    end
    return r;
  endfunction

  // word as one vector: lane l of module m at bits [(m * LANES + l) * W +: W].
  logic [NL*W-1:0] word_flat;

  always_comb begin
    for (int n = 0; n < NL; n++) begin
      word_flat[n*W+:W] = bit_reverse(seq[n]);
    end
  end

  assign word = word_flat;

  always_ff @(posedge clk) begin
    for (int n = 0; n < NL; n++) begin
      if (!rst_n || hold_seed) begin
        state_q[n] <= SEEDS[n];
      end else if (advance) begin
        state_q[n] <= reload ? SEEDS[n] : {state_q[n][KEEP_W-1:0], seq[n]};
      end
    end
  end

endmodule
