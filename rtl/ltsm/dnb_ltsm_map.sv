// dnb_ltsm_map: lane maps of both directions as the LTSM drives them to the logical PHY.
//
// Function: holds the receive map (rx_fail, rx_half_upper), the transmit map (tx_fail,
//   tx_half_upper, tx_reversed), the common width and the active modules. The maps follow from
//   the repair records (chapter "Link training state machine", "Repair records and verdicts"): the
//   receive map from the local records, the transmit map from the partner's records. A build
//   loads the records and sets one mask bit per listed lane and per cycle (8 cycles, no wide
//   decode); apply builds from the current records, restore from the hard copies kept at
//   MBINIT.REPAIRMB (save_hard). The active modules follow module_mask (the negotiated modules
//   less those a module failover excluded) at the end of every build and on load_active (the
//   rejoin at RETRAIN entry). ready is 1 when no build runs and MAP_SETTLE_CYCLES have passed
//   since the last change. The half selects are 0 at the base width (the region starts at lane 0).
// Latency: a build takes REC_LANES + 1 cycles; ready follows MAP_SETTLE_CYCLES later.
// Handshakes: none; clear, set_base, apply, restore and load_active are one-cycle pulses, at most
//   one at a time.
module dnb_ltsm_map #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                                     clk,
    input  logic                                                                     rst_n,
    // Control
    input  logic                                                                     clear,
    input  logic                                                                     set_base,
    input  logic                                                                     apply,
    input  logic                                                                     restore,
    input  logic                                                                     save_hard,
    input  logic                                                                     load_active,
    input  dnb_pkg::width_e                                                          apply_width,
    // Negotiated parameters and records
    input  dnb_pkg::width_e                                                          base_width,
    input  logic                     [CFG.num_modules-1:0]                           module_mask,
    input  logic                     [CFG.num_modules-1:0]                           peer_reversed,
    input  dnb_phy_pkg::repair_rec_t [CFG.num_modules-1:0]                           rec_local,
    input  dnb_phy_pkg::repair_rec_t [CFG.num_modules-1:0]                           rec_peer,
    // Maps to the logical PHY
    output logic                     [CFG.num_modules-1:0][CFG.lanes+CFG.spares-1:0] rx_fail,
    output logic                     [CFG.num_modules-1:0]                           rx_half_upper,
    output logic                     [CFG.num_modules-1:0][CFG.lanes+CFG.spares-1:0] tx_fail,
    output logic                     [CFG.num_modules-1:0]                           tx_half_upper,
    output logic                     [CFG.num_modules-1:0]                           tx_reversed,
    output dnb_pkg::width_e                                                          width,
    output logic                     [CFG.num_modules-1:0]                           module_active,
    // Status
    output logic                                                                     ready,
    output dnb_phy_pkg::repair_rec_t [CFG.num_modules-1:0]                           rx_rec
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;

  localparam int NM = CFG.num_modules;
  localparam int NP = CFG.lanes + CFG.spares;
  localparam int SETTLE_W = $clog2(MAP_SETTLE_CYCLES + 1);
  localparam int IDX_W = $clog2(REC_LANES + 1);
  localparam logic [IDX_W-1:0] LAST = IDX_W'(REC_LANES - 1);

  if (NM < 1 || NM > 4) begin : g_bad_modules
    $error("dnb_ltsm_map: num_modules outside 1..4");
  end

  // Records of the map being built or in use, and the hard copies (datapath, loaded by a build).
  repair_rec_t [      NM-1:0]         rx_app_q;
  repair_rec_t [      NM-1:0]         tx_app_q;
  repair_rec_t [      NM-1:0]         rx_hard_q;
  repair_rec_t [      NM-1:0]         tx_hard_q;
  width_e                             width_hard_q;

  logic                               build_q;
  logic        [   IDX_W-1:0]         idx_q;
  logic        [SETTLE_W-1:0]         settle_q;
  logic        [      NM-1:0][NP-1:0] rx_fail_q;
  logic        [      NM-1:0][NP-1:0] tx_fail_q;
  logic        [      NM-1:0]         rx_half_q;
  logic        [      NM-1:0]         tx_half_q;
  logic        [      NM-1:0]         tx_reversed_q;
  width_e                             width_q;
  logic        [      NM-1:0]         active_q;
  logic                               start;
  width_e                             start_width;
  logic                               build_last;

  assign start       = apply || restore;
  assign start_width = restore ? width_hard_q : apply_width;
  assign build_last  = build_q && (idx_q == LAST);

  always_ff @(posedge clk) begin
    if (apply) begin
      rx_app_q <= rec_local;
      tx_app_q <= rec_peer;
    end else if (restore) begin
      rx_app_q <= rx_hard_q;
      tx_app_q <= tx_hard_q;
    end
    if (apply && save_hard) begin
      rx_hard_q    <= rec_local;
      tx_hard_q    <= rec_peer;
      width_hard_q <= apply_width;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      build_q       <= 1'b0;
      idx_q         <= '0;
      settle_q      <= SETTLE_W'(MAP_SETTLE_CYCLES);
      rx_fail_q     <= '0;
      tx_fail_q     <= '0;
      rx_half_q     <= '0;
      tx_half_q     <= '0;
      tx_reversed_q <= '0;
      width_q       <= WIDTH_FULL;
      active_q      <= '1;
    end else if (set_base) begin
      width_q  <= base_width;
      active_q <= module_mask;
      settle_q <= SETTLE_W'(MAP_SETTLE_CYCLES);
    end else if (start) begin
      build_q   <= 1'b1;
      idx_q     <= '0;
      rx_fail_q <= '0;
      tx_fail_q <= '0;
      width_q   <= start_width;
      if (apply) tx_reversed_q <= peer_reversed;
      for (int m = 0; m < NM; m++) begin
        rx_half_q[m] <= (start_width != base_width) &&
            (restore ? rx_hard_q[m].half_upper : rec_local[m].half_upper);
        tx_half_q[m] <= (start_width != base_width) &&
            (restore ? tx_hard_q[m].half_upper : rec_peer[m].half_upper);
      end
    end else if (build_q) begin
      // One listed lane per record and cycle; indices outside the module are ignored.
      for (int m = 0; m < NM; m++) begin
        for (int a = 0; a < NP; a++) begin
          if ((rx_app_q[m].count > idx_q) &&
              (rx_app_q[m].lane[idx_q[2:0]] == PHY_LANE_IDX_W'(unsigned'(a)))) begin
            rx_fail_q[m][a] <= module_mask[m];
          end
          if ((tx_app_q[m].count > idx_q) &&
              (tx_app_q[m].lane[idx_q[2:0]] == PHY_LANE_IDX_W'(unsigned'(a)))) begin
            tx_fail_q[m][a] <= module_mask[m];
          end
        end
      end
      idx_q    <= idx_q + 1'b1;
      build_q  <= !build_last;
      settle_q <= SETTLE_W'(MAP_SETTLE_CYCLES);
      if (build_last) active_q <= module_mask;
    end else if (load_active) begin
      active_q <= module_mask;
      settle_q <= SETTLE_W'(MAP_SETTLE_CYCLES);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign rx_fail       = rx_fail_q;
  assign tx_fail       = tx_fail_q;
  assign rx_half_upper = rx_half_q;
  assign tx_half_upper = tx_half_q;
  assign tx_reversed   = tx_reversed_q;
  assign width         = width_q;
  assign module_active = active_q;
  assign ready         = !build_q && (settle_q == '0) && !start && !load_active;
  assign rx_rec        = rx_app_q;

endmodule
