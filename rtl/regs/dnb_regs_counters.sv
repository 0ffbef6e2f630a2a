// dnb_regs_counters: the saturating 32-bit link counters, the 64-bit free-running TIME
// counter and the CRC-threshold interrupt event.
//
// Function: each counter adds its event count of the cycle (ev, registered by the caller:
//   0..7 per cycle for the multi-count events, sums of two events for CNT_SB_STALE and
//   CNT_LINKDOWN_SLVERR) with one 33-bit add per counter per cycle; a carry out saturates at
//   0xFFFFFFFF. CNT_CTRL.CLEAR clears every counter: the clear pulse is delayed by one cycle so
//   that it meets the registered events of the cycle of the write, which are therefore not
//   counted. TIME counts lclk cycles in two 32-bit halves; the high half steps when the low half
//   wraps, from a flag registered one cycle ahead, so no carry runs through 64 bits. The CRC
//   threshold event fires when CNT_CRC_ERR steps from below CRC_ERR_THRESHOLD to at or above it
//   (threshold 0: never): both comparisons use the current threshold on the previous and the
//   current counter value, in parallel, registered.
// Latency: a counter shows an event of ev in the next cycle. crc_event is high in the cycle
//   after the one in which the counter shows the step that crosses the threshold.
// Handshakes: none.
module dnb_regs_counters (
    // lclk domain
    input logic clk,
    input logic rst_n,
    // Registered counter events and the clear command (CNT_CTRL.CLEAR, write cycle)
    input dnb_reg_pkg::events_t ev,
    // Margin and link-health events (registered by dnb_regs_margin): sweep ended, sweep aborted,
    // lanes marked degrading, retrain asked
    input logic [3:0] margin_ev,
    input logic cnt_clear,
    // CRC error threshold and its interrupt event
    input dnb_regs_pkg::word_t crc_threshold,
    output logic crc_event,
    // Counter values
    output logic [dnb_reg_pkg::NUM_COUNTERS-1:0][dnb_reg_pkg::CNT_W-1:0] count,
    output logic [dnb_reg_pkg::TIMESTAMP_W-1:0] time_now
);

  localparam int NC = dnb_reg_pkg::NUM_COUNTERS;
  localparam int CW = dnb_reg_pkg::CNT_W;
  localparam int INC_W = dnb_reg_pkg::EV_MULTI_W;
  localparam int HALF_W = dnb_reg_pkg::TIMESTAMP_W / 2;

  typedef logic [CW-1:0] cnt_t;
  typedef logic [INC_W-1:0] inc_t;

  // ---------------------------------------------------------------------------------------------
  // Increments per counter (index dnb_reg_pkg::cnt_idx_e)
  // ---------------------------------------------------------------------------------------------

  inc_t [NC-1:0] inc;

  always_comb begin
    inc = '0;
    inc[dnb_reg_pkg::CNT_FLIT_TX] = ev.adapter.flit_tx;
    inc[dnb_reg_pkg::CNT_FLIT_RX] = ev.adapter.flit_rx;
    inc[dnb_reg_pkg::CNT_CRC_ERR] = ev.adapter.crc_error;
    inc[dnb_reg_pkg::CNT_NAK_TX] = inc_t'(ev.adapter.nak_tx);
    inc[dnb_reg_pkg::CNT_NAK_RX] = inc_t'(ev.adapter.nak_rx);
    inc[dnb_reg_pkg::CNT_REPLAY] = inc_t'(ev.adapter.replay);
    inc[dnb_reg_pkg::CNT_ESCALATION] = inc_t'(ev.adapter.escalation);
    inc[dnb_reg_pkg::CNT_FRAMING_ERR] = inc_t'(ev.phy.framing_error);
    inc[dnb_reg_pkg::CNT_SB_CRC_DROP] = inc_t'(ev.sb.crc_drop);
    inc[dnb_reg_pkg::CNT_SB_STALE] = inc_t'(ev.phy.stale_msg) + inc_t'(ev.adapter.stale_msg);
    inc[dnb_reg_pkg::CNT_ID_DROP] = inc_t'(ev.proto.id_drop);
    inc[dnb_reg_pkg::CNT_MSG_ERR] = inc_t'(ev.proto.msg_error);
    inc[dnb_reg_pkg::CNT_CREDIT_ERR] = inc_t'(ev.proto.credit_error);
    inc[dnb_reg_pkg::CNT_RETRAIN] = inc_t'(ev.phy.retrain);
    inc[dnb_reg_pkg::CNT_LINKDOWN_SLVERR] = inc_t'(ev.proto.slverr_wr) + inc_t'(ev.proto.slverr_rd);
    inc[dnb_reg_pkg::CNT_AXI_RULE_ERR] = inc_t'(ev.proto.axi_rule_error);
    inc[dnb_reg_pkg::CNT_STREAM_DROP] = inc_t'(ev.proto.stream_drop);
    inc[dnb_reg_pkg::CNT_PM_ABORT] = inc_t'(ev.adapter.pm_abort);
    inc[dnb_reg_pkg::CNT_PM_RESEND] = inc_t'(ev.adapter.pm_resend);
    inc[dnb_reg_pkg::CNT_PARTNER_RESET] = inc_t'(ev.phy.partner_reset);
    inc[dnb_reg_pkg::CNT_MARGIN_SWEEP] = inc_t'(margin_ev[0]);
    inc[dnb_reg_pkg::CNT_MARGIN_ABORT] = inc_t'(margin_ev[1]);
    inc[dnb_reg_pkg::CNT_HEALTH_DEGRADE] = inc_t'(margin_ev[2]);
    inc[dnb_reg_pkg::CNT_HEALTH_RETRAIN] = inc_t'(margin_ev[3]);
    inc[dnb_reg_pkg::CNT_FEC_CORR_SYM] = inc_t'(ev.adapter.fec_corr_sym);
    inc[dnb_reg_pkg::CNT_FEC_CORR_FLIT] = inc_t'(ev.adapter.fec_corr_flit);
    inc[dnb_reg_pkg::CNT_FEC_UNCORR] = inc_t'(ev.adapter.fec_uncorr);
    inc[dnb_reg_pkg::CNT_MODULE_FAILOVER] = inc_t'(ev.phy.module_failover);
  end

  // ---------------------------------------------------------------------------------------------
  // Link counters
  // ---------------------------------------------------------------------------------------------

  logic          clear_q;
  cnt_t [NC-1:0] cnt_q;
  cnt_t [NC-1:0] cnt_d;

  always_comb begin
    logic [CW:0] sum;
    for (int i = 0; i < NC; i++) begin
      sum = {1'b0, cnt_q[i]} + (CW + 1)'(inc[i]);
      cnt_d[i] = sum[CW] ? dnb_reg_pkg::CNT_MAX : sum[CW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      cnt_q   <= '0;
    end else begin
      clear_q <= cnt_clear;
      cnt_q   <= clear_q ? '0 : cnt_d;
    end
  end

  assign count = cnt_q;

  // ---------------------------------------------------------------------------------------------
  // TIME
  // ---------------------------------------------------------------------------------------------

  localparam logic [HALF_W-1:0] LO_BEFORE_WRAP = {{(HALF_W - 1) {1'b1}}, 1'b0};

  logic [HALF_W-1:0] time_lo_q;
  logic [HALF_W-1:0] time_hi_q;
  logic              lo_wraps_q;  // time_lo_q is all ones: the next step wraps it

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_lo_q  <= '0;
      time_hi_q  <= '0;
      lo_wraps_q <= 1'b0;
    end else begin
      time_lo_q  <= time_lo_q + 1'b1;
      lo_wraps_q <= (time_lo_q == LO_BEFORE_WRAP);
      if (lo_wraps_q) begin
        time_hi_q <= time_hi_q + 1'b1;
      end
    end
  end

  assign time_now = {time_hi_q, time_lo_q};

  // ---------------------------------------------------------------------------------------------
  // CRC threshold
  // ---------------------------------------------------------------------------------------------

  cnt_t crc_prev_q;  // CNT_CRC_ERR one cycle ago
  logic crc_event_q;

  // Datapath register: follows the counter every cycle.
  always_ff @(posedge clk) begin
    crc_prev_q <= cnt_q[dnb_reg_pkg::CNT_CRC_ERR];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_event_q <= 1'b0;
    end else begin
      crc_event_q <= (crc_threshold != '0) && (crc_prev_q < crc_threshold) &&
          (cnt_q[dnb_reg_pkg::CNT_CRC_ERR] >= crc_threshold);
    end
  end

  assign crc_event = crc_event_q;

endmodule
