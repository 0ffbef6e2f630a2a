// dnb_phy_rx_err_report: error reports of the logical PHY receive path (first-error capture).
//
// Function: ERR_DESKEW (context [23:16] lane, [25:24] module; lane P stands for the valid lane)
//   when a deskew FIFO of an aligned lane over- or underflows while receive framing is on
//   (LINKINIT, ACTIVE; in training an alignment loss is reported through align_done and the
//   compare results only). ERR_FRAMING (context [25:24] module of the first mismatching valid
//   word) for the first strobe with a valid-lane framing error after receive framing was turned
//   on. When both occur in one cycle the lower code (ERR_DESKEW) is reported, the framing error
//   counted in its further errors (more), and the framing report is spent. The lowest erroring
//   lane is found one cycle after the FIFO error.
// Latency: ERR_DESKEW 2 cycles after the FIFO error; ERR_FRAMING 1 cycle after the mismatch
//   pulse of dnb_phy_rx_frame.
// Handshakes: err_report.valid is high for one cycle per report.
module dnb_phy_rx_err_report #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares
) (
    // Clock and reset
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Receive framing on (ctrl.rx_frame_en)
    input  logic                                   rx_frame_en,
    // Deskew FIFO errors of aligned lanes (index P: valid lane)
    input  logic                     [NM-1:0][P:0] fifo_err,
    // Framing mismatch of a strobe and its first mismatching module
    input  logic                                   mismatch,
    input  logic                     [   1:0]      mismatch_module,
    // Report to the first-error capture
    output dnb_reg_pkg::err_report_t               err_report
);

  import dnb_reg_pkg::*;

  logic        [NM-1:0][P:0] fifo_err_q;
  logic                      deskew_pending_q;
  logic                      frame_en_q;
  logic                      framing_armed_q;
  logic        [   7:0]      err_lane;
  logic        [   1:0]      err_module;
  err_report_t               report_d;
  err_report_t               report_q;

  // Lowest erroring lane of the lowest module
  always_comb begin
    err_lane   = '0;
    err_module = '0;
    for (int m = NM - 1; m >= 0; m--) begin
      for (int x = P; x >= 0; x--) begin
        if (fifo_err_q[m][x]) begin
          err_lane   = x[7:0];
          err_module = m[1:0];
        end
      end
    end
  end

  always_comb begin
    report_d = '0;
    if (deskew_pending_q) begin
      report_d.valid = 1'b1;
      report_d.code = ERR_DESKEW;
      report_d.err_context[23:16] = err_lane;
      report_d.err_context[25:24] = err_module;
      report_d.more = ERR_MORE_W'(mismatch && framing_armed_q);
    end else if (mismatch && framing_armed_q) begin
      report_d.valid = 1'b1;
      report_d.code = ERR_FRAMING;
      report_d.err_context[25:24] = mismatch_module;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_err_q       <= '0;
      deskew_pending_q <= 1'b0;
      frame_en_q       <= 1'b0;
      framing_armed_q  <= 1'b0;
      report_q         <= '0;
    end else begin
      fifo_err_q       <= fifo_err;
      deskew_pending_q <= rx_frame_en && (|fifo_err);
      frame_en_q       <= rx_frame_en;
      report_q         <= report_d;
      if (!rx_frame_en) begin
        framing_armed_q <= 1'b0;
      end else if (!frame_en_q) begin
        framing_armed_q <= 1'b1;
      end else if (mismatch) begin
        framing_armed_q <= 1'b0;
      end
    end
  end

  assign err_report = report_q;

endmodule
