// dnb_afe_pll: behavioural model of one die's transmit PLL and word strobe (testbench only).
// Power-up: locks at 2 GT/s pll_powerup_cycles after time zero (or stays unlocked until the first
// relock request when pll_start_unlocked is set). On afe_pll_relock_req it takes afe_rate, drops
// afe_pll_lock pll_drop_cycles later, keeps it low for pll_relock_cycles and raises it at the new
// rate; with pll_fail it never locks again. A link reset after the power-on one resets the PLL
// (chapter "Integration", "Front end and channel"): unlocked at 2 GT/s while rst_n is low, any
// relock abandoned, then the power-up lock again, counted from the release. afe_tx_strobe is a
// flop: high every cycle at 8 GT/s, every 2nd at 4 GT/s, every 4th at 2 GT/s while locked.
// Checks (knobs.checks_en, outside the die's link reset): afe_rate changes only together with
// afe_pll_relock_req, the request is a one-cycle pulse, and it never selects the reserved rate.
// Knobs and observations: dnb_tb_afe_if of the direction this die transmits.
module dnb_afe_pll (
    // Transmitting die's link clock and link reset (resets the PLL after power-on)
    input  logic               clk,
    input  logic               rst_n,
    // Control from the die
    input  logic         [1:0] afe_rate,
    input  logic               afe_pll_relock_req,
    // Status and strobe to the die
    output logic               afe_pll_lock,
    output logic               afe_tx_strobe,
    // Knobs and observations
           dnb_tb_afe_if       knobs
);

  localparam logic [1:0] RATE_GT2 = 2'd0;
  localparam logic [1:0] RATE_GT4 = 2'd1;
  localparam logic [1:0] RATE_GT8 = 2'd2;
  localparam logic [1:0] RATE_RSVD = 2'd3;

  // Model state; a testbench model starts from known values.
  bit           powered = 1'b0;  // power-up lock done or skipped
  bit           locked = 1'b0;
  logic   [1:0] rate = RATE_GT2;
  logic   [1:0] req_rate = RATE_GT2;
  bit           drop_pending = 1'b0;
  bit           relocking = 1'b0;
  int           drop_count = 0;
  int           relock_count = 0;
  logic   [1:0] phase = 2'd0;
  logic   [1:0] prev_rate = RATE_GT2;
  logic         prev_req = 1'b0;
  logic         prev_rst_n = 1'b0;  // 0 at time zero: the power-on reset is no PLL reset
  bit           in_reset = 1'b0;  // PLL held in reset by a link reset after power-on
  longint       cycle = 0;
  longint       powerup_start = 0;  // cycle the power-up lock counts from

  initial begin
    afe_pll_lock  = 1'b0;
    afe_tx_strobe = 1'b0;
  end

  // Checks of the die's control outputs, in cycles outside its link reset.
  always @(posedge clk) begin
    if (rst_n && knobs.checks_en) begin
      if (afe_rate != prev_rate && !afe_pll_relock_req) begin
        knobs.protocol_error(
            $sformatf(
            "afe_rate changed from %0d to %0d without a relock request", prev_rate, afe_rate));
      end
      if (afe_pll_relock_req && prev_req) begin
        knobs.protocol_error("afe_pll_relock_req high for more than one cycle");
      end
      if (afe_pll_relock_req && afe_rate == RATE_RSVD) begin
        knobs.protocol_error("relock requested at the reserved rate");
      end
    end
    prev_rate <= afe_rate;
    prev_req  <= rst_n && afe_pll_relock_req;
  end

  // Lock state machine and strobe.
  always @(posedge clk) begin
    cycle = cycle + 1;
    // A link reset after power-on: the die returns afe_rate to 2 GT/s without a relock request,
    // so the PLL goes back to its power-up state at 2 GT/s and locks again after the release.
    if (!rst_n && prev_rst_n) begin
      in_reset = 1'b1;
      knobs.pll_resets++;
    end
    if (in_reset) begin
      locked = 1'b0;
      rate = RATE_GT2;
      req_rate = RATE_GT2;
      drop_pending = 1'b0;
      relocking = 1'b0;
      powered = 1'b0;
      powerup_start = cycle;
      if (rst_n) in_reset = 1'b0;
    end
    prev_rst_n = rst_n;
    if (!in_reset && !powered && !knobs.pll_start_unlocked &&
        cycle - powerup_start >= longint'(knobs.pll_powerup_cycles)) begin
      powered = 1'b1;
      if (!knobs.pll_fail) begin
        locked = 1'b1;
        knobs.last_lock_rise_cycle = knobs.cycle;
      end
    end
    if (rst_n && afe_pll_relock_req) begin
      powered = 1'b1;
      req_rate = afe_rate;
      drop_pending = 1'b1;
      drop_count = knobs.pll_drop_cycles;
      knobs.relock_requests++;
      knobs.last_relock_req_cycle = knobs.cycle;
    end
    if (drop_pending) begin
      if (drop_count == 0) begin
        drop_pending = 1'b0;
        locked = 1'b0;
        rate = req_rate;
        relocking = 1'b1;
        relock_count = knobs.pll_relock_cycles;
      end else begin
        drop_count--;
      end
    end
    if (relocking && !knobs.pll_fail) begin
      if (relock_count == 0) begin
        relocking = 1'b0;
        locked = 1'b1;
        knobs.last_lock_rise_cycle = knobs.cycle;
      end else begin
        relock_count--;
      end
    end
    phase = phase + 2'd1;
    afe_pll_lock <= locked;
    case (rate)
      RATE_GT8: afe_tx_strobe <= locked;
      RATE_GT4: afe_tx_strobe <= locked && (phase[0] == 1'b0);
      default:  afe_tx_strobe <= locked && (phase == 2'd0);
    endcase
    // The lock means locked at afe_rate (chapter "Analog front-end ports"), except between a
    // relock request and the fall of the lock, when the PLL still runs at the old rate.
    if (rst_n && locked && !drop_pending && rate != afe_rate) knobs.pll_rate_mismatch_cycles++;
    knobs.pll_locked = locked;
    knobs.pll_rate   = rate;
  end

endmodule
