// dnb_lsm_pm_sva: bound checker of the power-management entry of the adapter link state manager.
//
// Checks (chapter "Die-to-die adapter", TR13, "PM entry ordering" and "PM entry abort"): LM_PM_REQ
//   and LM_PM_ACK leave only with the retry buffer empty and every received flit acknowledged;
//   the RDI state request is L1 or L2 only with the retry buffer empty; a die in PM_DRAIN or
//   PM_REMOTE holds its FDI transmit side (tx_hold). Per handshake (from an LM_PM_REQ sent or
//   taken): the die answers once (LM_PM_ACK or LM_PM_NAK, never both), enters PM_ENTER only with
//   an LM_PM_ACK sent and one received, leaves PM_ENTER only for the power state, RETRAIN or
//   LINKERROR (no abort after the handshake completed), returns from PM_DRAIN to RUN only on a
//   timeout or with traffic at the FDI, and both dies reach the same outcome (dnb_adapter_sva_pkg).
//   Counts the cycles spent in PM_DRAIN or PM_REMOTE while not drained: with +PM_EXPECT_DRAIN_WAIT
//   a die that sent LM_PM_REQ and never waited fails at the end.
// Coverage: the PM phases and their transitions (cover properties, and a covergroup of the phase
//   with the phase before each change), aborts in each PM phase. Publishes the phase per die.
module dnb_lsm_pm_sva (
    input logic                          clk,
    input logic                          rst_n,
    input dnb_lsm_pkg::lsm_phase_e       phase,
    input logic                          snd,
    input logic                    [7:0] snd_code,
    input logic                          act_pop,
    input logic                    [7:0] head_code,
    input logic                          fdi_lp_valid,
    input logic                          lsm_expired,
    input logic                          pm_abort,
    input logic                          retry_empty,
    input logic                          rx_all_acked,
    input dnb_pkg::rdi_req_e             lp_state_req,
    input logic                          tx_hold
);

  import dnb_lsm_pkg::*;

  logic drained;
  assign drained = retry_empty && rx_all_acked;

  a_pm_req_drained :
  assert property (@(posedge clk)
                   disable iff (!rst_n) (snd && (snd_code == dnb_phy_pkg::LM_PM_REQ)) |-> drained);

  a_pm_ack_drained :
  assert property (@(posedge clk)
                   disable iff (!rst_n) (snd && (snd_code == dnb_phy_pkg::LM_PM_ACK)) |-> drained);

  // lp_state_req is decoded from the LSM's state registers, which Verilator may turn into a
  // constant table indexed by them; the copy kept by the public_flat_rd pragma is sampled
  // instead of that whole table. The copy is continuous, so its sampled value is the same.
  dnb_pkg::rdi_req_e lp_state_req_s  /* verilator public_flat_rd */;
  assign lp_state_req_s = lp_state_req;

  a_pm_rdi_req_drained :
  assert property (@(posedge clk)
                   disable iff (!rst_n) ((lp_state_req_s == dnb_pkg::RDI_REQ_L1) ||
                                         (lp_state_req_s == dnb_pkg::RDI_REQ_L2)) |-> retry_empty);

  a_pm_drain_holds_tx :
  assert property (@(posedge clk) disable
                   iff (!rst_n) ((phase == PH_PM_DRAIN) || (phase == PH_PM_REMOTE)) |-> tx_hold);

  // -------------------------------------------------------------------------------------------
  // PM handshake: one answer per die, entry only with both answers LM_PM_ACK, no abort after it
  // -------------------------------------------------------------------------------------------

  logic       sent_req;
  logic       sent_ack;
  logic       sent_nak;
  logic       took_req;
  logic       took_ack;
  logic       took_nak;
  logic       in_hs_q;
  logic       ack_sent_q;
  logic       nak_sent_q;
  logic       ack_took_q;
  logic       hs_start;
  logic       pm_phase;
  lsm_phase_e phase_q;
  logic       expired_q;
  int         die_idx;
  int         pm_entered = 0;
  int         pm_returned = 0;
  int         pm_aborts = 0;
  int         aborts_drain = 0;
  int         aborts_wait = 0;
  int         aborts_remote = 0;

  assign sent_req = snd && (snd_code == dnb_phy_pkg::LM_PM_REQ);
  assign sent_ack = snd && (snd_code == dnb_phy_pkg::LM_PM_ACK);
  assign sent_nak = snd && (snd_code == dnb_phy_pkg::LM_PM_NAK);
  assign took_req = act_pop && (head_code == dnb_phy_pkg::LM_PM_REQ);
  assign took_ack = act_pop && (head_code == dnb_phy_pkg::LM_PM_ACK);
  assign took_nak = act_pop && (head_code == dnb_phy_pkg::LM_PM_NAK);
  assign hs_start = !in_hs_q && (sent_req || took_req);
  assign pm_phase = (phase == PH_PM_DRAIN) || (phase == PH_PM_WAIT) || (phase == PH_PM_REMOTE);

  initial die_idx = dnb_adapter_sva_pkg::die_of($sformatf("%m"));

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_hs_q    <= 1'b0;
      ack_sent_q <= 1'b0;
      nak_sent_q <= 1'b0;
      ack_took_q <= 1'b0;
      phase_q    <= PH_IDLE;
      expired_q  <= 1'b0;
    end else begin
      phase_q   <= phase;
      expired_q <= lsm_expired;
      if (in_hs_q || hs_start) begin
        if ((ack_sent_q || nak_sent_q) && (sent_ack || sent_nak)) begin
          $error("%m: a second answer (%s) in one PM handshake", sent_ack ? "ACK" : "NAK");
        end
        if (sent_ack && sent_nak) $error("%m: LM_PM_ACK and LM_PM_NAK in one cycle");
        ack_sent_q <= ack_sent_q || sent_ack;
        nak_sent_q <= nak_sent_q || sent_nak;
        ack_took_q <= ack_took_q || took_ack;
        in_hs_q    <= 1'b1;
      end
      if (phase != phase_q && phase == PH_PM_ENTER && !(ack_sent_q && ack_took_q)) begin
        $error("%m: PM_ENTER without an LM_PM_ACK sent and one received");
      end
      // The handshake ends when the phase leaves the PM phases.
      if (in_hs_q && phase != phase_q && !pm_phase) begin
        int o;
        // A handshake ended by the timeout may be unknown to the partner (a lost message): the
        // comparison stops there.
        o = expired_q ? 2 : (phase == PH_RUN) ? 0 : (phase == PH_PM_ENTER) ? 1 : 2;
        if (!dnb_adapter_sva_pkg::pm_outcome_record(die_idx, o)) begin
          $error("%m: PM handshake %0d ended in %s here and the other way on the partner",
                 dnb_adapter_sva_pkg::pm_outcomes[die_idx] - 1, (o == 1) ? "entry" : "ACTIVE.RUN");
        end
        if (o == 1) pm_entered++;
        else if (o == 0) pm_returned++;
        // A request sent or taken in the first cycle back in RUN starts the next handshake.
        in_hs_q    <= sent_req || took_req;
        ack_sent_q <= 1'b0;
        nak_sent_q <= 1'b0;
        ack_took_q <= 1'b0;
      end
      if (pm_abort === 1'b1) begin
        pm_aborts++;
        if (phase_q == PH_PM_DRAIN) begin
          aborts_drain++;
          dnb_adapter_sva_pkg::count_pm_abort(die_idx, 0);
        end else if (phase_q == PH_PM_WAIT) begin
          aborts_wait++;
          dnb_adapter_sva_pkg::count_pm_abort(die_idx, 1);
        end else begin
          aborts_remote++;
          dnb_adapter_sva_pkg::count_pm_abort(die_idx, 2);
        end
      end
    end
    dnb_adapter_sva_pkg::set_lsm_phase(die_idx, (rst_n === 1'b1) ? int'(phase) : 0);
  end

  // Once the handshake has completed, the entry goes on to the power state (or a retrain or link
  // error abandons it): never back to ACTIVE.RUN.
  a_pm_enter_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (phase == PH_PM_ENTER) ##1 (
                   phase != PH_PM_ENTER) |-> ((phase == PH_L1_IDLE) || (phase == PH_L2_IDLE) ||
                                              (phase == PH_RETRAIN) || (phase == PH_LINKERROR)));

  // An entry is left early only for traffic at the FDI (abort) or on the handshake timeout.
  a_pm_drain_leave :
  assert property (
      @(posedge clk) disable iff (!rst_n) (phase == PH_PM_DRAIN) ##1 (phase == PH_RUN) |-> ($past(
      fdi_lp_valid
  ) || $past(
      lsm_expired
  )));

  // The abort event comes only from the phases before the handshake completed.
  a_pm_abort_phase :
  assert
      property (@(posedge clk) disable iff (!rst_n) pm_abort |->
                ((phase_q == PH_PM_DRAIN) || (phase_q == PH_PM_WAIT) || (phase_q == PH_PM_REMOTE)));

  // An abort answer goes out only before this die has answered LM_PM_ACK.
  a_pm_nak_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (sent_nak && in_hs_q) |-> !ack_sent_q);

  // -------------------------------------------------------------------------------------------
  // Drain waits
  // -------------------------------------------------------------------------------------------

  longint drain_wait_cycles = 0;
  int     pm_req_sent = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (((phase == PH_PM_DRAIN) || (phase == PH_PM_REMOTE)) && !drained) drain_wait_cycles++;
      if (snd && (snd_code == dnb_phy_pkg::LM_PM_REQ)) pm_req_sent++;
    end
  end

  final begin
    if (pm_req_sent != 0) begin
      $display("PM checker %m: %0d LM_PM_REQ sent, %0d cycles waited for the drain", pm_req_sent,
               drain_wait_cycles);
    end
    if (pm_entered + pm_returned + pm_aborts != 0) begin
      $display("PM checker %m: handshakes %0d entered, %0d back to RUN; aborts %0d %s", pm_entered,
               pm_returned, pm_aborts, $sformatf("(PM_DRAIN %0d, PM_WAIT %0d, PM_REMOTE %0d)",
                                                 aborts_drain, aborts_wait, aborts_remote));
    end
    if (pm_req_sent != 0) begin
      if ($test$plusargs("PM_EXPECT_DRAIN_WAIT") && drain_wait_cycles == 0) begin
        $error("%m: PM entry never waited for unacknowledged flits");
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Coverage
  // -------------------------------------------------------------------------------------------

  c_run_to_drain :
  cover property (@(posedge clk) disable iff (!rst_n) (phase == PH_RUN) ##1 (phase == PH_PM_DRAIN));
  c_drain_waits :
  cover property (@(posedge clk) disable iff (!rst_n) (phase == PH_PM_DRAIN) && !drained);
  c_wait_to_enter :
  cover property (
      @(posedge clk) disable iff (!rst_n) (phase == PH_PM_WAIT) ##1 (phase == PH_PM_ENTER));
  c_remote_to_wait :
  cover property (
      @(posedge clk) disable iff (!rst_n) (phase == PH_PM_REMOTE) ##1 (phase == PH_PM_WAIT));
  c_abort_drain :
  cover property (@(posedge clk) disable iff (!rst_n) pm_abort && (phase_q == PH_PM_DRAIN));
  c_abort_wait :
  cover property (@(posedge clk) disable iff (!rst_n) pm_abort && (phase_q == PH_PM_WAIT));
  c_abort_remote :
  cover property (@(posedge clk) disable iff (!rst_n) pm_abort && (phase_q == PH_PM_REMOTE));
  c_enter_l1 :
  cover property (
      @(posedge clk) disable iff (!rst_n) (phase == PH_PM_ENTER) ##1 (phase == PH_L1_IDLE));
  c_enter_l2 :
  cover property (
      @(posedge clk) disable iff (!rst_n) (phase == PH_PM_ENTER) ##1 (phase == PH_L2_IDLE));
  c_l1_exit :
  cover property (@(posedge clk) disable iff (!rst_n) (phase == PH_L1_WAKE) ##1 (phase == PH_RUN));
  c_l2_exit :
  cover property (
      @(posedge clk) disable iff (!rst_n) (phase == PH_L2_ACTIVATE) ##1 (phase == PH_RUN));

  // The phase before the last change. Sampled in the clocked block below, before the edge's
  // update: at the edge after a change, phase holds the new phase and prev_phase still the one it
  // left (a covergroup clocked by the same edge would read prev_phase after its update and see
  // the new phase on both sides).
  lsm_phase_e prev_phase;

  covergroup cg_pm with function sample (lsm_phase_e from_phase, lsm_phase_e to_phase);
    option.per_instance = 1;
    cp_from: coverpoint from_phase {
      bins run = {PH_RUN};
      bins drain = {PH_PM_DRAIN};
      bins wait_ack = {PH_PM_WAIT};
      bins remote = {PH_PM_REMOTE};
      bins enter = {PH_PM_ENTER};
      bins l1_idle = {PH_L1_IDLE};
      bins l1_wake = {PH_L1_WAKE};
      bins l2_idle = {PH_L2_IDLE};
      bins l2_wake = {PH_L2_WAKE};
      bins l2_activate = {PH_L2_ACTIVATE};
      bins other = default;
    }
    cp_to: coverpoint to_phase {
      bins run = {PH_RUN};
      bins drain = {PH_PM_DRAIN};
      bins wait_ack = {PH_PM_WAIT};
      bins remote = {PH_PM_REMOTE};
      bins enter = {PH_PM_ENTER};
      bins l1_idle = {PH_L1_IDLE};
      bins l1_wake = {PH_L1_WAKE};
      bins l2_idle = {PH_L2_IDLE};
      bins l2_wake = {PH_L2_WAKE};
      bins l2_activate = {PH_L2_ACTIVATE};
      bins other = default;
    }
    x_transition: cross cp_from, cp_to;
  endgroup

  cg_pm u_cg_pm = new();

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      prev_phase <= PH_IDLE;
    end else if (phase != prev_phase) begin
      u_cg_pm.sample(prev_phase, phase);
      prev_phase <= phase;
    end
  end

endmodule

bind dnb_lsm_pm dnb_lsm_pm_sva u_lsm_pm_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (st.phase),
    .snd         (st.act.snd),
    .snd_code    (st.snd_code),
    .act_pop     (st.act.pop),
    .head_code   (st.head_code),
    .fdi_lp_valid(fdi_lp_valid),
    .lsm_expired (st.lsm_expired),
    .pm_abort    (pm_abort_q),
    .retry_empty (retry_empty),
    .rx_all_acked(rx_all_acked),
    .lp_state_req(st.lp_state_req),
    .tx_hold     (st.tx_hold)
);
