// dnb_lsm_timers: timers of the adapter link state manager.
// Function: the handshake timer (TMR_LSM_TIMEOUT: parameter exchange, PM handshake, wake, the
//   LINKERROR hold), the resend timer (TMR_RESEND_TIMEOUT) and the transmit idle counter that
//   gates a power-management entry (PM_IDLE_CYCLES cycles without FDI lp_valid). Each counter
//   restarts at 0 on its restart input and saturates; a timer has expired while its count is at
//   least its timeout value, and a timeout value of 0 never expires (register map, "Timers").
//   lsm_elapsed is the handshake count compared without that exception, for the LINKERROR hold,
//   which is a minimum time and not a timeout (0: no hold).
// Latency: expired and idle_reached are registered comparisons of the counts (one cycle after
//   the count reaches the value).
// Handshakes: none.
module dnb_lsm_timers (
    // Clock and reset
    input  logic                            clk,
    input  logic                            rst_n,
    // Handshake timer
    input  logic                            lsm_restart,
    input  logic [dnb_reg_pkg::TIMER_W-1:0] lsm_timeout,
    output logic                            lsm_expired,
    output logic                            lsm_elapsed,
    // Resend timer
    input  logic                            resend_restart,
    input  logic [dnb_reg_pkg::TIMER_W-1:0] resend_timeout,
    output logic                            resend_expired,
    // Transmit idle counter: counts while idle_count, restarts otherwise
    input  logic                            idle_count,
    output logic                            idle_reached
);

  import dnb_reg_pkg::*;

  localparam int IDLE_W = $clog2(dnb_pkg::PM_IDLE_CYCLES + 1);
  localparam logic [IDLE_W-1:0] IDLE_MAX = IDLE_W'(dnb_pkg::PM_IDLE_CYCLES);

  logic [TIMER_W-1:0] lsm_q;
  logic [TIMER_W-1:0] resend_q;
  logic [ IDLE_W-1:0] idle_q;
  logic [TIMER_W-1:0] lsm_d;
  logic [TIMER_W-1:0] resend_d;
  logic [ IDLE_W-1:0] idle_d;
  logic               lsm_expired_q;
  logic               lsm_elapsed_q;
  logic               resend_expired_q;
  logic               idle_reached_q;

  always_comb begin
    lsm_d = lsm_q;
    if (lsm_restart) begin
      lsm_d = '0;
    end else if (lsm_q != '1) begin
      lsm_d = lsm_q + 1'b1;
    end
  end

  always_comb begin
    resend_d = resend_q;
    if (resend_restart) begin
      resend_d = '0;
    end else if (resend_q != '1) begin
      resend_d = resend_q + 1'b1;
    end
  end

  always_comb begin
    idle_d = idle_q;
    if (!idle_count) begin
      idle_d = '0;
    end else if (idle_q != IDLE_MAX) begin
      idle_d = idle_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lsm_q            <= '0;
      resend_q         <= '0;
      idle_q           <= '0;
      lsm_expired_q    <= 1'b0;
      lsm_elapsed_q    <= 1'b0;
      resend_expired_q <= 1'b0;
      idle_reached_q   <= 1'b0;
    end else begin
      lsm_q <= lsm_d;
      resend_q <= resend_d;
      idle_q <= idle_d;
      lsm_expired_q <= !lsm_restart && (lsm_timeout != '0) && (lsm_q >= lsm_timeout);
      lsm_elapsed_q <= !lsm_restart && (lsm_q >= lsm_timeout);
      resend_expired_q <= !resend_restart && (resend_timeout != '0) && (resend_q >= resend_timeout);
      idle_reached_q <= idle_count && (idle_q == IDLE_MAX);
    end
  end

  assign lsm_expired    = lsm_expired_q;
  assign lsm_elapsed    = lsm_elapsed_q;
  assign resend_expired = resend_expired_q;
  assign idle_reached   = idle_reached_q;

endmodule
