// dnb_tb_tx_ctrl_err_merge: dnb_retry_tx_ctrl (RF-control, F68 numbering) with one flit sent and
// never acknowledged, so that the replay timer (TMR_REPLAY 12 cycles) expires, and one ack naming
// a sequence number that is neither outstanding nor the last acknowledged, presented 0 to 20
// cycles after the flit was taken (every offset once, a reset between runs). Errors of the error
// table in a run: the invalid ack (ERR_ACK_INVALID) and every replay-timer expiry
// (ERR_REPLAY_TIMEOUT, each also a replay: evt_replay, CNT_REPLAY). Check (chapter "Register map",
// "First-error capture": every error reaches the capture, captured or counted): per run, the
// reports stand for one error more than the replays (each valid report counts 1 + more), and at
// least one replay happened.
module dnb_tb_tx_ctrl_err_merge;

  import dnb_pkg::*;

  localparam cfg_t CFG = CFG_RF_CONTROL;
  localparam int unsigned PERIOD_PS = 2000;
  localparam int REPLAY_TIMEOUT = 12;
  localparam int MAX_OFFSET = 20;
  localparam logic [SEQ_W-1:0] BAD_SEQ = SEQ_W'(200);

  logic                                                   clk = 1'b0;
  logic                                                   rst_n = 1'b0;
  logic                                                   link_reset = 1'b1;
  logic                                                   lp_valid = 1'b0;
  logic                                                   ack_valid = 1'b0;
  logic                     [                  SEQ_W-1:0] ack_seq = '0;
  logic                                                   pl_trdy;
  logic                                                   fdi_take;
  logic                     [                  SEQ_W-1:0] take_seq;
  logic                                                   buf_wr_en;
  logic                     [$clog2(CFG.retry_flits)-1:0] buf_wr_addr;
  logic                                                   buf_rd_en;
  logic                     [$clog2(CFG.retry_flits)-1:0] buf_rd_addr;
  logic                                                   rd_first;
  logic                                                   flush_queue;
  logic                                                   seq_break;
  logic                                                   nak_answer;
  logic                                                   retry_empty;
  logic                                                   tx_progress;
  logic                                                   replay_counted;
  logic                                                   evt_nak_rx;
  logic                                                   evt_replay;
  dnb_reg_pkg::err_report_t                               err_report;
  int                                                     errors_seen;
  int                                                     replays_seen;

  initial forever #((PERIOD_PS / 2) * 1ps) clk = !clk;

  dnb_retry_tx_ctrl #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_fmt       (1'b1),
      .fmt_valid     (1'b1),
      .link_active   (1'b1),
      .tx_hold       (1'b0),
      .link_reset    (link_reset),
      .lp_valid      (lp_valid),
      .pl_trdy       (pl_trdy),
      .fdi_take      (fdi_take),
      .take_seq      (take_seq),
      .ack_valid     (ack_valid),
      .ack_nak       (1'b0),
      .ack_seq       (ack_seq),
      .buf_wr_en     (buf_wr_en),
      .buf_wr_addr   (buf_wr_addr),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_addr   (buf_rd_addr),
      .rd_first      (rd_first),
      .read_slot_ok  (1'b1),
      .queue_busy_d  (1'b0),
      .flush_queue   (flush_queue),
      .seq_break     (seq_break),
      .nak_answer    (nak_answer),
      .replay_timeout(dnb_reg_pkg::TIMER_W'(REPLAY_TIMEOUT)),
      .retry_empty   (retry_empty),
      .tx_progress   (tx_progress),
      .replay_counted(replay_counted),
      .evt_nak_rx    (evt_nak_rx),
      .evt_replay    (evt_replay),
      .err_report    (err_report)
  );

  always @(posedge clk) begin
    if (rst_n && !link_reset) begin
      if (err_report.valid) errors_seen += 1 + int'(err_report.more);
      if (evt_replay) replays_seen++;
    end
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: dnb_tb_tx_ctrl_err_merge: %s", msg);
    $fatal(1, "dnb_tb_tx_ctrl_err_merge check failed");
  endtask

  // One run: a flit taken, the invalid ack offset cycles later, then the replay timer's expiry.
  task automatic run(int offset);
    @(posedge clk);
    rst_n <= 1'b0;
    link_reset <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    link_reset <= 1'b0;
    errors_seen  = 0;
    replays_seen = 0;
    lp_valid <= 1'b1;
    do @(posedge clk); while (!fdi_take);
    lp_valid <= 1'b0;
    for (int c = 0; c <= MAX_OFFSET + 4; c++) begin
      ack_valid <= (c == offset);
      ack_seq   <= BAD_SEQ;
      @(posedge clk);
    end
    ack_valid <= 1'b0;
    repeat (2) @(posedge clk);
    if (replays_seen < 1 || errors_seen != replays_seen + 1) begin
      fail($sformatf(
           "invalid ack %0d cycles after the take: reports for %0d errors with %0d %s",
           offset,
           errors_seen,
           replays_seen,
           "replay-timer replays; expected one error more than the replays"
           ));
    end
  endtask

  initial begin
    for (int offset = 0; offset <= MAX_OFFSET; offset++) run(offset);
    $display("TEST PASSED: dnb_tb_tx_ctrl_err_merge: %0d offsets", MAX_OFFSET + 1);
    $finish;
  end

endmodule
