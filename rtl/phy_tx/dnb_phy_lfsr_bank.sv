// dnb_phy_lfsr_bank: a bank of 23-bit lane LFSRs (x^23 + x^18 + 1), one per lane; the transmit
//   unit's bank (scramblers of the data lanes and the PRBS pattern of every physical lane) and
//   the receive unit's descramblers are instances of it.
//
// Function: lane l of module m holds a state S and presents word = scr_word(S), the 16 sequence
//   bits of its next lane word. Its seed is dnb_phy_pkg::scr_seed(lane_lfsr_index(m, l,
//   DATA_LANES)): 64*m + l for the data lanes (l < DATA_LANES), 256 + 72*m + l for spare lanes.
//   The word and the advance by 16 bits are masked XOR reductions with constant masks computed
//   at elaboration (dnb_phy_pkg::lfsr_word_mask, lfsr_next_mask): one XOR2 per word bit and at
//   most an XOR2 per state bit, so the bank is one shallow stage.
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

  if (NUM_MOD < 1 || NUM_MOD > PHY_MAX_MODULES || LANES < 1 || LANES > PHY_MAX_PHYS_LANES ||
      DATA_LANES < 1 || DATA_LANES > PHY_MAX_LANES) begin : g_bad_size
    $error("dnb_phy_lfsr_bank: NUM_MOD, LANES or DATA_LANES out of range");
  end

  for (genvar m = 0; m < NUM_MOD; m++) begin : g_mod
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam logic [SCR_W-1:0] SEED = scr_seed(lane_lfsr_index(m, l, DATA_LANES));
      logic [SCR_W-1:0] state_q;
      logic [SCR_W-1:0] state_next;

      for (genvar j = 0; j < PHY_WORD_W; j++) begin : g_word
        localparam logic [SCR_W-1:0] WORD_MASK = lfsr_word_mask(j);
        assign word[m][l][j] = ^(state_q & WORD_MASK);
      end
      for (genvar k = 0; k < SCR_W; k++) begin : g_next
        localparam logic [SCR_W-1:0] NEXT_MASK = lfsr_next_mask(k);
        assign state_next[k] = ^(state_q & NEXT_MASK);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          state_q <= SEED;
        end else if (hold_seed) begin
          state_q <= SEED;
        end else if (advance) begin
          state_q <= reload ? SEED : state_next;
        end
      end
    end
  end

endmodule
