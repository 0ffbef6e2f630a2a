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

  // Every stage is a procedural loop over the lanes of a module on per-lane array elements (one
  // statement per lane, not per bit, in simulation; the same logic in synthesis).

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

  always_comb begin
    logic fail_quarter;
    logic fail_half;
    for (int m = 0; m < NM; m++) begin
      if (half_upper[m] && w_code == 2'd1) begin
        hsel1_d[m] = 3'b100;
      end else if (half_upper[m] && w_code == 2'd2) begin
        hsel1_d[m] = 3'b010;
      end else begin
        hsel1_d[m] = 3'b001;
      end
      for (int q = 0; q < P; q++) begin
        fail_quarter = 1'b1;
        fail_half = 1'b1;
        if (q + N / 4 < P) begin
          fail_quarter = fail[m][q+N/4];
        end
        if (q + N / 2 < P) begin
          fail_half = fail[m][q+N/2];
        end
        fp1_d[m][q] = (hsel1_d[m][0] && fail[m][q]) || (hsel1_d[m][1] && fail_quarter) ||
            (hsel1_d[m][2] && fail_half);
      end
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
  // Level l (1..LEVELS) adds the count of lane q - 2^(l-1); levels 1..LEVELS_A before the
  // middle register, the rest after it.
  thermo_t mid_d [NM][P];
  thermo_t mid_q [NM][P];
  thermo_t incl_d[NM][P];
  thermo_t incl_q[NM][P];

  always_comb begin
    thermo_t cur[P];
    thermo_t nxt[P];
    for (int m = 0; m < NM; m++) begin
      for (int q = 0; q < P; q++) begin
        cur[q] = thermo_t'(fp1_q[m][q]);
      end
      for (int l = 1; l <= LEVELS_A; l++) begin
        for (int q = 0; q < P; q++) begin
          nxt[q] = (q >= (1 << (l - 1))) ? thermo_add(cur[q], cur[q-(1<<(l-1))], C) : cur[q];
        end
        cur = nxt;
      end
      mid_d[m] = cur;
    end
  end

  always_comb begin
    thermo_t cur[P];
    thermo_t nxt[P];
    for (int m = 0; m < NM; m++) begin
      cur = mid_q[m];
      for (int l = LEVELS_A + 1; l <= LEVELS; l++) begin
        for (int q = 0; q < P; q++) begin
          nxt[q] = (q >= (1 << (l - 1))) ? thermo_add(cur[q], cur[q-(1<<(l-1))], C) : cur[q];
        end
        cur = nxt;
      end
      incl_d[m] = cur;
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < NM; m++) begin
      for (int q = 0; q < P; q++) begin
        if (!rst_n) begin
          mid_q[m][q]  <= '0;
          incl_q[m][q] <= '0;
        end else begin
          mid_q[m][q]  <= mid_d[m][q];
          incl_q[m][q] <= incl_d[m][q];
        end
      end
    end
  end

  logic [NM-1:0][P-1:0] fp2_q;
  logic [NM-1:0][P-1:0] fp3_q;
  logic [NM-1:0][  2:0] hsel2_q;
  logic [NM-1:0][  2:0] hsel3_q;
  logic [NM-1:0]        act2_q;
  logic [NM-1:0]        act3_q;
  logic [   1:0]        w2_q;
  logic [   1:0]        w3_q;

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

  // Stage 4: shift select. f(q), the failed lanes below q, is the inclusive count of lane q - 1;
  // placed lane q carries logical lane q - k for k = f(q) when q has not failed and q - k < L.
  logic [NM-1:0][P-1:0][S:0] sel_d;
  logic [NM-1:0][P-1:0][S:0] sel_q;
  logic [NM-1:0][P-1:0]      used_q;
  logic [NM-1:0][  2:0]      hsel_q;
  int                        lanes_l;

  always_comb begin
    case (w3_q)
      2'd1: lanes_l = N / 2;
      2'd2: lanes_l = N / 4;
      default: lanes_l = N;
    endcase
  end

  always_comb begin
    thermo_t f_below;
    logic    count_is_k;
    for (int m = 0; m < NM; m++) begin
      for (int q = 0; q < P; q++) begin
        f_below = (q == 0) ? '0 : incl_q[m][q-1];
        for (int k = 0; k <= S; k++) begin
          count_is_k = (k == 0) ? !f_below[0] : (f_below[k-1] && !f_below[k]);
          sel_d[m][q][k] = act3_q[m] && !fp3_q[m][q] && count_is_k && (q - k >= 0) &&
              (q - k < lanes_l);
        end
      end
    end
  end

  // Receive physical lane used: placed lane x - H carries a logical lane.
  logic [NM-1:0][P-1:0] used_phys_d;

  always_comb begin
    logic used_quarter;
    logic used_half;
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        used_quarter = 1'b0;
        used_half = 1'b0;
        if (x >= N / 4) begin
          used_quarter = |sel_d[m][x-N/4];
        end
        if (x >= N / 2) begin
          used_half = |sel_d[m][x-N/2];
        end
        used_phys_d[m][x] = (hsel3_q[m][0] && (|sel_d[m][x])) || (hsel3_q[m][1] && used_quarter) ||
            (hsel3_q[m][2] && used_half);
      end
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
