// dnb_rx_evt_cdc: aclk events and the aclk link view of the RX bridge toward lclk (crossing X8).
//
// Function: aclk accumulates message errors (B and R intake, RLAST count, up to three per cycle),
//   link-down SLVERR answers of writes and of read bursts in saturating counts, and keeps the
//   oldest pending error report: ERR_LINKDOWN_SLVERR with the number of requests that failed at
//   one link loss (counted from the vectors of newly failed tags in two pipeline stages), or
//   ERR_MSG_RSVD, with a saturating count of the reports pending (that one included). Whenever
//   the dnb_cdc_handshake is idle and counts or a report are pending, or the aclk link view
//   differs from the last one sent, one word with all of them crosses. lclk keeps the last view
//   received (not usable while the crossing reset is asserted) and shows drain_ok when it is
//   usable in lclk's current epoch. lclk adds the counts (and its own message and credit errors)
//   to pending counts and emits one pulse per cycle per count while it is not zero. The error
//   report is a register: the report of an arriving word stands for its report count (the
//   reports after the oldest counted in its further errors, more); with an lclk report of the
//   same cycle the lower code is reported and the other counts in the further errors, so no
//   report is lost.
// Latency: about 3 aclk + 3 lclk cycles from an event or a view change to lclk.
// Handshakes: the crossing's src_valid is an enable of a cycle with src_ready high.
// Reset: accumulators on each domain's reset; the crossing, the sent view and the lclk view on
//   the crossing resets.
module dnb_rx_evt_cdc #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // aclk: clock, domain reset, crossing reset
    input logic aclk,
    input logic a_rst_n,
    input logic ax_rst_n,
    // aclk: link view (tracker copy)
    input logic a_usable,
    input logic [dnb_rx_pkg::EPOCH_W-1:0] a_epoch,
    input logic a_link_lost,
    // aclk: tags that fail at this link loss (valid with a_link_lost)
    input logic [CFG.wr_tags-1:0] a_lost_wr,
    input logic [CFG.rd_tags-1:0] a_lost_rd,
    // aclk: events and message error contexts
    input logic [2:0] a_msg_error,
    input logic [2:0][dnb_rx_pkg::MSG_CTX_W-1:0] a_msg_context,
    input logic a_slverr_wr,
    input logic a_slverr_rd,
    // lclk: clock, domain reset, crossing reset, current epoch
    input logic lclk,
    input logic l_rst_n,
    input logic lx_rst_n,
    input logic [dnb_rx_pkg::EPOCH_W-1:0] l_epoch,
    // lclk: aclk has seen the link usable in lclk's current epoch
    output logic drain_ok,
    // lclk: events of the lclk half and its error report
    input logic [2:0] l_msg_errors,
    input logic [2:0] l_credit_errors,
    input logic l_report_valid,
    input dnb_reg_pkg::err_code_e l_report_code,
    input logic [dnb_rx_pkg::MSG_CTX_W-1:0] l_report_context,
    input logic [dnb_reg_pkg::ERR_MORE_W-1:0] l_report_more,
    // lclk: event pulses and the error report
    output logic evt_msg_error,
    output logic evt_credit_error,
    output logic evt_slverr_wr,
    output logic evt_slverr_rd,
    output dnb_reg_pkg::err_report_t err_report
);

  localparam int CNT_W = dnb_rx_pkg::EVT_CNT_W;
  localparam int PEND_W = dnb_rx_pkg::EVT_CNT_W + 2;
  localparam int WORD_W = $bits(dnb_rx_pkg::evt_word_t);
  localparam int CTX_W = dnb_rx_pkg::MSG_CTX_W;
  localparam int LOSS_W = dnb_rx_pkg::LOSS_CTX_W;
  localparam int GROUP = 16;  // tags per first-stage population count
  localparam int WR_GROUPS = (CFG.wr_tags + GROUP - 1) / GROUP;
  localparam int RD_GROUPS = (CFG.rd_tags + GROUP - 1) / GROUP;
  localparam int NG = WR_GROUPS + RD_GROUPS;
  localparam int GCNT_W = $clog2(GROUP + 1);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [PEND_W-1:0] PEND_MAX = '1;

  if (CNT_W > dnb_reg_pkg::ERR_MORE_W) begin : g_bad_more_w
    $error("dnb_rx_evt_cdc: a word's report count must fit the report's further-error count");
  end

  // aclk
  logic                     [NG*GROUP-1:0]             lost_vec;
  logic                     [      NG-1:0][GCNT_W-1:0] lost_group_q;
  logic                                                lost_stage1_q;
  logic                     [  LOSS_W-1:0]             lost_sum;
  logic                                                loss_report;
  logic                     [   CNT_W-1:0]             msg_acc_q;
  logic                     [   CNT_W-1:0]             msg_acc_d;
  logic                     [   CNT_W-1:0]             wr_acc_q;
  logic                     [   CNT_W-1:0]             wr_acc_d;
  logic                     [   CNT_W-1:0]             rd_acc_q;
  logic                     [   CNT_W-1:0]             rd_acc_d;
  logic                     [   CNT_W-1:0]             rpt_cnt_q;
  logic                     [   CNT_W-1:0]             rpt_cnt_d;
  logic                     [         2:0]             new_count;
  logic                                                rpt_valid_q;
  logic                                                rpt_valid_d;
  logic                                                rpt_linkdown_q;
  logic                                                rpt_linkdown_d;
  logic                     [   CTX_W-1:0]             rpt_ctx_q;
  logic                     [   CTX_W-1:0]             rpt_ctx_d;
  logic                                                new_valid;
  logic                                                new_linkdown;
  logic                     [   CTX_W-1:0]             new_ctx;
  dnb_rx_pkg::view_t                                   a_view;
  dnb_rx_pkg::view_t                                   sent_view_q;
  logic                                                src_ready;
  logic                                                send;
  dnb_rx_pkg::evt_word_t                               a_word;

  // lclk
  logic                                                dst_valid;
  logic                     [  WORD_W-1:0]             dst_data;
  dnb_rx_pkg::evt_word_t                               l_word;
  dnb_rx_pkg::view_t                                   l_view_q;
  logic                     [  PEND_W-1:0]             msg_pend_q;
  logic                     [  PEND_W-1:0]             cred_pend_q;
  logic                     [  PEND_W-1:0]             wr_pend_q;
  logic                     [  PEND_W-1:0]             rd_pend_q;
  dnb_reg_pkg::err_report_t                            a_report;
  dnb_reg_pkg::err_report_t                            l_report;
  dnb_reg_pkg::err_report_t                            report_d;
  dnb_reg_pkg::err_report_t                            report_q;

  function automatic logic [CNT_W-1:0] sat_add(logic [CNT_W-1:0] a, logic [2:0] b);
    logic [CNT_W:0] sum;
    sum = {1'b0, a} + (CNT_W + 1)'(b);
    return sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  // Pending count: add the arrivals, minus the pulse emitted this cycle.
  function automatic logic [PEND_W-1:0] pend_next(logic [PEND_W-1:0] pend, logic [PEND_W-1:0] in);
    logic [PEND_W:0] sum;
    sum = {1'b0, pend} + {1'b0, in} - (PEND_W + 1)'(pend != '0);
    return sum[PEND_W] ? PEND_MAX : sum[PEND_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // aclk: requests failed at a link loss, counted in two stages (16-tag groups, then their sum)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    lost_vec = '0;
    lost_vec[CFG.wr_tags-1:0] = a_lost_wr;
    lost_vec[WR_GROUPS*GROUP+:CFG.rd_tags] = a_lost_rd;
  end

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      lost_stage1_q <= 1'b0;
    end else begin
      lost_stage1_q <= a_link_lost;
    end
  end

  always_ff @(posedge aclk) begin
    if (a_link_lost) begin
      for (int g = 0; g < NG; g++) begin
        lost_group_q[g] <= GCNT_W'(unsigned'($countones(lost_vec[g*GROUP+:GROUP])));
      end
    end
  end

  always_comb begin
    lost_sum = '0;
    for (int g = 0; g < NG; g++) begin
      lost_sum = lost_sum + LOSS_W'(lost_group_q[g]);
    end
    loss_report = lost_stage1_q && (lost_sum != '0);
  end

  // ---------------------------------------------------------------------------------------------
  // aclk: accumulate, send when idle
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    new_valid    = loss_report || (a_msg_error != '0);
    new_count    = 3'(unsigned'($countones(a_msg_error))) + 3'(loss_report);
    new_linkdown = loss_report;
    new_ctx      = lost_sum;
    if (!loss_report) begin
      for (int i = 2; i >= 0; i--) begin
        if (a_msg_error[i]) begin
          new_ctx = a_msg_context[i];
        end
      end
    end
    a_view.usable = a_usable;
    a_view.epoch = a_epoch;
    send = src_ready && ((msg_acc_q != '0) || (wr_acc_q != '0) || (rd_acc_q != '0) || rpt_valid_q ||
                         (a_view != sent_view_q));
  end

  always_comb begin
    if (send) begin
      msg_acc_d      = CNT_W'(unsigned'($countones(a_msg_error)));
      wr_acc_d       = CNT_W'(a_slverr_wr);
      rd_acc_d       = CNT_W'(a_slverr_rd);
      rpt_cnt_d      = CNT_W'(new_count);
      rpt_valid_d    = new_valid;
      rpt_linkdown_d = new_linkdown;
      rpt_ctx_d      = new_ctx;
    end else begin
      msg_acc_d      = sat_add(msg_acc_q, 3'(unsigned'($countones(a_msg_error))));
      wr_acc_d       = sat_add(wr_acc_q, 3'(a_slverr_wr));
      rd_acc_d       = sat_add(rd_acc_q, 3'(a_slverr_rd));
      rpt_cnt_d      = sat_add(rpt_cnt_q, new_count);
      rpt_valid_d    = rpt_valid_q || new_valid;
      rpt_linkdown_d = rpt_valid_q ? rpt_linkdown_q : new_linkdown;
      rpt_ctx_d      = rpt_valid_q ? rpt_ctx_q : new_ctx;
    end
  end

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      msg_acc_q   <= '0;
      wr_acc_q    <= '0;
      rd_acc_q    <= '0;
      rpt_cnt_q   <= '0;
      rpt_valid_q <= 1'b0;
    end else begin
      msg_acc_q   <= msg_acc_d;
      wr_acc_q    <= wr_acc_d;
      rd_acc_q    <= rd_acc_d;
      rpt_cnt_q   <= rpt_cnt_d;
      rpt_valid_q <= rpt_valid_d;
    end
  end

  always_ff @(posedge aclk) begin
    if (rpt_valid_d) begin
      rpt_linkdown_q <= rpt_linkdown_d;
      rpt_ctx_q      <= rpt_ctx_d;
    end
  end

  // The last view sent restarts with the crossing, like the lclk copy it mirrors.
  always_ff @(posedge aclk) begin
    if (!ax_rst_n) begin
      sent_view_q <= '0;
    end else if (send) begin
      sent_view_q <= a_view;
    end
  end

  always_comb begin
    a_word.slverr_wr       = wr_acc_q;
    a_word.slverr_rd       = rd_acc_q;
    a_word.msg_errors      = msg_acc_q;
    a_word.report_count    = rpt_cnt_q;
    a_word.report_valid    = rpt_valid_q;
    a_word.report_linkdown = rpt_linkdown_q;
    a_word.report_context  = rpt_ctx_q;
    a_word.view            = a_view;
  end

  dnb_cdc_handshake #(
      .WIDTH(WORD_W)
  ) u_evt_cdc (
      .src_clk  (aclk),
      .src_rst_n(ax_rst_n),
      .src_valid(send),
      .src_ready(src_ready),
      .src_data (a_word),
      .dst_clk  (lclk),
      .dst_rst_n(lx_rst_n),
      .dst_valid(dst_valid),
      .dst_ready(1'b1),
      .dst_data (dst_data)
  );

  // ---------------------------------------------------------------------------------------------
  // lclk: the aclk view and the drain permission
  // ---------------------------------------------------------------------------------------------
  assign l_word = dnb_rx_pkg::evt_word_t'(dst_data);

  always_ff @(posedge lclk) begin
    if (!lx_rst_n) begin
      l_view_q <= '0;
    end else if (dst_valid) begin
      l_view_q <= l_word.view;
    end
  end

  assign drain_ok = l_view_q.usable && (l_view_q.epoch == l_epoch);

  // ---------------------------------------------------------------------------------------------
  // lclk: pending counts, one pulse per cycle each
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge lclk) begin
    if (!l_rst_n) begin
      msg_pend_q  <= '0;
      cred_pend_q <= '0;
      wr_pend_q   <= '0;
      rd_pend_q   <= '0;
    end else begin
      msg_pend_q <= pend_next(
          msg_pend_q, (dst_valid ? PEND_W'(l_word.msg_errors) : '0) + PEND_W'(l_msg_errors)
      );
      cred_pend_q <= pend_next(cred_pend_q, PEND_W'(l_credit_errors));
      wr_pend_q <= pend_next(wr_pend_q, dst_valid ? PEND_W'(l_word.slverr_wr) : '0);
      rd_pend_q <= pend_next(rd_pend_q, dst_valid ? PEND_W'(l_word.slverr_rd) : '0);
    end
  end

  always_comb begin
    evt_msg_error    = (msg_pend_q != '0);
    evt_credit_error = (cred_pend_q != '0);
    evt_slverr_wr    = (wr_pend_q != '0);
    evt_slverr_rd    = (rd_pend_q != '0);
  end

  // ---------------------------------------------------------------------------------------------
  // lclk: error report (the lower code of the lclk report and an arriving aclk report)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    l_report = '0;
    if (l_report_valid) begin
      l_report.valid       = 1'b1;
      l_report.code        = l_report_code;
      l_report.err_context = dnb_reg_pkg::ERR_CONTEXT_W'(l_report_context);
      l_report.more        = l_report_more;
    end
    // A word with a report has a report count of at least 1 (both start with the same events).
    a_report = '0;
    if (dst_valid && l_word.report_valid) begin
      a_report.valid = 1'b1;
      a_report.code = l_word.report_linkdown ? dnb_reg_pkg::ERR_LINKDOWN_SLVERR :
          dnb_reg_pkg::ERR_MSG_RSVD;
      a_report.err_context = dnb_reg_pkg::ERR_CONTEXT_W'(l_word.report_context);
      a_report.more = dnb_reg_pkg::ERR_MORE_W'(l_word.report_count - 1'b1);
    end
    report_d = dnb_reg_pkg::err_merge_low(l_report, a_report);
  end

  always_ff @(posedge lclk) begin
    if (!l_rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= report_d;
    end
  end

  assign err_report = report_q;

endmodule
