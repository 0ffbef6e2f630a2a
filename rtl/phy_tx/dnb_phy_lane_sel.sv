// dnb_phy_lane_sel: lane-map selects of one direction from the receiver's failed-lane mask; the
//   transmit unit (partner's mask, tx_fail) and the receive unit (own mask, rx_fail) each have one.
//
// Function: per module, in receive physical numbering x and placed numbering q = x - H (H = region
//   base: N/2 at half width upper, N/4 at quarter width upper, else 0), the logical lane carried
//   by physical lane x is q - f(q), where f(q) is the number of failed lanes in [H, x), when lane x
//   has not failed, f(q) <= spares and q - f(q) < L. Output sel[m][q][k] is one-hot (or zero: no
//   logical lane) over the shift k = f(q) = 0..spares (the transmitter's spare-shift mux; the
//   receiver's unmap mux of logical lane i uses sel[m][i + k][k]); used[m][x] is 1 when receive
//   physical lane x carries a logical lane (transmit and receive enables). The failed-lane count
//   is a saturating (at spares + 1) prefix count in thermometer code over a Kogge-Stone network,
//   split over two pipeline stages. Inactive modules carry no logical lane.
// Latency: 4 lclk cycles from a change of fail, half_upper, width or module_active to the
//   selects (stages: placement of the mask, prefix levels, prefix levels, select decode), within
//   MAP_SETTLE_CYCLES (8): the LTSM changes the map only while no data flows and waits that long.
// Handshakes: none.
module dnb_phy_lane_sel #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int N = CFG.lanes,
    localparam int S = CFG.spares,
    localparam int P = CFG.lanes + CFG.spares
) (
    // Clock and reset
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Lane map of the direction (receiver's numbering)
    input  logic            [NM-1:0][P-1:0]      fail,
    input  logic            [NM-1:0]             half_upper,
    input  dnb_pkg::width_e                      width,
    input  logic            [NM-1:0]             module_active,
    // Selects in placed numbering (shift one-hot), receive physical lane used, region base
    // one-hot (bit 0: H = 0, bit 1: H = N/4, bit 2: H = N/2)
    output logic            [NM-1:0][P-1:0][S:0] sel,
    output logic            [NM-1:0][P-1:0]      used,
    output logic            [NM-1:0][  2:0]      hsel
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;

  localparam int C = S + 1;  // thermometer bits: failed-lane count saturates at spares + 1
  localparam int LEVELS = $clog2(P);
  localparam int LEVELS_A = (LEVELS + 1) / 2;  // levels after which the prefix is registered

  typedef logic [THERMO_W-1:0] thermo_t;

  if (S > dnb_phy_pkg::PHY_MAX_SPARES || P < 2) begin : g_bad_cfg
    $error("dnb_phy_lane_sel: spares must be 0..%0d", dnb_phy_pkg::PHY_MAX_SPARES);
  end

  // Stage 1: region base and the mask in placed numbering (lanes past the end count as failed)
  logic [NM-1:0][P-1:0] fp1_q;
  logic [NM-1:0][  2:0] hsel1_q;
  logic [NM-1:0]        act1_q;
  logic [   1:0]        w1_q;
  logic [NM-1:0][P-1:0] fp1_d;
  logic [NM-1:0][  2:0] hsel1_d;
  logic [   1:0]        w_code;

  always_comb begin
    case (width)
      WIDTH_HALF: w_code = 2'd1;
      WIDTH_QUARTER: w_code = 2'd2;
      WIDTH_FULL, WIDTH_RSVD: w_code = 2'd0;
      default: w_code = 2'd0;
    endcase
  end

  for (genvar m = 0; m < NM; m++) begin : g_place
    always_comb begin
      if (half_upper[m] && w_code == 2'd1) begin
        hsel1_d[m] = 3'b100;
      end else if (half_upper[m] && w_code == 2'd2) begin
        hsel1_d[m] = 3'b010;
      end else begin
        hsel1_d[m] = 3'b001;
      end
    end
    for (genvar q = 0; q < P; q++) begin : g_q
      logic fail_quarter;
      logic fail_half;
      if (q + N / 4 < P) begin : g_quarter
        assign fail_quarter = fail[m][q+N/4];
      end else begin : g_quarter_end
        assign fail_quarter = 1'b1;
      end
      if (q + N / 2 < P) begin : g_half
        assign fail_half = fail[m][q+N/2];
      end else begin : g_half_end
        assign fail_half = 1'b1;
      end
      assign fp1_d[m][q] = (hsel1_d[m][0] && fail[m][q]) || (hsel1_d[m][1] && fail_quarter) ||
          (hsel1_d[m][2] && fail_half);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp1_q   <= '0;
      hsel1_q <= '0;
      act1_q  <= '0;
      w1_q    <= '0;
    end else begin
      fp1_q   <= fp1_d;
      hsel1_q <= hsel1_d;
      act1_q  <= module_active;
      w1_q    <= w_code;
    end
  end

  // Stages 2 and 3: inclusive prefix count of failed lanes, Kogge-Stone, saturating at C.
  // Level l adds the count of lane q - 2^l; each level is a generate scope of its own.
  thermo_t                 incl_q  [NM][P];
  logic    [NM-1:0][P-1:0] fp2_q;
  logic    [NM-1:0][P-1:0] fp3_q;
  logic    [NM-1:0][  2:0] hsel2_q;
  logic    [NM-1:0][  2:0] hsel3_q;
  logic    [NM-1:0]        act2_q;
  logic    [NM-1:0]        act3_q;
  logic    [   1:0]        w2_q;
  logic    [   1:0]        w3_q;

  for (genvar m = 0; m < NM; m++) begin : g_prefix
    for (genvar l = 0; l <= LEVELS; l++) begin : g_lvl
      localparam int DIST = 1 << ((l > 0) ? l - 1 : 0);  // distance added by level l
      thermo_t cnt[P];
      for (genvar q = 0; q < P; q++) begin : g_q
        if (l == 0) begin : g_in
          assign cnt[q] = thermo_t'(fp1_q[m][q]);
        end else if (l == LEVELS_A) begin : g_reg
          // Pipeline register between the two prefix stages
          thermo_t mid;
          thermo_t mid_q;
          if (q >= DIST) begin : g_reg_add
            assign mid = thermo_add(g_lvl[l-1].cnt[q], g_lvl[l-1].cnt[q-DIST], C);
          end else begin : g_reg_pass
            assign mid = g_lvl[l-1].cnt[q];
          end
          always_ff @(posedge clk) begin
            if (!rst_n) begin
              mid_q <= '0;
            end else begin
              mid_q <= mid;
            end
          end
          assign cnt[q] = mid_q;
        end else if (q >= DIST) begin : g_add
          assign cnt[q] = thermo_add(g_lvl[l-1].cnt[q], g_lvl[l-1].cnt[q-DIST], C);
        end else begin : g_pass
          assign cnt[q] = g_lvl[l-1].cnt[q];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int q = 0; q < P; q++) begin
          incl_q[m][q] <= '0;
        end
      end else begin
        for (int q = 0; q < P; q++) begin
          incl_q[m][q] <= g_lvl[LEVELS].cnt[q];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp2_q   <= '0;
      fp3_q   <= '0;
      hsel2_q <= '0;
      hsel3_q <= '0;
      act2_q  <= '0;
      act3_q  <= '0;
      w2_q    <= '0;
      w3_q    <= '0;
    end else begin
      fp2_q   <= fp1_q;
      fp3_q   <= fp2_q;
      hsel2_q <= hsel1_q;
      hsel3_q <= hsel2_q;
      act2_q  <= act1_q;
      act3_q  <= act2_q;
      w2_q    <= w1_q;
      w3_q    <= w2_q;
    end
  end

  // Stage 4: shift select. f(q) is the inclusive count of lane q - 1; q - k must be below L.
  logic [NM-1:0][P-1:0][S:0] sel_d;
  logic [NM-1:0][P-1:0][S:0] sel_q;
  logic [NM-1:0][P-1:0]      used_q;
  logic [NM-1:0][  2:0]      hsel_q;

  for (genvar m = 0; m < NM; m++) begin : g_sel
    for (genvar q = 0; q < P; q++) begin : g_q
      logic [C-1:0] f_below;  // failed lanes below q, saturating at C
      if (q == 0) begin : g_first
        assign f_below = '0;
      end else begin : g_rest
        assign f_below = incl_q[m][q-1][C-1:0];
      end
      for (genvar k = 0; k <= S; k++) begin : g_k
        localparam bit FIT_FULL = (q - k >= 0) && (q - k < N);
        localparam bit FIT_HALF = (q - k >= 0) && (q - k < N / 2);
        localparam bit FIT_QUARTER = (q - k >= 0) && (q - k < N / 4);
        logic count_is_k;
        logic fits;
        if (k == 0) begin : g_k0
          assign count_is_k = !f_below[0];
        end else begin : g_kn
          assign count_is_k = f_below[k-1] && !f_below[k];
        end
        assign fits = (w3_q == 2'd0) ? FIT_FULL : (w3_q == 2'd1) ? FIT_HALF : FIT_QUARTER;
        assign sel_d[m][q][k] = act3_q[m] && !fp3_q[m][q] && count_is_k && fits;
      end
    end
  end

  // Receive physical lane used: placed lane x - H carries a logical lane.
  logic [NM-1:0][P-1:0] used_phys_d;

  for (genvar m = 0; m < NM; m++) begin : g_index
    for (genvar x = 0; x < P; x++) begin : g_phys
      logic used_placed;
      logic used_quarter;
      logic used_half;
      assign used_placed = |sel_d[m][x];
      if (x >= N / 4) begin : g_quarter
        assign used_quarter = |sel_d[m][x-N/4];
      end else begin : g_quarter_none
        assign used_quarter = 1'b0;
      end
      if (x >= N / 2) begin : g_half
        assign used_half = |sel_d[m][x-N/2];
      end else begin : g_half_none
        assign used_half = 1'b0;
      end
      assign used_phys_d[m][x] = (hsel3_q[m][0] && used_placed) ||
          (hsel3_q[m][1] && used_quarter) || (hsel3_q[m][2] && used_half);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q  <= '0;
      used_q <= '0;
      hsel_q <= '0;
    end else begin
      sel_q  <= sel_d;
      used_q <= used_phys_d;
      hsel_q <= hsel3_q;
    end
  end

  assign sel  = sel_q;
  assign used = used_q;
  assign hsel = hsel_q;

endmodule
