// dnb_lsm_pm_sva: bound checker of the power-management entry of the adapter link state manager.
//
// Checks (chapter "Die-to-die adapter", TR13 and "PM entry ordering"): LM_PM_REQ and LM_PM_ACK
//   leave only with the retry buffer empty and every received flit acknowledged; the RDI state
//   request is L1 or L2 only with the retry buffer empty; a die in PM_DRAIN or PM_REMOTE holds
//   its FDI transmit side (tx_hold). Counts the cycles a die spent in PM_DRAIN or PM_REMOTE while
//   not drained (a PM request that had to wait for acks): with the plusarg
//   +PM_EXPECT_DRAIN_WAIT, a die that sent LM_PM_REQ and never waited fails at the end.
// Coverage: the LSM's PM phases and their transitions (cover properties, and a covergroup of the
//   phase with the phase before each change).
// Attached with the bind at the end of this file.
module dnb_lsm_pm_sva (
    input logic                          clk,
    input logic                          rst_n,
    input dnb_lsm_pkg::lsm_phase_e       phase,
    input logic                          snd,
    input logic                    [7:0] snd_code,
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

  a_pm_rdi_req_drained :
  assert property (
      @(posedge clk) disable iff (!rst_n) ((lp_state_req == dnb_pkg::RDI_REQ_L1) ||
                                           (lp_state_req == dnb_pkg::RDI_REQ_L2)) |-> retry_empty);

  a_pm_drain_holds_tx :
  assert property (@(posedge clk) disable
                   iff (!rst_n) ((phase == PH_PM_DRAIN) || (phase == PH_PM_REMOTE)) |-> tx_hold);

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
  c_remote_to_enter :
  cover property (
      @(posedge clk) disable iff (!rst_n) (phase == PH_PM_REMOTE) ##1 (phase == PH_PM_ENTER));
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

  lsm_phase_e prev_phase;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) prev_phase <= PH_IDLE;
    else if (phase != prev_phase) prev_phase <= phase;
  end

  covergroup cg_pm @(posedge clk iff ((rst_n === 1'b1) && (phase != prev_phase)));
    option.per_instance = 1;
    cp_from: coverpoint prev_phase {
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
    cp_to: coverpoint phase {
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

endmodule

bind dnb_adapter_lsm dnb_lsm_pm_sva u_lsm_pm_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (phase_q),
    .snd         (snd),
    .snd_code    (snd_code),
    .retry_empty (retry_empty),
    .rx_all_acked(rx_all_acked),
    .lp_state_req(lp_state_req),
    .tx_hold     (tx_hold)
);
