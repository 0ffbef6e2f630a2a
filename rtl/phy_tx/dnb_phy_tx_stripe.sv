// dnb_phy_tx_stripe: striping and scrambling of the logical PHY transmitter (first half of the
//   transmit stage).
//
// Function: takes the slice of the strobe (slice 0 straight from lp_data, slices 1..G-1 from the
//   holding register, which is loaded with the RDI word shifted down by Bs bytes at every gearbox
//   strobe), stripes its bytes onto the logical lanes and XORs the scrambler word. Byte j of
//   logical lane i of the active module of rank r is slice byte i + L*r + L*M*j: one AND-OR mux per
//   lane byte over the pairs (striping combination, rank) that can place a byte on the lane (module
//   p holds ranks p - (NM - M) .. min(p, M - 1)), selected by combo and place. A strobe without
//   accepted data (idle, or a zero word inside a block) sends the scrambler word alone (scrambled
//   zeros). Words of lanes a combination does not use are don't-care: the lane map sends no logical
//   lane there. In a PAT_PRBS strobe (prbs_strobe) every lane's word is its LFSR word, whatever
//   scr_en: the PRBS pattern of physical lane a is the sequence of LFSR (m, a) of the lane bank, so
//   the spare lanes (a >= N) have words too. The scrambler word comes from the LFSR state register
//   through one XOR level, long before the striped data, so the scrambling adds one XOR to the data
//   path.
// Latency: combinational (the lane map registers the result); the holding register is loaded at
//   gearbox strobes.
// Handshakes: none (the controller decides slice, data_valid and hold_en).
module dnb_phy_tx_stripe #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int N = CFG.lanes,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int R = dnb_pkg::rdi_bytes(CFG),
    localparam int W = dnb_phy_pkg::PHY_WORD_W,
    localparam int NCOMBO = dnb_phy_pkg::num_combos(CFG.num_modules)
) (
    // Clock
    input  logic                                              clk,
    // RDI word (slice 0 of a word accepted in this strobe)
    input  logic [                    R*8-1:0]                lp_data,
    // Gearbox control from dnb_phy_tx_ctrl
    input  logic                                              slice0,
    input  logic                                              data_valid,
    input  logic                                              hold_en,
    input  logic                                              prbs_strobe,
    input  logic [dnb_phy_tx_pkg::LOG2G_W-1:0]                log2g,
    input  logic [                 NCOMBO-1:0]                combo,
    input  logic [                     NM-1:0][NM-1:0]        place,
    // LFSR words of every lane (data lanes: the scramblers), and the scrambler enable
    input  logic [                     NM-1:0][ P-1:0][W-1:0] scr_seq,
    input  logic                                              scr_en,
    // One word per logical lane (data lanes), and the PRBS words of the spare lanes
    output logic [                     NM-1:0][ P-1:0][W-1:0] lane_word
);

  import dnb_phy_tx_pkg::*;

  // Slices 1..G-1 of a word: at most R - R/8 bytes wait in the holding register (G = 8).
  localparam int HOLD_W = (R - R / 8) * 8;

  logic [HOLD_W-1:0]               hold_q;
  logic [HOLD_W-1:0]               hold_d;
  logic [   R*8-1:0]               slice_src;
  logic [    NM-1:0][N-1:0][W-1:0] striped;
  logic [    NM-1:0][P-1:0][W-1:0] lane_word_d;
  logic                            lfsr_on;

  // Slice source: the RDI word at slice 0, else the holding register.
  always_comb begin
    slice_src = slice0 ? lp_data : {{(R * 8 - HOLD_W) {1'b0}}, hold_q};
  end

  // Holding register: the source shifted down by Bs = R / G bytes.
  always_comb begin
    case (log2g)
      2'd2: hold_d = HOLD_W'(slice_src >> (R * 8 / 4));
      2'd3: hold_d = HOLD_W'(slice_src >> (R * 8 / 8));
      default: hold_d = HOLD_W'(slice_src >> (R * 8 / 2));
    endcase
  end

  always_ff @(posedge clk) begin
    if (hold_en) begin
      hold_q <= hold_d;
    end
  end

  // A combination whose gearbox ratio exceeds 8 (four modules, one of them active, at quarter
  // width) is never selected, since training refuses it: its select bit is not read.
  logic [NCOMBO-1:0] combo_unused;
  for (genvar k = 0; k < NCOMBO; k++) begin : g_combo_unused
    assign combo_unused[k] = dnb_phy_pkg::combo_valid(NM, k) ? 1'b0 : combo[k];
  end

  // Module p can carry rank r in a combination of M modules when r <= p and the ranks above r
  // fit into the modules above p.
  function automatic bit rank_fits(int k, int p, int r);
    int mods;
    mods = 1 << dnb_phy_pkg::combo_log2m(NM, k);
    return (r < mods) && (r <= p) && (p - r <= NM - mods);
  endfunction

  // Striping mux: per logical lane byte, one input per (combination, rank) that uses the lane.
  for (genvar m = 0; m < NM; m++) begin : g_mod
    for (genvar i = 0; i < N; i++) begin : g_lane
      for (genvar j = 0; j < 2; j++) begin : g_byte
        logic [NCOMBO-1:0][NM-1:0][7:0] part;
        for (genvar k = 0; k < NCOMBO; k++) begin : g_combo
          for (genvar r = 0; r < NM; r++) begin : g_rank
            localparam int SRC = rank_fits(k, m, r) ? stripe_src_byte(NM, N, k, r, i, j) : -1;
            if (SRC >= 0) begin : g_used
              assign part[k][r] = {8{combo[k] && place[m][r]}} & slice_src[SRC*8+:8];
            end else begin : g_unused
              assign part[k][r] = '0;
            end
          end
        end
        always_comb begin
          striped[m][i][j*8+:8] = '0;
          for (int k = 0; k < NCOMBO; k++) begin
            for (int r = 0; r < NM; r++) begin
              striped[m][i][j*8+:8] = striped[m][i][j*8+:8] | part[k][r];
            end
          end
        end
      end
    end
  end

  // Data (or zeros) XOR the scrambler word; the LFSR word alone in PAT_PRBS (data_valid is 0
  // there). Spare lanes carry a word only in PAT_PRBS.
  assign lfsr_on = scr_en || prbs_strobe;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      for (int i = 0; i < N; i++) begin
        lane_word_d[m][i] = (striped[m][i] & {W{data_valid}}) ^ (scr_seq[m][i] & {W{lfsr_on}});
      end
      for (int a = N; a < P; a++) begin
        lane_word_d[m][a] = scr_seq[m][a];
      end
    end
  end

  assign lane_word = lane_word_d;

endmodule
