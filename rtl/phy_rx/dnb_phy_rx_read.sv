// dnb_phy_rx_read: read stage of the receive path: lane unmap and valid-lane decision inputs.
//
// Function: at every read strobe takes the deskewed physical lane words (the FIFO read of the
//   cycle) and unmaps them: the placement mux of the region base (x = q + H) and the spare shift
//   (logical lane i takes placed lane i + k, one-hot select of spares + 1 inputs from
//   dnb_phy_lane_sel), then registers the logical lane words. From the valid-lane entries it
//   registers, per module, whether the valid word is VALID_FIRST, VALID_IDLE or VALID_DATA, and for
//   the link whether the ones of the active modules' valid words reach VALID_START_MIN_ONES per
//   active module (the block-start decision). It also gives the ALIGN_MARK flag of every physical
//   data and spare lane of the read (for the end-of-ALIGN count).
// Latency: one cycle: registered at the read strobe; b_stb marks the cycle after it.
// Handshakes: none.
module dnb_phy_rx_read #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int N = CFG.lanes,
    localparam int S = CFG.spares,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = dnb_phy_pkg::PHY_WORD_W
) (
    // Clock and reset
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Read strobe and the deskewed words of the physical lanes
    input  logic                                          rd_stb,
    input  logic                   [NM-1:0][P-1:0][W-1:0] rd_data,
    input  dnb_phy_rx_pkg::vinfo_t [NM-1:0]               rd_vinfo,
    // Lane map selects and active modules
    input  logic                   [NM-1:0][N-1:0][  S:0] sel,
    input  logic                   [NM-1:0][  2:0]        hsel,
    input  logic                   [NM-1:0]               module_active,
    // Registered outputs of the read strobe
    output logic                                          b_stb,
    output logic                   [NM-1:0][N-1:0][W-1:0] lane_word,
    output logic                   [NM-1:0]               v_first,
    output logic                   [NM-1:0]               v_idle,
    output logic                   [NM-1:0]               v_data,
    output logic                                          v_start,
    // ALIGN_MARK on each physical data and spare lane of this read (combinational)
    output logic                   [NM-1:0][P-1:0]        mark
);

  import dnb_phy_pkg::*;
  import dnb_phy_rx_pkg::*;

  localparam int ONES_W = POPCNT16_W + 2;  // up to four modules of 16 ones
  localparam logic [ONES_W-1:0] MIN_ONES = VALID_START_MIN_ONES[ONES_W-1:0];

  logic [NM-1:0][N-1:0][W-1:0] unmapped;

  for (genvar m = 0; m < NM; m++) begin : g_mod
    logic [P-1:0][W-1:0] placed;

    // Placement: placed lane q is physical lane q + H.
    for (genvar q = 0; q < P; q++) begin : g_place
      logic [W-1:0] from_quarter;
      logic [W-1:0] from_half;
      if (q + N / 4 < P) begin : g_quarter
        assign from_quarter = rd_data[m][q+N/4];
      end else begin : g_quarter_none
        assign from_quarter = '0;
      end
      if (q + N / 2 < P) begin : g_half
        assign from_half = rd_data[m][q+N/2];
      end else begin : g_half_none
        assign from_half = '0;
      end
      assign placed[q] = ({W{hsel[m][0]}} & rd_data[m][q]) | ({W{hsel[m][1]}} & from_quarter) |
          ({W{hsel[m][2]}} & from_half);
    end

    // Spare shift: logical lane i is placed lane i + k.
    for (genvar i = 0; i < N; i++) begin : g_lane
      always_comb begin
        unmapped[m][i] = '0;
        for (int k = 0; k <= S; k++) begin
          unmapped[m][i] = unmapped[m][i] | ({W{sel[m][i][k]}} & placed[i+k]);
        end
      end
    end

    for (genvar x = 0; x < P; x++) begin : g_mark
      assign mark[m][x] = (rd_data[m][x] == ALIGN_MARK);
    end
  end

  // Valid words: classification per module and the block-start threshold of the link.
  logic [ONES_W-1:0] ones_sum;
  logic [ONES_W-1:0] ones_min;

  always_comb begin
    ones_sum = '0;
    ones_min = '0;
    for (int m = 0; m < NM; m++) begin
      if (module_active[m]) begin
        ones_sum = ones_sum + ONES_W'(rd_vinfo[m].ones);
        ones_min = ones_min + MIN_ONES;
      end
    end
  end

  logic                        b_stb_q;
  logic [NM-1:0][N-1:0][W-1:0] lane_word_q;
  logic [NM-1:0]               v_first_q;
  logic [NM-1:0]               v_idle_q;
  logic [NM-1:0]               v_data_q;
  logic                        v_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_stb_q <= 1'b0;
    end else begin
      b_stb_q <= rd_stb;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_stb) begin
      lane_word_q <= unmapped;
      v_start_q   <= (ones_sum >= ones_min);
      for (int m = 0; m < NM; m++) begin
        v_first_q[m] <= rd_vinfo[m].is_first;
        v_idle_q[m]  <= rd_vinfo[m].is_idle;
        v_data_q[m]  <= rd_vinfo[m].is_data;
      end
    end
  end

  assign b_stb     = b_stb_q;
  assign lane_word = lane_word_q;
  assign v_first   = v_first_q;
  assign v_idle    = v_idle_q;
  assign v_data    = v_data_q;
  assign v_start   = v_start_q;

endmodule
