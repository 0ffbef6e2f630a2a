// dnb_tb_rx_err_merge: dnb_retry_rx (RF-control, F68) receives a flit with a bad CRC, which makes
// it send a nak and start the nak timer (TMR_NAK 10 cycles, the nak taken at once), and a second
// flit with a bad CRC 1 to 24 cycles later (every offset once, a reset between runs); no good
// flit follows, so the nak timer expires. Errors of the error table in a run: every flit error
// (ERR_CRC, evt_crc_error, CNT_CRC_ERR) and every nak timer expiry (ERR_NAK_TIMEOUT, also the
// escalation input nak_expired). Check (chapter "Register map", "First-error capture": every
// error reaches the capture, captured or counted): per run, the reports stand for as many errors
// as the flit errors and expiries together (each valid report counts 1 + more), with two flit
// errors and at least one expiry.
module dnb_tb_rx_err_merge;

  import dnb_pkg::*;

  localparam cfg_t CFG = CFG_RF_CONTROL;
  localparam int unsigned PERIOD_PS = 2000;
  localparam int NAK_TIMEOUT = 10;
  localparam int MAX_OFFSET = 24;
  localparam int FDI_W = CFG.fdi_bytes * 8;

  logic                                                 clk = 1'b0;
  logic                                                 rst_n = 1'b0;
  logic                                                 link_reset = 1'b1;
  logic                                                 rx_flit_valid = 1'b0;
  logic                     [dnb_retry_pkg::FLIT_W-1:0] rx_flit = '0;
  logic                                                 pl_valid;
  logic                     [                FDI_W-1:0] pl_data;
  logic                     [                      1:0] pl_proto_id;
  logic                                                 pl_stack_id;
  logic                                                 ack_valid;
  logic                                                 ack_nak;
  logic                     [                SEQ_W-1:0] ack_seq;
  logic                     [                SEQ_W-1:0] rx_last_good;
  logic                                                 nak_pending;
  logic                                                 ack_resend;
  logic                                                 rx_normal;
  logic                                                 nak_expired;
  logic                                                 rx_progress;
  logic                                                 evt_flit_rx;
  logic                                                 evt_crc_error;
  logic                                                 evt_frame_error;
  logic                                                 evt_unsupported_flit_type;
  logic                                                 evt_seq_error;
  dnb_reg_pkg::err_report_t                             err_report;
  int                                                   errors_seen;
  int                                                   crc_seen;
  int                                                   expiries_seen;

  initial forever #((PERIOD_PS / 2) * 1ps) clk = !clk;

  dnb_retry_rx #(
      .CFG(CFG)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fmt                      (FMT_F68),
      .fec                      (1'b0),
      .link_active              (1'b1),
      .link_reset               (link_reset),
      .local_stack_id           (1'b0),
      .rx_flit_valid            (rx_flit_valid),
      .rx_flit                  (rx_flit),
      .rx_flit_err              (1'b0),
      .rx_flit_crc_bad          (1'b1),
      .pl_valid                 (pl_valid),
      .pl_data                  (pl_data),
      .pl_proto_id              (pl_proto_id),
      .pl_stack_id              (pl_stack_id),
      .ack_valid                (ack_valid),
      .ack_nak                  (ack_nak),
      .ack_seq                  (ack_seq),
      .rx_last_good             (rx_last_good),
      .nak_pending              (nak_pending),
      .ack_resend               (ack_resend),
      .nak_sent                 (nak_pending),
      .rx_normal                (rx_normal),
      .nak_timeout              (dnb_reg_pkg::TIMER_W'(NAK_TIMEOUT)),
      .nak_expired              (nak_expired),
      .rx_progress              (rx_progress),
      .evt_flit_rx              (evt_flit_rx),
      .evt_crc_error            (evt_crc_error),
      .evt_frame_error          (evt_frame_error),
      .evt_unsupported_flit_type(evt_unsupported_flit_type),
      .evt_seq_error            (evt_seq_error),
      .err_report               (err_report)
  );

  always @(posedge clk) begin
    if (rst_n && !link_reset) begin
      if (err_report.valid) errors_seen += 1 + int'(err_report.more);
      if (evt_crc_error) crc_seen++;
      if (nak_expired) expiries_seen++;
    end
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: dnb_tb_rx_err_merge: %s", msg);
    $fatal(1, "dnb_tb_rx_err_merge check failed");
  endtask

  // One run: a bad flit, a second one offset cycles later, then the nak timer's expiry.
  task automatic run(int offset);
    @(posedge clk);
    rst_n <= 1'b0;
    link_reset <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    link_reset <= 1'b0;
    @(posedge clk);
    errors_seen   = 0;
    crc_seen      = 0;
    expiries_seen = 0;
    for (int c = 0; c <= MAX_OFFSET + 8; c++) begin
      rx_flit_valid <= (c == 0) || (c == offset);
      for (int w = 0; w < dnb_retry_pkg::FLIT_W / 32; w++) rx_flit[32*w+:32] <= $urandom;
      @(posedge clk);
    end
    rx_flit_valid <= 1'b0;
    repeat (4) @(posedge clk);
    if (crc_seen != 2 || expiries_seen < 1 || errors_seen != crc_seen + expiries_seen) begin
      fail($sformatf(
           "second bad flit %0d cycles after the first: reports for %0d errors, %0d %s %0d %s",
           offset,
           errors_seen,
           crc_seen,
           "flit errors and",
           expiries_seen,
           "nak timer expiries"
           ));
    end
  endtask

  initial begin
    for (int offset = 1; offset <= MAX_OFFSET; offset++) run(offset);
    $display("TEST PASSED: dnb_tb_rx_err_merge: %0d offsets", MAX_OFFSET);
    $finish;
  end

endmodule
