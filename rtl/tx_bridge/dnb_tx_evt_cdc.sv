// dnb_tx_evt_cdc: aclk events of the TX bridge toward the lclk event and error outputs.
//
// Function: aclk accumulates AXI rule errors (AW, AR and WLAST reports, up to three per cycle)
//   and discarded stream transfers in saturating counts, and keeps the oldest pending ERR_AXI_RULE
//   report (AW before AR before W when they coincide). Whenever the handshake crossing is idle and
//   something is pending, one word with the counts and the report crosses (crossing X8, TX part)
//   and the counts restart from the events of that cycle. lclk adds the counts, plus the stream
//   transfers it discards itself, to pending counts and emits one event pulse per cycle per count
//   while it is not zero; a report is presented for the cycle in which its word arrives. Every
//   rule error is a report, so a word's rule count is the number of reports it merges: the report
//   carries that count minus one as further errors (rule_report_more) for the first-error capture.
// Latency: about 3 aclk + 3 lclk cycles from an event to its pulse. Counts saturate (aclk at
//   EVT_CNT_W bits, lclk at EVT_CNT_W + 2), which only loses events when aclk runs far faster
//   than lclk for a long time; a saturated aclk count short-counts the counter and the capture
//   alike.
// Handshakes: the crossing's src_valid is an enable of a cycle with src_ready high.
// Reset: accumulators on each domain's reset, the crossing on the crossing resets.
module dnb_tx_evt_cdc (
    // aclk: clock, domain reset, crossing reset
    input  logic                               aclk,
    input  logic                               a_rst_n,
    input  logic                               ax_rst_n,
    // aclk: events
    input  logic                               aw_rule_valid,
    input  logic [ dnb_tx_pkg::RULE_CTX_W-1:0] aw_rule_context,
    input  logic                               ar_rule_valid,
    input  logic [ dnb_tx_pkg::RULE_CTX_W-1:0] ar_rule_context,
    input  logic                               w_rule_valid,
    input  logic [ dnb_tx_pkg::RULE_CTX_W-1:0] w_rule_context,
    input  logic                               a_stream_drop,
    // lclk: clock, domain reset, crossing reset
    input  logic                               lclk,
    input  logic                               l_rst_n,
    input  logic                               lx_rst_n,
    // lclk: stream transfers discarded in lclk this cycle (0..2)
    input  logic [                        1:0] l_stream_drops,
    // lclk: event pulses and the rule report
    output logic                               evt_axi_rule_error,
    output logic                               evt_stream_drop,
    output logic                               rule_report_valid,
    output logic [ dnb_tx_pkg::RULE_CTX_W-1:0] rule_report_context,
    output logic [dnb_reg_pkg::ERR_MORE_W-1:0] rule_report_more
);

  localparam int CNT_W = dnb_tx_pkg::EVT_CNT_W;
  localparam int PEND_W = dnb_tx_pkg::EVT_CNT_W + 2;
  localparam int WORD_W = $bits(dnb_tx_pkg::evt_word_t);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [PEND_W-1:0] PEND_MAX = '1;

  if (CNT_W > dnb_reg_pkg::ERR_MORE_W) begin : g_bad_more_w
    $error("dnb_tx_evt_cdc: a word's rule count must fit the report's further-error count");
  end

  // aclk
  logic                  [                 CNT_W-1:0] rule_acc_q;
  logic                  [                 CNT_W-1:0] drop_acc_q;
  logic                  [                 CNT_W-1:0] rule_acc_d;
  logic                  [                 CNT_W-1:0] drop_acc_d;
  logic                                               rpt_valid_q;
  logic                                               rpt_valid_d;
  logic                  [dnb_tx_pkg::RULE_CTX_W-1:0] rpt_ctx_q;
  logic                  [dnb_tx_pkg::RULE_CTX_W-1:0] rpt_ctx_d;
  logic                  [                       1:0] rule_in;
  logic                                               new_rpt_valid;
  logic                  [dnb_tx_pkg::RULE_CTX_W-1:0] new_rpt_ctx;
  logic                                               src_ready;
  logic                                               send;
  dnb_tx_pkg::evt_word_t                              a_word;

  // lclk
  logic                                               dst_valid;
  logic                  [                WORD_W-1:0] dst_data;
  dnb_tx_pkg::evt_word_t                              l_word;
  logic                  [                PEND_W-1:0] rule_pend_q;
  logic                  [                PEND_W-1:0] drop_pend_q;
  logic                  [                PEND_W-1:0] rule_pend_d;
  logic                  [                PEND_W-1:0] drop_pend_d;

  function automatic logic [CNT_W-1:0] sat_add(logic [CNT_W-1:0] a, logic [1:0] b);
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
  // aclk: accumulate, send when idle
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rule_in = 2'(aw_rule_valid) + 2'(ar_rule_valid) + 2'(w_rule_valid);
    new_rpt_valid = aw_rule_valid || ar_rule_valid || w_rule_valid;
    new_rpt_ctx = aw_rule_valid ?
        aw_rule_context : (ar_rule_valid ? ar_rule_context : w_rule_context);
    send = src_ready && ((rule_acc_q != '0) || (drop_acc_q != '0) || rpt_valid_q);
  end

  always_comb begin
    if (send) begin
      rule_acc_d  = CNT_W'(rule_in);
      drop_acc_d  = CNT_W'(a_stream_drop);
      rpt_valid_d = new_rpt_valid;
      rpt_ctx_d   = new_rpt_ctx;
    end else begin
      rule_acc_d  = sat_add(rule_acc_q, rule_in);
      drop_acc_d  = sat_add(drop_acc_q, 2'(a_stream_drop));
      rpt_valid_d = rpt_valid_q || new_rpt_valid;
      rpt_ctx_d   = rpt_valid_q ? rpt_ctx_q : new_rpt_ctx;
    end
  end

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      rule_acc_q  <= '0;
      drop_acc_q  <= '0;
      rpt_valid_q <= 1'b0;
    end else begin
      rule_acc_q  <= rule_acc_d;
      drop_acc_q  <= drop_acc_d;
      rpt_valid_q <= rpt_valid_d;
    end
  end

  always_ff @(posedge aclk) begin
    if (rpt_valid_d) begin
      rpt_ctx_q <= rpt_ctx_d;
    end
  end

  always_comb begin
    a_word.axi_rule_errors = rule_acc_q;
    a_word.stream_drops    = drop_acc_q;
    a_word.report_valid    = rpt_valid_q;
    a_word.report_context  = rpt_ctx_q;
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
  // lclk: pending counts, one pulse per cycle each
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    l_word = dnb_tx_pkg::evt_word_t'(dst_data);
    rule_pend_d = pend_next(rule_pend_q, dst_valid ? PEND_W'(l_word.axi_rule_errors) : '0);
    drop_pend_d = pend_next(
        drop_pend_q, (dst_valid ? PEND_W'(l_word.stream_drops) : '0) + PEND_W'(l_stream_drops));
  end

  always_ff @(posedge lclk) begin
    if (!l_rst_n) begin
      rule_pend_q <= '0;
      drop_pend_q <= '0;
    end else begin
      rule_pend_q <= rule_pend_d;
      drop_pend_q <= drop_pend_d;
    end
  end

  always_comb begin
    evt_axi_rule_error  = (rule_pend_q != '0);
    evt_stream_drop     = (drop_pend_q != '0);
    rule_report_valid   = dst_valid && l_word.report_valid;
    rule_report_context = l_word.report_context;
    // A word with a report has a rule count of at least 1 (both start with the same events).
    rule_report_more    = '0;
    if (rule_report_valid) begin
      rule_report_more = dnb_reg_pkg::ERR_MORE_W'(l_word.axi_rule_errors - 1'b1);
    end
  end

endmodule
