// dnb_regs_fec: registers of the FEC region (0x0800 - 0x083F): FEC_CTRL, FEC_STATUS and
//   FEC_THRESHOLD, and the FEC threshold interrupt event.
//
// Function: FEC_CTRL.FEC_REQ (RW) asks for F256 with FEC in the next parameter exchange (fec_req
//   toward the control record). Without F256 (RF-control) FEC_REQ and FEC_THRESHOLD read 0 and
//   cannot be set, so every register here is constant and costs nothing. FEC_STATUS (RO) shows
//   FEC_ACTIVE (the link runs F256 with FEC, from the adapter status) and FEC_CAPABLE (the
//   configuration has F256, a constant). FEC_THRESHOLD (RW): fec_event fires when CNT_FEC_CORR_SYM
//   steps from below the threshold to at or above it (threshold 0: never), like the CRC error
//   threshold.
// Latency: a write takes effect in the next cycle; fec_event is high in the cycle after the one in
//   which the counter shows the crossing step; the status is a registered copy of the adapter's.
// Handshakes: none.
module dnb_regs_fec #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // lclk domain
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Write bus
    input  dnb_regs_pkg::reg_wr_t                          wr,
    // FEC in use (dnb_reg_pkg::status_adapter_t.fec) and the corrected-symbol counter
    input  logic                                           fec_active,
    input  logic                  [dnb_reg_pkg::CNT_W-1:0] corr_sym_count,
    // Control toward the units and the interrupt event
    output logic                                           fec_req,
    output logic                                           fec_event,
    // Read values
    output dnb_regs_pkg::word_t                            rd_fec_ctrl,
    output dnb_regs_pkg::word_t                            rd_fec_status,
    output dnb_regs_pkg::word_t                            rd_fec_threshold
);

  import dnb_regs_pkg::*;

  localparam logic CAPABLE = (CFG.formats & dnb_pkg::FMT_MASK_F256) != '0;

  word_t                          ctrl_q;
  word_t                          thr_q;
  logic                           active_q;
  logic  [dnb_reg_pkg::CNT_W-1:0] prev_q;
  logic                           event_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q <= dnb_reg_pkg::FEC_CTRL_RESET;
      thr_q  <= dnb_reg_pkg::FEC_THRESHOLD_RESET;
    end else begin
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_FEC_CTRL)) begin
        ctrl_q <= rw_merge(ctrl_q, wr.data, wr.mask, CAPABLE ? dnb_reg_pkg::FEC_CTRL_MASK : '0);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_FEC_THRESHOLD)) begin
        thr_q <= rw_merge(thr_q, wr.data, wr.mask, CAPABLE ? '1 : '0);
      end
    end
  end

  // Threshold crossing of the corrected-symbol counter (the previous value is datapath).
  always_ff @(posedge clk) begin
    prev_q <= corr_sym_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q  <= 1'b0;
      active_q <= 1'b0;
    end else begin
      event_q  <= (thr_q != '0) && (prev_q < thr_q) && (corr_sym_count >= thr_q);
      active_q <= fec_active;
    end
  end

  assign fec_req   = ctrl_q[dnb_reg_pkg::FEC_CTRL_FEC_REQ_LSB] && CAPABLE;
  assign fec_event = event_q;

  always_comb begin
    rd_fec_status                                      = '0;
    rd_fec_status[dnb_reg_pkg::FEC_STATUS_ACTIVE_LSB]  = active_q;
    rd_fec_status[dnb_reg_pkg::FEC_STATUS_CAPABLE_LSB] = CAPABLE;
  end

  assign rd_fec_ctrl      = ctrl_q;
  assign rd_fec_threshold = thr_q;

endmodule
