// dnb_retry_escalation: escalation of repeated recovery without progress to retrain or link error.
//
// Function: counts, per cause, consecutive recovery attempts without progress (chapter "Die-to-die
//   adapter", TR7 and TR9): replay starts by nak or replay timer, cleared by ack progress; nak
//   timer expiries, cleared by an accepted flit or a return to ACTIVE (which ends NAK_SENT, so a
//   receiver escalation asks for retrains only). When a count reaches replay_limit (0 acts as 1) it
//   returns to 0 and an escalation of that cause is raised: a retrain request, or, when it is the
//   dnb_pkg::ESCALATION_LIMIT-th escalation of that cause without progress, a link-error request.
//   Keeping the causes apart stops a working direction from hiding a failing one. From every
//   return of link_active until the first good flit from the partner (rx_good), or until
//   hold_timeout cycles have passed without one (0: no such limit), no attempt counts: the partner
//   may still be training and cannot receive or answer yet (TR7).
// Latency: the request pulses one cycle after the attempt that reaches the limit.
// Handshakes: none; escalate_retrain and escalate_linkerror are one-cycle pulses, never together.
module dnb_retry_escalation (
    // Clock and reset
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                link_reset,
    input  logic                                                link_active,
    // Limit, and the longest hold of the count after a return to ACTIVE
    input  logic                     [dnb_reg_pkg::LIMIT_W-1:0] replay_limit,
    input  logic                     [dnb_reg_pkg::TIMER_W-1:0] hold_timeout,
    // Attempts and progress
    input  logic                                                tx_replay,
    input  logic                                                tx_progress,
    input  logic                                                rx_nak_expired,
    input  logic                                                rx_progress,
    input  logic                                                rx_good,
    // Requests to the LSM, event and error report
    output logic                                                escalate_retrain,
    output logic                                                escalate_linkerror,
    output logic                                                evt_escalation,
    output dnb_reg_pkg::err_report_t                            err_report
);

  import dnb_reg_pkg::*;

  // Cause 0: transmitter replays; cause 1: receiver nak timeouts.
  localparam int NUM_CAUSES = 2;
  localparam int ESC_W = $clog2(dnb_pkg::ESCALATION_LIMIT + 1);
  localparam logic [ESC_W:0] ESC_FAIL = (ESC_W + 1)'(dnb_pkg::ESCALATION_LIMIT);

  if (dnb_pkg::ESCALATION_LIMIT < 1) begin : g_bad_limit
    $error("dnb_retry_escalation: ESCALATION_LIMIT must be at least 1");
  end

  logic        [NUM_CAUSES-1:0]              attempt;
  logic        [NUM_CAUSES-1:0]              clear;
  logic        [   LIMIT_W-1:0]              limit;
  logic        [NUM_CAUSES-1:0][LIMIT_W-1:0] count_q;
  logic        [NUM_CAUSES-1:0][LIMIT_W-1:0] count_d;
  logic        [NUM_CAUSES-1:0][  ESC_W-1:0] esc_q;
  logic        [NUM_CAUSES-1:0][  ESC_W-1:0] esc_d;
  logic        [NUM_CAUSES-1:0]              reach;
  logic        [NUM_CAUSES-1:0]              fail;
  logic                                      retrain_q;
  logic                                      linkerror_q;
  logic                                      evt_q;
  err_report_t                               err_q;
  err_report_t                               err_d;

  // -------------------------------------------------------------------------------------------
  // Hold after a return to ACTIVE: the die that returns first replays into a partner that is still
  // in training; its replays and nak expiries are not counted until the partner is heard from.
  // -------------------------------------------------------------------------------------------

  logic                                      hold_q;
  logic                                      hold_d;
  logic        [   TIMER_W-1:0]              hold_cnt_q;
  logic                                      hold_expired_q;

  always_comb begin
    hold_d = hold_q && !rx_good && !hold_expired_q;
    if (!link_active || link_reset) begin
      hold_d = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q         <= 1'b1;
      hold_cnt_q     <= '0;
      hold_expired_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
      if (!link_active || link_reset || !hold_q) begin
        hold_cnt_q <= '0;
      end else if (hold_cnt_q != '1) begin
        hold_cnt_q <= hold_cnt_q + 1'b1;
      end
      hold_expired_q <= link_active && hold_q && (hold_timeout != '0) &&
          (hold_cnt_q >= hold_timeout);
    end
  end

  // The first good flit releases the hold in its own cycle: a nak it carries already counts.
  assign attempt = (hold_q && !rx_good) ? '0 : {rx_nak_expired, tx_replay};
  assign clear   = {rx_progress, tx_progress};
  assign limit   = (replay_limit == '0) ? LIMIT_W'(1) : replay_limit;

  // Progress in the same cycle as an attempt clears first, so the attempt counts as the first.
  for (genvar c = 0; c < NUM_CAUSES; c++) begin : g_cause
    logic [LIMIT_W-1:0] base;
    logic [  ESC_W-1:0] esc_base;

    assign base     = clear[c] ? '0 : count_q[c];
    assign esc_base = clear[c] ? '0 : esc_q[c];
    assign reach[c] = attempt[c] && ({1'b0, base} + 1'b1 >= {1'b0, limit});
    assign fail[c]  = reach[c] && ({1'b0, esc_base} + 1'b1 >= ESC_FAIL);

    always_comb begin
      count_d[c] = base;
      esc_d[c]   = esc_base;
      if (reach[c]) begin
        count_d[c] = '0;
        esc_d[c]   = fail[c] ? esc_base : esc_base + 1'b1;
      end else if (attempt[c]) begin
        count_d[c] = base + 1'b1;
      end
      if (link_reset) begin
        count_d[c] = '0;
        esc_d[c]   = '0;
      end
    end
  end

  always_comb begin
    err_d = '0;
    if (|reach) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_ESCALATION;
      err_d.err_context = {24'h0, limit};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      esc_q       <= '0;
      retrain_q   <= 1'b0;
      linkerror_q <= 1'b0;
      evt_q       <= 1'b0;
      err_q       <= '0;
    end else begin
      count_q     <= count_d;
      esc_q       <= esc_d;
      retrain_q   <= |reach && !(|fail) && !link_reset;
      linkerror_q <= |fail && !link_reset;
      evt_q       <= |reach && !link_reset;
      err_q       <= link_reset ? '0 : err_d;
    end
  end

  assign escalate_retrain   = retrain_q;
  assign escalate_linkerror = linkerror_q;
  assign evt_escalation     = evt_q;
  assign err_report         = err_q;

endmodule
