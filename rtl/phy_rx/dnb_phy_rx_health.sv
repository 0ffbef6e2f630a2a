// dnb_phy_rx_health: link-health monitor of the receive path (error-rate windows, degrading lanes).
//
// Function: chapter "Logical PHY", "Link health". While en (HEALTH_CTRL.EN in mission mode), one
//   16-bit saturating counter per lane counts the PRBS error words (the receive path's PRBS check)
//   of the lanes that carry no data (idle), except the lane under margin, over a window of window
//   cycles (0 acts as 1). At the end of a window every lane whose count is above threshold is
//   marked degrading: the flags are loaded into a shift register and taken one lane per cycle, so
//   no priority encoder spans the lanes; then the counters clear and the next window starts. A
//   measured sweep direction whose margin is below min_margin marks its lane degrading too (it
//   takes the cycle before the scan). degraded_lanes holds the marks until clear (1 written to
//   HEALTH_STATUS.DEGRADED); deg_module and deg_lane name the first lane marked since the clear.
// Latency: a window of W cycles takes W + 3 + NM * P cycles at most with the scan; a mark shows
//   in degraded_lanes one cycle after it is taken, lane_degraded one cycle later.
// Handshakes: sum_valid, clear and lane_degraded are one-cycle pulses.
module dnb_phy_rx_health #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int WIN_W = dnb_margin_pkg::HEALTH_WIN_W,
    localparam int CNT_W = dnb_margin_pkg::HEALTH_CNT_W,
    localparam int STEP_W = dnb_margin_pkg::MARGIN_STEP_W,
    localparam int MOD_W = dnb_margin_pkg::MARGIN_MOD_W,
    localparam int LANE_W = dnb_margin_pkg::MARGIN_LANE_W
) (
    // Clock and reset
    input  logic                     clk,
    input  logic                     rst_n,
    // Controls (HEALTH_CTRL.EN in mission mode, HEALTH_WINDOW, HEALTH_THRESHOLD, MIN_MARGIN)
    input  logic                     en,
    input  logic [ WIN_W-1:0]        window,
    input  logic [ CNT_W-1:0]        threshold,
    input  logic [STEP_W-1:0]        min_margin,
    input  logic                     clear,
    // PRBS check results per lane (valid while chk_valid of the module), lanes that carry no
    // data, lane under margin
    input  logic [    NM-1:0]        chk_valid,
    input  logic [    NM-1:0][P-1:0] prbs_err,
    input  logic [    NM-1:0][P-1:0] idle,
    input  logic [    NM-1:0][P-1:0] under_margin,
    // Measured direction summary of the margin engine
    input  logic                     sum_valid,
    input  logic [STEP_W-1:0]        sum_margin,
    input  logic [ MOD_W-1:0]        sum_module,
    input  logic [LANE_W-1:0]        sum_lane,
    // Degrading lanes and the first one since the clear
    output logic [    NM-1:0][P-1:0] degraded_lanes,
    output logic                     degraded,
    output logic [ MOD_W-1:0]        deg_module,
    output logic [LANE_W-1:0]        deg_lane,
    output logic                     lane_degraded
);

  localparam int NL = NM * P;
  localparam logic [CNT_W-1:0] SAT = '1;
  localparam logic [WIN_W-1:0] TIMER_ONE = WIN_W'(1);

  if (P > (1 << LANE_W) || NM > (1 << MOD_W)) begin : g_bad_size
    $error("dnb_phy_rx_health: lane or module index too narrow");
  end

  typedef enum logic [2:0] {
    HS_IDLE,   // monitor off: counters clear
    HS_RUN,    // window running
    HS_HOLD,   // last counts land
    HS_FLAGS,  // above-threshold flags registered
    HS_SCAN    // flags taken one lane per cycle
  } hs_state_e;

  hs_state_e state_q;
  hs_state_e state_d;
  logic [WIN_W-1:0] timer_q;
  logic [NL-1:0] scan_q;  // flags not yet taken, the lane (scan_mod_q, scan_lane_q) at bit 0
  logic [MOD_W-1:0] scan_mod_q;
  logic [LANE_W-1:0] scan_lane_q;
  logic [NM-1:0][P-1:0] over_q;
  logic take_sum;
  logic take_scan;
  logic scan_step;

  // Window sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      HS_IDLE:  state_d = HS_RUN;
      HS_RUN:   if (timer_q <= TIMER_ONE) state_d = HS_HOLD;
      HS_HOLD:  state_d = HS_FLAGS;
      HS_FLAGS: state_d = HS_SCAN;
      HS_SCAN:  if (scan_q == '0) state_d = HS_RUN;
      default:  state_d = HS_IDLE;
    endcase
    if (!en) state_d = HS_IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= HS_IDLE;
      timer_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_d == HS_RUN && state_q != HS_RUN) begin
        timer_q <= (window == '0) ? TIMER_ONE : window;
      end else if (state_q == HS_RUN && timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

  // Per-lane window counters and their above-threshold flags
  logic [NM-1:0][P-1:0][CNT_W-1:0] cnt_q;
  logic                            cnt_clear;

  assign cnt_clear = (state_q == HS_IDLE) || (state_q == HS_FLAGS);

  for (genvar m = 0; m < NM; m++) begin : g_mod
    for (genvar x = 0; x < P; x++) begin : g_lane
      logic inc;
      assign inc = (state_q == HS_RUN) && chk_valid[m] && prbs_err[m][x] && idle[m][x] &&
          !under_margin[m][x];

      always_ff @(posedge clk) begin
        if (!rst_n || cnt_clear) begin
          cnt_q[m][x] <= '0;
        end else if (inc && cnt_q[m][x] != SAT) begin
          cnt_q[m][x] <= cnt_q[m][x] + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          over_q[m][x] <= 1'b0;
        end else if (state_q == HS_HOLD) begin
          over_q[m][x] <= (cnt_q[m][x] > threshold);
        end
      end
    end
  end

  // Scan of the flags: one lane per cycle; a summary mark takes the cycle and holds the scan.
  assign take_sum  = sum_valid && (sum_margin < min_margin);
  assign scan_step = (state_q == HS_SCAN) && !take_sum;
  assign take_scan = scan_step && scan_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_q      <= '0;
      scan_mod_q  <= '0;
      scan_lane_q <= '0;
    end else if (state_q == HS_FLAGS) begin
      scan_q      <= NL'(over_q);
      scan_mod_q  <= '0;
      scan_lane_q <= '0;
    end else if (scan_step) begin
      scan_q <= scan_q >> 1;
      if (int'(scan_lane_q) == P - 1) begin
        scan_lane_q <= '0;
        scan_mod_q  <= scan_mod_q + 1'b1;
      end else begin
        scan_lane_q <= scan_lane_q + 1'b1;
      end
    end
  end

  // Marks: the lane of the summary or of the scan, decoded per lane
  logic                     mark_valid;
  logic [ MOD_W-1:0]        mark_mod;
  logic [LANE_W-1:0]        mark_lane;
  logic [    NM-1:0][P-1:0] mark_hot;
  logic [    NM-1:0][P-1:0] deg_q;
  logic                     new_q;
  logic                     captured_q;
  logic [ MOD_W-1:0]        first_mod_q;
  logic [LANE_W-1:0]        first_lane_q;

  assign mark_valid = take_sum || take_scan;
  assign mark_mod   = take_sum ? sum_module : scan_mod_q;
  assign mark_lane  = take_sum ? sum_lane : scan_lane_q;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        mark_hot[m][x] = mark_valid && (int'(mark_mod) == m) && (int'(mark_lane) == x);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deg_q        <= '0;
      new_q        <= 1'b0;
      captured_q   <= 1'b0;
      first_mod_q  <= '0;
      first_lane_q <= '0;
    end else begin
      deg_q <= clear ? mark_hot : (deg_q | mark_hot);
      new_q <= ((mark_hot & ~deg_q) != '0) || (clear && mark_valid);
      if (mark_valid && (clear || !captured_q)) begin
        captured_q   <= 1'b1;
        first_mod_q  <= mark_mod;
        first_lane_q <= mark_lane;
      end else if (clear) begin
        captured_q <= 1'b0;
      end
    end
  end

  assign degraded_lanes = deg_q;
  assign degraded       = captured_q;
  assign deg_module     = first_mod_q;
  assign deg_lane       = first_lane_q;
  assign lane_degraded  = new_q;

endmodule
