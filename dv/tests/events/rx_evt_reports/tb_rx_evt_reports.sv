// tb_rx_evt_reports: the RX bridge's aclk error reports through crossing X8 (dnb_rx_evt_cdc,
// RF-control) into the first-error capture (dnb_regs_ferr, protocol source), aclk and lclk
// asynchronous (2.0 and 2.1 ns).
//
// Stimulus: after reset, a burst of aclk cycles in each of which the B or R intake (or both)
// reports a message error (ERR_MSG_RSVD), the first cycle one B error; inside the burst a link
// loss with failed tags (one ERR_LINKDOWN_SLVERR report). Once the capture has taken the first
// report, lclk reports of the bridge's lclk half (ERR_CREDIT_OVERFLOW, each with 0 to 2 further
// errors, and lclk message errors) in random cycles. Checks (chapter "Register map",
// "First-error capture": the first report is captured, every other error adds one to
// FERR_MORE_COUNT; chapter "Error table"): FERR_STATUS VALID and MORE, FERR_CODE ERR_MSG_RSVD from
// the protocol source with the first B error's context, FERR_MORE_COUNT equal to the number of
// errors reported minus one; one message-error pulse per message error (CNT_MSG_ERR).
module tb_rx_evt_reports;

  import dnb_pkg::*;

  localparam cfg_t CFG = CFG_RF_CONTROL;
  localparam int CTX_W = dnb_rx_pkg::MSG_CTX_W;
  localparam int WR_TAGS = CFG.wr_tags;
  localparam int RD_TAGS = CFG.rd_tags;
  localparam int unsigned A_PERIOD_PS = 2000;
  localparam int unsigned L_PERIOD_PS = 2100;
  localparam logic [7:0] ERR_MSG_RSVD = 8'h62;
  localparam logic [7:0] ERR_CREDIT_OVERFLOW = 8'h63;
  localparam logic [1:0] SRC_PROTOCOL = 2'd3;

  logic                                                                aclk = 1'b0;
  logic                                                                lclk = 1'b0;
  logic                                                                arst_n = 1'b0;
  logic                                                                a_rst_n;
  logic                                                                l_rst_n;

  // aclk inputs
  logic                                                                a_link_lost = 1'b0;
  logic                      [                 WR_TAGS-1:0]            a_lost_wr = '0;
  logic                      [                 RD_TAGS-1:0]            a_lost_rd = '0;
  logic                      [                         2:0]            a_msg_error = '0;
  logic                      [                         2:0][CTX_W-1:0] a_msg_context = '0;
  // lclk inputs
  logic                      [                         2:0]            l_msg_errors = '0;
  logic                                                                l_report_valid = 1'b0;
  dnb_reg_pkg::err_code_e                                              l_report_code;
  logic                      [                   CTX_W-1:0]            l_report_context = '0;
  logic                      [ dnb_reg_pkg::ERR_MORE_W-1:0]            l_report_more = '0;
  // outputs
  logic                                                                drain_ok;
  logic                                                                evt_msg_error;
  logic                                                                evt_credit_error;
  logic                                                                evt_slverr_wr;
  logic                                                                evt_slverr_rd;
  dnb_reg_pkg::err_report_t                                            rx_err;
  dnb_reg_pkg::err_reports_t                                           reports;
  logic                                                                capture;
  dnb_regs_pkg::word_t                                                 rd_status;
  dnb_regs_pkg::word_t                                                 rd_code;
  dnb_regs_pkg::word_t                                                 rd_time_lo;
  dnb_regs_pkg::word_t                                                 rd_time_hi;
  dnb_regs_pkg::word_t                                                 rd_context;
  dnb_regs_pkg::word_t                                                 rd_state;
  dnb_regs_pkg::word_t                                                 rd_more_count;
  logic                      [dnb_reg_pkg::TIMESTAMP_W-1:0]            time_now = '0;

  int                                                                  reports_sent = 0;
  int                                                                  a_msg_sent = 0;
  int                                                                  l_msg_sent = 0;
  int                                                                  msg_pulses = 0;
  logic                      [                   CTX_W-1:0]            first_ctx;

  initial forever #((A_PERIOD_PS / 2) * 1ps) aclk = !aclk;
  initial forever #((L_PERIOD_PS / 2) * 1ps) lclk = !lclk;

  dnb_rst_sync u_a_rst (
      .clk        (aclk),
      .rst_async_n(arst_n),
      .rst_n      (a_rst_n)
  );

  dnb_rst_sync u_l_rst (
      .clk        (lclk),
      .rst_async_n(arst_n),
      .rst_n      (l_rst_n)
  );

  assign l_report_code = dnb_reg_pkg::ERR_CREDIT_OVERFLOW;

  dnb_rx_evt_cdc #(
      .CFG(CFG)
  ) u_dut (
      .aclk            (aclk),
      .a_rst_n         (a_rst_n),
      .ax_rst_n        (a_rst_n),
      .a_usable        (1'b1),
      .a_epoch         ('0),
      .a_link_lost     (a_link_lost),
      .a_lost_wr       (a_lost_wr),
      .a_lost_rd       (a_lost_rd),
      .a_msg_error     (a_msg_error),
      .a_msg_context   (a_msg_context),
      .a_slverr_wr     (1'b0),
      .a_slverr_rd     (1'b0),
      .lclk            (lclk),
      .l_rst_n         (l_rst_n),
      .lx_rst_n        (l_rst_n),
      .l_epoch         ('0),
      .drain_ok        (drain_ok),
      .l_msg_errors    (l_msg_errors),
      .l_credit_errors ('0),
      .l_report_valid  (l_report_valid),
      .l_report_code   (l_report_code),
      .l_report_context(l_report_context),
      .l_report_more   (l_report_more),
      .evt_msg_error   (evt_msg_error),
      .evt_credit_error(evt_credit_error),
      .evt_slverr_wr   (evt_slverr_wr),
      .evt_slverr_rd   (evt_slverr_rd),
      .err_report      (rx_err)
  );

  always_comb begin
    reports = '0;
    reports[dnb_reg_pkg::ERR_SRC_PROTOCOL] = rx_err;
  end

  dnb_regs_ferr u_ferr (
      .clk           (lclk),
      .rst_n         (l_rst_n),
      .err_reports   (reports),
      .err_coincident('0),
      .ltsm_state    ('0),
      .lsm_state     (LSM_RESET),
      .rate          (RATE_GT2),
      .format        (FMT_NONE),
      .link_up       (1'b0),
      .time_now      (time_now),
      .wr_sel        ('0),
      .wr_data       ('0),
      .wr_mask       ('0),
      .capture       (capture),
      .rd_status     (rd_status),
      .rd_code       (rd_code),
      .rd_time_lo    (rd_time_lo),
      .rd_time_hi    (rd_time_hi),
      .rd_context    (rd_context),
      .rd_state      (rd_state),
      .rd_more_count (rd_more_count)
  );

  always @(posedge lclk) begin
    time_now <= time_now + 1'b1;
    // Pulses from the random initial state before the reset reaches the flops are not counted.
    if (arst_n && l_rst_n && evt_msg_error) msg_pulses++;
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: tb_rx_evt_reports: %s", msg);
    $fatal(1, "tb_rx_evt_reports check failed");
  endtask

  // aclk: the burst of message errors with one link loss inside it.
  task automatic aclk_burst(int cycles, int loss_at);
    for (int i = 0; i < cycles; i++) begin
      logic [2:0] bits;
      logic [2:0][CTX_W-1:0] ctx;
      @(posedge aclk);
      bits = (i == 0) ? 3'b001 : 3'($urandom_range(3, 1));
      for (int k = 0; k < 3; k++) ctx[k] = CTX_W'($urandom);
      if (i == 0) first_ctx = ctx[0];
      a_msg_error   <= bits;
      a_msg_context <= ctx;
      a_msg_sent += $countones(bits);
      reports_sent += $countones(bits);
      a_link_lost <= (i == loss_at);
      if (i == loss_at) begin
        a_lost_wr <= WR_TAGS'($urandom_range(255, 1));
        a_lost_rd <= RD_TAGS'($urandom);
        reports_sent++;
      end
    end
    @(posedge aclk);
    a_msg_error <= '0;
    a_link_lost <= 1'b0;
  endtask

  // lclk: reports of the lclk half in random cycles, once the first report is captured.
  task automatic lclk_reports(int cycles);
    wait (capture === 1'b1);
    for (int i = 0; i < cycles; i++) begin
      logic rep;
      logic [1:0] more;
      logic [1:0] msgs;
      @(posedge lclk);
      rep  = ($urandom_range(99) < 35);
      more = 2'($urandom_range(2));
      msgs = 2'($urandom_range(2));
      l_report_valid <= rep;
      l_report_context <= CTX_W'($urandom);
      l_report_more <= rep ? dnb_reg_pkg::ERR_MORE_W'(more) : '0;
      l_msg_errors <= 3'(msgs);
      l_msg_sent += int'(msgs);
      if (rep) reports_sent += 1 + int'(more);
    end
    @(posedge lclk);
    l_report_valid <= 1'b0;
    l_report_more  <= '0;
    l_msg_errors   <= '0;
  endtask

  initial begin
    int burst;
    int loss_at;
    #(50ns);
    arst_n = 1'b1;
    repeat (20) @(posedge aclk);
    burst   = int'($urandom_range(30, 12));
    loss_at = int'($urandom_range(unsigned'(burst - 1), 1));
    fork
      aclk_burst(burst, loss_at);
      lclk_reports(40);
    join
    repeat (300) @(posedge lclk);
    $display("tb_rx_evt_reports: %0d aclk cycles of message errors (%0d errors, link loss at %0d),",
             burst, a_msg_sent, loss_at);
    $display("  %0d errors reported in all, %0d lclk message errors; FERR_STATUS 0x%0h CODE 0x%0h",
             reports_sent, l_msg_sent, rd_status, rd_code);
    $display("  CONTEXT 0x%0h FERR_MORE_COUNT %0d, %0d message-error pulses", rd_context,
             rd_more_count, msg_pulses);
    if (rd_status[1:0] != 2'b11)
      fail($sformatf("FERR_STATUS 0x%0h, expected VALID and MORE", rd_status));
    if (rd_code[7:0] != ERR_MSG_RSVD || rd_code[9:8] != SRC_PROTOCOL) begin
      fail($sformatf("FERR_CODE 0x%0h, expected ERR_MSG_RSVD from the protocol source", rd_code));
    end
    if (rd_context != 32'(first_ctx)) begin
      fail($sformatf("FERR_CONTEXT 0x%0h, expected the first B error's 0x%0h", rd_context, first_ctx
           ));
    end
    if (int'(rd_more_count) != reports_sent - 1) begin
      fail($sformatf(
           "FERR_MORE_COUNT %0d after %0d errors, expected %0d",
           rd_more_count,
           reports_sent,
           reports_sent - 1
           ));
    end
    if (msg_pulses != a_msg_sent + l_msg_sent) begin
      fail($sformatf(
           "%0d message-error pulses for %0d message errors", msg_pulses, a_msg_sent + l_msg_sent));
    end
    $display("TEST PASSED: tb_rx_evt_reports");
    $finish;
  end

endmodule
