// dnb_regs_irq: interrupt registers IRQ_STATUS (W1C), IRQ_ENABLE (RW), IRQ_SET (W1S) and
// IRQ_PENDING (RO), and the lclk interrupt level.
//
// Function: a cause pulse (index dnb_reg_pkg::irq_cause_e) or a 1 written to IRQ_SET sets its
//   IRQ_STATUS bit; a 1 written to IRQ_STATUS clears it unless it is set in the same cycle (the
//   set wins). IRQ_PENDING = IRQ_STATUS & IRQ_ENABLE. irq_level is the OR of IRQ_PENDING,
//   registered; the caller crosses it to pclk with dnb_cdc_sync.
// Latency: a cause of cycle n shows in IRQ_STATUS in cycle n + 1 and in irq_level in cycle n + 2;
//   a clearing write of cycle n lowers irq_level in cycle n + 2.
// Handshakes: none.
module dnb_regs_irq (
    // lclk domain
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Interrupt causes, one pulse per event
    input  logic                  [dnb_reg_pkg::NUM_IRQ-1:0] cause,
    // Write bus (register select and the bits of the interrupt fields)
    input  dnb_regs_pkg::wr_sel_t                            wr_sel,
    input  logic                  [dnb_reg_pkg::NUM_IRQ-1:0] wr_data,
    input  logic                  [dnb_reg_pkg::NUM_IRQ-1:0] wr_mask,
    // Interrupt level (lclk flop)
    output logic                                             irq_level,
    // Read values
    output dnb_regs_pkg::word_t                              rd_status,
    output dnb_regs_pkg::word_t                              rd_enable,
    output dnb_regs_pkg::word_t                              rd_pending
);

  import dnb_regs_pkg::*;

  localparam int NI = dnb_reg_pkg::NUM_IRQ;

  logic [NI-1:0] status_q;
  logic [NI-1:0] enable_q;
  logic [NI-1:0] status_set;
  logic [NI-1:0] status_clear;
  logic [NI-1:0] pending;
  logic          irq_level_q;

  // Reserved cause bits (IRQ_MASK) are never set and read 0.
  localparam logic [NI-1:0] CAUSE_MASK = dnb_reg_pkg::IRQ_MASK[NI-1:0];

  assign status_set = CAUSE_MASK & (cause | (wr_hit(
      wr_sel, dnb_reg_pkg::ADDR_IRQ_SET
  ) ? (wr_data & wr_mask) : '0));
  assign status_clear = wr_hit(wr_sel, dnb_reg_pkg::ADDR_IRQ_STATUS) ? (wr_data & wr_mask) : '0;
  assign pending = status_q & enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q    <= '0;
      enable_q    <= dnb_reg_pkg::IRQ_ENABLE_RESET[NI-1:0];
      irq_level_q <= 1'b0;
    end else begin
      status_q    <= (status_q & ~status_clear) | status_set;
      irq_level_q <= (pending != '0);
      if (wr_hit(wr_sel, dnb_reg_pkg::ADDR_IRQ_ENABLE)) begin
        enable_q <= CAUSE_MASK & ((enable_q & ~wr_mask) | (wr_data & wr_mask));
      end
    end
  end

  assign irq_level  = irq_level_q;
  assign rd_status  = word_t'(status_q);
  assign rd_enable  = word_t'(enable_q);
  assign rd_pending = word_t'(pending);

endmodule
