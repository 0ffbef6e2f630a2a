// dnb_phy_tx_lane_map: lane map, patterns and output registers of the logical PHY transmitter
//   (second half of the transmit stage).
//
// Function: per module, places the logical lane words of dnb_phy_tx_stripe onto physical lanes:
//   the spare shift (one-hot mux of spares + 1 inputs per lane, selects of dnb_phy_lane_sel),
//   the placement mux of the region base (0, N/4 or N/2) and the reversal mirror (physical lane
//   a takes receive lane P - 1 - a when tx_reversed). Lanes that carry no logical lane send 0
//   with their enable low. The training patterns then replace the mapped words per physical lane
//   (they bypass the map): ALIGN (MARK, SPACE, FILL by position) on data, spare and valid lanes,
//   the lane ID word of the transmit lane, and in PAT_PRBS the stripe word of the same lane index
//   a (the word of LFSR (m, a) of the lane bank, unmapped); in PAT_DATA with idle_prbs a lane
//   that carries no logical lane sends that word (enabled). The valid lane carries the framing
//   code in PAT_DATA; the track lane TRACK_WORD in every pattern but PAT_QUIET. Modules outside
//   module_active send 0 with every enable low.
// Latency: one strobe (the output registers, enabled by the strobe): with the striping before it,
//   an RDI word reaches the lanes one strobe after its acceptance. The path from lp_data is the
//   striping AND-OR, the scrambler XOR, the spare shift, placement and mirror AND-ORs and the
//   pattern select; the selects are registers or decoded from registers.
// Handshakes: none; the AFE takes the outputs in strobe cycles.
module dnb_phy_tx_lane_map #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int N = CFG.lanes,
    localparam int S = CFG.spares,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = dnb_phy_pkg::PHY_WORD_W
) (
    // Clock and reset
    input  logic                                                                     clk,
    input  logic                                                                     rst_n,
    // Transmit word strobe
    input  logic                                                                     strobe,
    // Lane words of the strobe (logical lanes, and the spare lanes' PRBS words) and the strobe's
    // pattern, ALIGN position and valid code
    input  logic                        [                      NM-1:0][P-1:0][W-1:0] lane_word,
    input  dnb_phy_pkg::train_pattern_e                                              pat_strobe,
    input  logic                        [dnb_phy_pkg::ALIGN_POS_W-1:0]               pos_strobe,
    input  dnb_phy_tx_pkg::vcode_e                                                   vcode_strobe,
    // Lane map: selects (placed numbering) and receive lanes used from dnb_phy_lane_sel, region
    // base, reversal mirror, active modules
    input  logic                        [                      NM-1:0][P-1:0][  S:0] sel,
    input  logic                        [                      NM-1:0][P-1:0]        used,
    input  logic                        [                      NM-1:0][  2:0]        hsel,
    input  logic                        [                      NM-1:0]               tx_reversed,
    input  logic                        [                      NM-1:0]               module_active,
    // PRBS word of every physical lane (LFSR (m, a)) and its use on idle lanes in PAT_DATA
    input  logic                        [                      NM-1:0][P-1:0][W-1:0] prbs_word,
    input  logic                                                                     idle_prbs,
    // AFE transmit lanes
    output logic                        [                  NM*P*W-1:0]               afe_tx_data,
    output logic                        [                    NM*W-1:0]               afe_tx_valid,
    output logic                        [                    NM*W-1:0]               afe_tx_track,
    output logic                        [                    NM*P-1:0]               afe_tx_lane_en
);

  import dnb_phy_pkg::*;
  import dnb_phy_tx_pkg::*;

  localparam logic [ALIGN_POS_W-1:0] POS_MARK = ALIGN_POS_W'(1'b0);
  localparam logic [ALIGN_POS_W-1:0] POS_SPACE = ALIGN_POS_W'(1'b1);
  localparam int DATA_W = NM * P * W;
  localparam int MOD_W = NM * W;
  localparam int LANES_W = NM * P;

  // Words shared by every lane of the strobe
  logic [W-1:0] align_word;
  logic [W-1:0] valid_code_word;

  always_comb begin
    if (pos_strobe == POS_MARK) begin
      align_word = ALIGN_MARK;
    end else if (pos_strobe == POS_SPACE) begin
      align_word = ALIGN_SPACE;
    end else begin
      align_word = ALIGN_FILL;
    end
    case (vcode_strobe)
      VCODE_FIRST: valid_code_word = VALID_FIRST;
      VCODE_DATA: valid_code_word = VALID_DATA;
      VCODE_IDLE: valid_code_word = VALID_IDLE;
      default: valid_code_word = VALID_IDLE;
    endcase
  end

  logic [NM-1:0][P-1:0][W-1:0] data_d;
  logic [NM-1:0][P-1:0]        lane_en_d;
  logic [NM-1:0][W-1:0]        valid_d;
  logic [NM-1:0][W-1:0]        track_d;

  for (genvar m = 0; m < NM; m++) begin : g_mod
    logic [P-1:0][W-1:0] shifted;
    logic [P-1:0][W-1:0] placed;

    // Spare shift: placed lane q carries logical lane q - k.
    for (genvar q = 0; q < P; q++) begin : g_shift
      logic [S:0][W-1:0] part;
      for (genvar k = 0; k <= S; k++) begin : g_k
        if (q - k >= 0 && q - k < N) begin : g_in
          assign part[k] = {W{sel[m][q][k]}} & lane_word[m][q-k];
        end else begin : g_none
          assign part[k] = '0;
        end
      end
      always_comb begin
        shifted[q] = '0;
        for (int k = 0; k <= S; k++) begin
          shifted[q] = shifted[q] | part[k];
        end
      end
    end

    // Region placement: receive lane x carries placed lane x - H.
    for (genvar x = 0; x < P; x++) begin : g_place
      logic [W-1:0] from_quarter;
      logic [W-1:0] from_half;
      if (x >= N / 4) begin : g_quarter
        assign from_quarter = shifted[x-N/4];
      end else begin : g_quarter_none
        assign from_quarter = '0;
      end
      if (x >= N / 2) begin : g_half
        assign from_half = shifted[x-N/2];
      end else begin : g_half_none
        assign from_half = '0;
      end
      assign placed[x] = ({W{hsel[m][0]}} & shifted[x]) | ({W{hsel[m][1]}} & from_quarter) |
          ({W{hsel[m][2]}} & from_half);
    end

    // Mirror and patterns per transmit physical lane a.
    for (genvar a = 0; a < P; a++) begin : g_lane
      localparam logic [W-1:0] LANE_ID = laneid_word(PHY_LANE_IDX_W'(a));
      logic [W-1:0] mapped;
      logic         mapped_used;
      assign mapped = tx_reversed[m] ? placed[P-1-a] : placed[a];
      assign mapped_used = tx_reversed[m] ? used[m][P-1-a] : used[m][a];
      always_comb begin
        case (pat_strobe)
          PAT_DATA: data_d[m][a] = mapped | ({W{idle_prbs && !mapped_used}} & prbs_word[m][a]);
          PAT_ALIGN: data_d[m][a] = align_word;
          PAT_LANEID: data_d[m][a] = LANE_ID;
          PAT_PRBS: data_d[m][a] = lane_word[m][a];
          PAT_QUIET, PAT_CLOCK: data_d[m][a] = '0;
          default: data_d[m][a] = '0;
        endcase
        if (!module_active[m]) begin
          data_d[m][a] = '0;
        end
        lane_en_d[m][a] = module_active[m] &&
            ((pat_strobe != PAT_DATA) || mapped_used || idle_prbs);
      end
    end

    always_comb begin
      case (pat_strobe)
        PAT_DATA: valid_d[m] = valid_code_word;
        PAT_ALIGN: valid_d[m] = align_word;
        PAT_QUIET, PAT_CLOCK, PAT_LANEID, PAT_PRBS: valid_d[m] = '0;
        default: valid_d[m] = '0;
      endcase
      track_d[m] = (pat_strobe == PAT_QUIET) ? '0 : TRACK_WORD;
      if (!module_active[m]) begin
        valid_d[m] = '0;
        track_d[m] = '0;
      end
    end
  end

  // Output registers (the AFE takes them in strobe cycles)
  logic [NM-1:0][P-1:0][W-1:0] data_q;
  logic [NM-1:0][W-1:0]        valid_q;
  logic [NM-1:0][W-1:0]        track_q;
  logic [NM-1:0][P-1:0]        lane_en_q;

  always_ff @(posedge clk) begin
    if (strobe) begin
      data_q <= data_d;
    end
  end

  // The valid and track lanes frame the data and clock the partner's receiver: they are control
  // outputs and leave reset at 0 (no framing), before the first strobe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      track_q   <= '0;
      lane_en_q <= '0;
    end else if (strobe) begin
      valid_q   <= valid_d;
      track_q   <= track_d;
      lane_en_q <= lane_en_d;
    end
  end

  assign afe_tx_data    = DATA_W'(data_q);
  assign afe_tx_valid   = MOD_W'(valid_q);
  assign afe_tx_track   = MOD_W'(track_q);
  assign afe_tx_lane_en = LANES_W'(lane_en_q);

endmodule
