// dnb_tb_phy_rx_err_merge: dnb_phy_rx_err_report (RF-control) with one deskew FIFO error of a
// random lane and one framing mismatch after receive framing is turned on, the mismatch from six
// cycles before to six cycles after the FIFO error (every offset once, a reset between runs).
// Each run has two errors of the error table: a deskew FIFO error (ERR_DESKEW) and the first
// framing error after framing was turned on (ERR_FRAMING). Check (chapter "Register map",
// "First-error capture": every error reaches the capture, captured or counted): per run, the
// reports stand for two errors in all (each valid report counts 1 + more), there is an
// ERR_DESKEW report, and no report is valid for more than one cycle per error.
module dnb_tb_phy_rx_err_merge;

  import dnb_pkg::*;

  localparam cfg_t CFG = CFG_RF_CONTROL;
  localparam int NM = CFG.num_modules;
  localparam int P = CFG.lanes + CFG.spares;
  localparam int unsigned PERIOD_PS = 2000;
  localparam int MAX_OFFSET = 6;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   rx_frame_en = 1'b0;
  logic                     [NM-1:0][P:0] fifo_err = '0;
  logic                                   mismatch = 1'b0;
  logic                     [   1:0]      mismatch_module = '0;
  dnb_reg_pkg::err_report_t               err_report;
  int                                     errors_seen;
  int                                     deskew_seen;

  initial forever #((PERIOD_PS / 2) * 1ps) clk = !clk;

  dnb_phy_rx_err_report #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rx_frame_en    (rx_frame_en),
      .fifo_err       (fifo_err),
      .mismatch       (mismatch),
      .mismatch_module(mismatch_module),
      .err_report     (err_report)
  );

  always @(posedge clk) begin
    if (rst_n && err_report.valid) begin
      errors_seen += 1 + int'(err_report.more);
      if (err_report.code == dnb_reg_pkg::ERR_DESKEW) deskew_seen++;
    end
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: dnb_tb_phy_rx_err_merge: %s", msg);
    $fatal(1, "dnb_tb_phy_rx_err_merge check failed");
  endtask

  // One run: framing on, the FIFO error at cycle 10, the mismatch at cycle 10 + offset.
  task automatic run(int offset);
    int lane;
    lane = int'($urandom_range(P, 0));
    @(posedge clk);
    rst_n <= 1'b0;
    rx_frame_en <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    errors_seen = 0;
    deskew_seen = 0;
    @(posedge clk);
    rx_frame_en <= 1'b1;
    for (int c = 0; c < 10 + MAX_OFFSET + 12; c++) begin
      @(posedge clk);
      fifo_err <= '0;
      mismatch <= 1'b0;
      if (c == 10) fifo_err[0][lane] <= 1'b1;
      if (c == 10 + offset) mismatch <= 1'b1;
    end
    if (errors_seen != 2 || deskew_seen != 1) begin
      fail($sformatf(
           "mismatch %0d cycles after the FIFO error of lane %0d: reports for %0d errors, %0d %s",
           offset,
           lane,
           errors_seen,
           deskew_seen,
           "ERR_DESKEW reports; expected 2 errors and one ERR_DESKEW"
           ));
    end
  endtask

  initial begin
    for (int offset = -MAX_OFFSET; offset <= MAX_OFFSET; offset++) run(offset);
    $display("TEST PASSED: dnb_tb_phy_rx_err_merge: %0d offsets", 2 * MAX_OFFSET + 1);
    $finish;
  end

endmodule
