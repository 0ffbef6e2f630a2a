// dnb_ltsm_failover: module failover of the link training state machine.
//
// Function: chapter "Link training state machine", section "Module failover". From the records of
//   both dies (MBINIT.REPAIRMB, MBTRAIN.DATATRAIN) it finds the active modules that cannot be
//   repaired (verdict WIDTH or SPEED in the local or the partner's record) and, when at least one
//   other active module works, the new active mask: the largest power-of-two count of working
//   modules, lowest first (failover verdict). It keeps the excluded modules (applied by the lane
//   map at its next build), the failed-over modules and their reasons for the registers, and
//   tries every negotiated module again at each RETRAIN (rejoin): the failed-over modules are
//   powered on at RETRAIN entry (power_mask, also the modules whose clock lock RETRAIN waits for)
//   and join the active mask in MBTRAIN.DATATRAIN once the pattern has left PAT_DATA (rejoin_load
//   reloads the map's active mask, rejoin_clear clears their failed-lane masks), so the map never
//   changes under data. It bounds the receive clock wait of RETRAIN by TMR_PLL_RELOCK
//   (lock_wait_over) and remembers the modules still unlocked at the RETRAIN exit (reason CLOCK).
// Latency: the verdict is combinational from the records; masks, reasons and the event are
//   registered at the transition.
// Handshakes: none; rejoin_load, rejoin_clear and failover_event are one-cycle pulses.
module dnb_ltsm_failover #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // State and transition
    input  dnb_phy_pkg::ltsm_state_e                                    state,
    input  dnb_phy_pkg::ltsm_state_e                                    state_next,
    input  logic                                                        state_change,
    // Negotiated and active modules, records of both dies, receive clock lock (synchronized)
    input  logic                        [     CFG.num_modules-1:0]      neg_mask,
    input  logic                        [     CFG.num_modules-1:0]      module_active,
    input  dnb_phy_pkg::repair_rec_t    [     CFG.num_modules-1:0]      rec_local,
    input  dnb_phy_pkg::repair_rec_t    [     CFG.num_modules-1:0]      rec_peer,
    input  logic                        [     CFG.num_modules-1:0]      rx_clk_lock,
    input  dnb_phy_pkg::train_pattern_e                                 tx_pattern_cur,
    // Receive clock wait of RETRAIN (TMR_PLL_RELOCK)
    input  logic                        [dnb_reg_pkg::TIMER_W-1:0]      lock_wait,
    output logic                                                        lock_wait_over,
    // Failover verdict and the mask the lane map applies at its next build
    output logic                                                        failover,
    output logic                        [     CFG.num_modules-1:0]      use_mask,
    // Rejoin: modules powered on, the map load and the failed-lane masks to clear
    output logic                        [     CFG.num_modules-1:0]      power_mask,
    output logic                                                        rejoin_load,
    output logic                        [     CFG.num_modules-1:0]      rejoin_clear,
    // Registers
    output logic                        [     CFG.num_modules-1:0]      failed_mask,
    output logic                        [     CFG.num_modules-1:0][3:0] reason,
    output logic                                                        failover_event
);

  import dnb_phy_pkg::*;
  import dnb_reg_pkg::failover_reason_e;
  import dnb_reg_pkg::FO_REASON_NONE;
  import dnb_reg_pkg::FO_REASON_LANES;
  import dnb_reg_pkg::FO_REASON_VALID;
  import dnb_reg_pkg::FO_REASON_CLOCK;
  import dnb_reg_pkg::TIMER_W;

  localparam int NM = CFG.num_modules;

  if (NM < 1 || NM > 4) begin : g_bad_modules
    $error("dnb_ltsm_failover: num_modules outside 1..4");
  end

  // ---------------------------------------------------------------------------------------------
  // Failover verdict (both dies compute it from the same exchanged records)
  // ---------------------------------------------------------------------------------------------

  logic [NM-1:0] bad_local;
  logic [NM-1:0] bad_peer;
  logic [NM-1:0] unrepairable;
  logic [NM-1:0] working;
  logic [NM-1:0] keep;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      bad_local[m] = module_active[m] && (rec_local[m].verdict >= VERDICT_WIDTH);
      bad_peer[m]  = module_active[m] && (rec_peer[m].verdict >= VERDICT_WIDTH);
    end
    unrepairable = bad_local | bad_peer;
    working      = module_active & ~unrepairable;
  end

  // The largest power-of-two count of working modules, the lowest ones first.
  always_comb begin
    int count;
    int taken;
    int limit;
    count = $countones(working);
    if (count >= 4) limit = 4;
    else if (count >= 2) limit = 2;
    else limit = count;
    keep  = '0;
    taken = 0;
    for (int m = 0; m < NM; m++) begin
      if (working[m] && (taken < limit)) begin
        keep[m] = 1'b1;
        taken   = taken + 1;
      end
    end
  end

  assign failover = dnb_ltsm_pkg::is_record_state(state) && (unrepairable != '0) && (working != '0);

  // ---------------------------------------------------------------------------------------------
  // Excluded and failed-over modules, reasons
  // ---------------------------------------------------------------------------------------------

  logic                           commit;
  logic                           training_start;
  logic                           retrain_entry;
  logic             [NM-1:0]      excl_q;
  logic             [NM-1:0]      failed_q;
  logic             [NM-1:0][3:0] reason_q;
  logic             [NM-1:0]      unlocked_q;
  logic                           pending_q;
  logic                           load;
  logic                           event_q;
  failover_reason_e [NM-1:0]      why;

  assign commit = state_change && failover && (state_next != LTSM_TRAINERROR);
  assign training_start = state_change &&
      ((state_next == LTSM_RESET) || (state_next == LTSM_MBINIT_PARAM));
  assign retrain_entry = state_change && (state_next == LTSM_RETRAIN);
  assign load = pending_q && (state == LTSM_MBTRAIN_DATATRAIN) && (tx_pattern_cur != PAT_DATA) &&
      !state_change;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      if (unlocked_q[m] && bad_local[m]) why[m] = FO_REASON_CLOCK;
      else if ((bad_local[m] && rec_local[m].valid_fail) ||
               (!bad_local[m] && rec_peer[m].valid_fail)) begin
        why[m] = FO_REASON_VALID;
      end else if (unrepairable[m]) why[m] = FO_REASON_LANES;
      else why[m] = FO_REASON_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excl_q    <= '0;
      failed_q  <= '0;
      reason_q  <= '0;
      pending_q <= 1'b0;
      event_q   <= 1'b0;
    end else begin
      event_q <= commit;
      if (training_start) pending_q <= 1'b0;
      else if (retrain_entry) pending_q <= (excl_q != '0);
      else if (load) pending_q <= 1'b0;
      if (training_start) begin
        excl_q   <= '0;
        failed_q <= '0;
        reason_q <= '0;
      end else if (retrain_entry) begin
        excl_q   <= '0;
        failed_q <= '0;
      end else if (commit) begin
        excl_q   <= excl_q | (module_active & ~keep);
        failed_q <= failed_q | unrepairable;
        for (int m = 0; m < NM; m++) begin
          if (unrepairable[m]) reason_q[m] <= {!bad_local[m], why[m]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Receive clock wait of RETRAIN and the modules unlocked at its exit
  // ---------------------------------------------------------------------------------------------

  logic [TIMER_W-1:0] wait_q;
  logic               wait_run_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q     <= '0;
      wait_run_q <= 1'b0;
      unlocked_q <= '0;
    end else begin
      if (retrain_entry) begin
        wait_q     <= lock_wait;
        wait_run_q <= 1'b1;
      end else if (state_change) begin
        wait_run_q <= 1'b0;
      end else if (wait_run_q && (wait_q != '0)) begin
        wait_q <= wait_q - 1'b1;
      end
      if (state_change && (state == LTSM_RETRAIN)) unlocked_q <= power_mask & ~rx_clk_lock;
      else if (training_start) unlocked_q <= '0;
    end
  end

  assign lock_wait_over = wait_run_q && (wait_q == '0);
  assign use_mask       = neg_mask & ~excl_q;
  assign power_mask     = module_active | (pending_q ? use_mask : '0);
  assign rejoin_load    = load;
  assign rejoin_clear   = load ? (use_mask & ~module_active) : '0;
  assign failed_mask    = failed_q;
  assign reason         = reason_q;
  assign failover_event = event_q;

endmodule
