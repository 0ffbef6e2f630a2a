// dnb_ltsm_drive: registered outputs of the LTSM to the logical PHY, the RDI, the AFE, the
// sideband controller and the register block.
//
// Function: decodes the state into the columns of the state table of chapter "Link training
//   state machine": transmit pattern, compare mode, scr_init, framing, tx_data_en (ACTIVE until the
//   adapter acknowledged the stall), pl_stall_req (from the stall request until ACTIVE is left),
//   pl_state_sts (RETRAIN from a retrain or an L2 exit until ACTIVE), the mainband power of the
//   active modules, and the equalization presets (RATE_GT2 at MBINIT.CAL entry, the current rate at
//   MBTRAIN.DATATRAIN entry). At ACTIVE entry it captures pl_rate, pl_width, pl_modules and the
//   link and repair status. It forms the events (a partner restart counts as partner_reset in
//   ACTIVE, L1 and L2) and the error report (a train error of the state machine first, a stale
//   message beside it counted in its further errors, else a stale-message report).
// Latency: PHY and RDI controls are registered from the next state, so they change with the
//   state register; AFE controls follow the state register by one cycle.
// Handshakes: none.
module dnb_ltsm_drive #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // State machine
    input dnb_phy_pkg::ltsm_state_e state,
    input dnb_phy_pkg::ltsm_state_e state_next,
    input logic state_change,
    input logic retrain_path_next,
    input dnb_ltsm_pkg::act_phase_e act_phase_next,
    input logic prbs_next,
    input logic [dnb_phy_pkg::ATTEMPT_W-1:0] attempt,
    input logic sb_up,
    input logic train_error,
    input dnb_phy_pkg::ltsm_state_e trainerror_state,
    input dnb_reg_pkg::err_report_t fail_report,
    // Sideband controller: the partner restarted (its reset notice or SBINIT), a pulse
    input logic sb_partner_restart,
    // Stale message discarded
    input logic stale,
    input logic [dnb_phy_pkg::ATTEMPT_W-1:0] stale_attempt,
    // Map, rate and status sources
    input dnb_pkg::rate_e rate,
    input dnb_pkg::width_e width,
    input logic [CFG.num_modules-1:0] module_active,
    input logic [CFG.num_modules-1:0] power_mask,  // active, or rejoining after a failover
    input logic [CFG.num_modules-1:0] reversed,
    input logic [CFG.num_modules-1:0][dnb_reg_pkg::SPARE_CNT_W-1:0] repaired,
    input dnb_reg_pkg::repair_entry_t [CFG.num_modules-1:0][dnb_reg_pkg::MAX_SPARES-1:0] repair_map,
    input dnb_reg_pkg::partner_phy_cap_t partner_cap,
    input dnb_reg_pkg::ctrl_eq_t eq_ctrl,
    // Logical PHY controls
    output dnb_phy_pkg::train_pattern_e tx_pattern,
    output logic tx_data_en,
    output logic rx_frame_en,
    output dnb_phy_pkg::cmp_mode_e cmp_mode,
    output logic scr_init,
    // RDI state
    output dnb_pkg::rdi_sts_e pl_state_sts,
    output logic pl_stall_req,
    output dnb_pkg::rate_e pl_rate,
    output dnb_pkg::width_e pl_width,
    output logic [3:0] pl_modules,
    // AFE and sideband controls
    output logic [CFG.num_modules*2-1:0] afe_mb_power,
    output logic [CFG.num_modules*4-1:0] afe_tx_eq_preset,
    output logic [CFG.num_modules*4-1:0] afe_rx_eq_preset,
    output logic sbinit_active,
    // Register block
    output dnb_reg_pkg::status_phy_t phy_status,
    output dnb_reg_pkg::ev_phy_t phy_events,
    output dnb_reg_pkg::err_report_t err_report
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;
  import dnb_reg_pkg::err_report_t;

  localparam int NM = CFG.num_modules;
  localparam logic [LCNT_W-1:0] N = LCNT_W'(CFG.lanes);

  // ---------------------------------------------------------------------------------------------
  // Logical PHY and RDI controls, registered from the next state
  // ---------------------------------------------------------------------------------------------

  train_pattern_e tx_pattern_q;
  logic           tx_data_en_q;
  logic           rx_frame_en_q;
  cmp_mode_e      cmp_mode_q;
  logic           scr_init_q;
  rdi_sts_e       sts_q;
  logic           stall_q;
  rdi_sts_e       sts_d;

  always_comb begin
    if (state_next == LTSM_ACTIVE) sts_d = RDI_STS_ACTIVE;
    else if (state_next == LTSM_L1) sts_d = RDI_STS_L1;
    else if (state_next == LTSM_L2) sts_d = RDI_STS_L2;
    else if (state_next == LTSM_TRAINERROR) sts_d = RDI_STS_LINKERROR;
    else sts_d = retrain_path_next ? RDI_STS_RETRAIN : RDI_STS_RESET;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_pattern_q  <= PAT_QUIET;
      tx_data_en_q  <= 1'b0;
      rx_frame_en_q <= 1'b0;
      cmp_mode_q    <= CMP_NONE;
      scr_init_q    <= 1'b1;
      sts_q         <= RDI_STS_RESET;
      stall_q       <= 1'b0;
    end else begin
      tx_pattern_q  <= state_pattern(state_next, prbs_next);
      // Data flows until the adapter acknowledged the stall (phase PM or ACTIVE left).
      tx_data_en_q  <= (state_next == LTSM_ACTIVE) && (act_phase_next != ACT_PM);
      rx_frame_en_q <= (state_next == LTSM_LINKINIT) || (state_next == LTSM_ACTIVE);
      cmp_mode_q    <= state_cmp_mode(state_next);
      scr_init_q    <= state_scr_init(state_next);
      sts_q         <= sts_d;
      stall_q       <= (state_next == LTSM_ACTIVE) && (act_phase_next != ACT_RUN);
    end
  end

  assign tx_pattern   = tx_pattern_q;
  assign tx_data_en   = tx_data_en_q;
  assign rx_frame_en  = rx_frame_en_q;
  assign cmp_mode     = cmp_mode_q;
  assign scr_init     = scr_init_q;
  assign pl_state_sts = sts_q;
  assign pl_stall_req = stall_q;

  // ---------------------------------------------------------------------------------------------
  // Negotiated values seen by the adapter, and the link status, captured at ACTIVE entry
  // ---------------------------------------------------------------------------------------------

  logic active_entry;
  rate_e pl_rate_q;
  width_e pl_width_q;
  logic [3:0] pl_modules_q;
  logic [LCNT_W-1:0] lanes_q;
  logic [NM-1:0][dnb_reg_pkg::SPARE_CNT_W-1:0] repaired_q;
  dnb_reg_pkg::repair_entry_t [NM-1:0][dnb_reg_pkg::MAX_SPARES-1:0] repair_map_q;

  assign active_entry = state_change && (state_next == LTSM_ACTIVE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pl_rate_q    <= RATE_GT2;
      pl_width_q   <= WIDTH_FULL;
      pl_modules_q <= '0;
      lanes_q      <= '0;
      repaired_q   <= '0;
      repair_map_q <= '0;
    end else if (active_entry) begin
      pl_rate_q    <= rate;
      pl_width_q   <= width;
      pl_modules_q <= 4'(module_active);
      lanes_q      <= N >> 2'(width);
      repaired_q   <= repaired;
      repair_map_q <= repair_map;
    end
  end

  assign pl_rate    = pl_rate_q;
  assign pl_width   = pl_width_q;
  assign pl_modules = pl_modules_q;

  always_comb begin
    phy_status                  = '0;
    phy_status.ltsm_state       = LTSM_STATE_W'(state);
    phy_status.sb_up            = sb_up;
    phy_status.rate             = pl_rate_q;
    phy_status.width            = pl_width_q;
    phy_status.module_mask      = pl_modules_q;
    phy_status.active_lanes     = lanes_q;
    phy_status.attempt          = attempt;
    phy_status.reversed         = 4'(reversed);
    phy_status.trainerror_state = LTSM_STATE_W'(trainerror_state);
    for (int m = 0; m < NM; m++) begin
      phy_status.repaired[m]   = repaired_q[m];
      phy_status.repair_map[m] = repair_map_q[m];
    end
    // The selected lane's error counter is the logical PHY receiver's; the top level fills it.
    phy_status.lane_err_count = '0;
    phy_status.partner        = partner_cap;
  end

  // ---------------------------------------------------------------------------------------------
  // AFE controls and the sideband SBINIT request, registered from the state
  // ---------------------------------------------------------------------------------------------

  logic  [NM*2-1:0] power_q;
  logic  [NM*4-1:0] tx_eq_q;
  logic  [NM*4-1:0] rx_eq_q;
  logic             sb_init_q;
  logic             eq_load;
  rate_e            eq_rate;

  assign eq_load = state_change &&
      ((state_next == LTSM_MBINIT_CAL) || (state_next == LTSM_MBTRAIN_DATATRAIN));
  assign eq_rate = (state_next == LTSM_MBINIT_CAL) ? RATE_GT2 : rate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_q   <= '0;
      tx_eq_q   <= '0;
      rx_eq_q   <= '0;
      sb_init_q <= 1'b0;
    end else begin
      sb_init_q <= (state == LTSM_SBINIT);
      for (int m = 0; m < NM; m++) begin
        if (!power_mask[m]) power_q[2*m+:2] <= MB_OFF;
        else if (state == LTSM_L1) power_q[2*m+:2] <= MB_STANDBY;
        else if (state_mb_on(state)) power_q[2*m+:2] <= MB_ON;
        else power_q[2*m+:2] <= MB_OFF;
        if (eq_load && (eq_rate != RATE_RSVD)) begin
          tx_eq_q[4*m+:4] <= eq_ctrl.tx_preset[m][eq_rate];
          rx_eq_q[4*m+:4] <= eq_ctrl.rx_preset[m][eq_rate];
        end
      end
    end
  end

  assign afe_mb_power     = power_q;
  assign afe_tx_eq_preset = tx_eq_q;
  assign afe_rx_eq_preset = rx_eq_q;
  assign sbinit_active    = sb_init_q;

  // ---------------------------------------------------------------------------------------------
  // Events and the error report
  // ---------------------------------------------------------------------------------------------

  dnb_reg_pkg::ev_phy_t ev_q;
  err_report_t          err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q  <= '0;
      err_q <= '0;
    end else begin
      ev_q.framing_error <= 1'b0;  // the logical PHY receiver's event; the top level adds it
      ev_q.retrain <= state_change && (state_next == LTSM_RETRAIN);
      ev_q.train_error <= train_error;
      ev_q.stale_msg <= stale;
      ev_q.partner_reset <= sb_partner_restart &&
          ((state == LTSM_ACTIVE) || (state == LTSM_L1) || (state == LTSM_L2));
      // A stale message beside a train error counts in the report's further errors.
      if (fail_report.valid) begin
        err_q      <= fail_report;
        err_q.more <= dnb_reg_pkg::ERR_MORE_W'(stale);
      end else if (stale) begin
        err_q.valid       <= 1'b1;
        err_q.code        <= dnb_reg_pkg::ERR_SB_STALE;
        err_q.err_context <= {16'b0, attempt, stale_attempt};
        err_q.more        <= '0;
      end else begin
        err_q <= '0;
      end
    end
  end

  assign phy_events = ev_q;
  assign err_report = err_q;

  (* maybe_unused *) logic unused_eq;
  assign unused_eq = ^eq_ctrl;

endmodule
