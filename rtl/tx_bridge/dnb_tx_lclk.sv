// dnb_tx_lclk: lclk half of the TX bridge: epoch check, credit check and class merge.
//
// Function: reads the heads of the six crossing queues (AW, W, AR, B, R, stream; index = pool).
//   A head whose epoch differs from the link's, or any head while the link is not usable, is read
//   and dropped. Otherwise it is eligible when its pool has a credit, and a W beat also only when
//   the AW of its write has been handed over (aw_ahead: AWs handed over minus W bursts finished,
//   so beats follow their AW while ARs and later AWs may pass waiting beats). REQ merges AW, W, AR,
//   RSP merges B, R round robin; each class has a two-entry output stage toward the packer (its
//   take does not wait for the packer's ready), and a message consumes its pool's credit when it
//   is taken into it. Stream transfers dropped here are counted. Credit errors (Raw format) and
//   the AXI rule reports leave as one error report, the credit error first when both coincide
//   (the rule report then counts in its further errors, more). Toward a narrower partner
//   (link.narrow_log2 > 0) W, R and stream entries hold messages of the narrow length (chapter
//   "Protocol layer", DW5 and DW6): their unit counts follow dnb_pkg::data_units_narrow and
//   strb_units_narrow; the units are already contiguous in the entry.
// Latency: a queue head is offered to the packer one cycle after it is read (when its class
//   output register is empty or taken that cycle).
// Handshakes: queue reads are enables of cycles with the head valid; dnb_msg_if toward the packer.
// Reset: synchronous (lclk domain reset).
module dnb_tx_lclk #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and resets (lclk)
    input logic clk,
    input logic rst_n,
    input logic x_rst_n,
    // Crossing queue heads
    input logic aw_valid,
    output logic aw_ready,
    input logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::AX_UNITS)-1:0] aw_data,
    input logic w_valid,
    output logic w_ready,
    input logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::w_units(CFG.axi_data_w))-1:0] w_data,
    input logic ar_valid,
    output logic ar_ready,
    input logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::AX_UNITS)-1:0] ar_data,
    input logic b_valid,
    output logic b_ready,
    input logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::B_UNITS)-1:0] b_data,
    input logic r_valid,
    output logic r_ready,
    input logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::r_units(CFG.axi_data_w))-1:0] r_data,
    input logic s_valid,
    output logic s_ready,
    input logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::s_units(CFG.axi_data_w))-1:0] s_data,
    // Class streams toward the packer
    dnb_msg_if.src req_msg,
    dnb_msg_if.src rsp_msg,
    dnb_msg_if.src strm_msg,
    // Credit returns and link status
    dnb_credit_if.dst credit_rx,
    dnb_link_if.proto_in link,
    // AXI rule reports from aclk
    input logic rule_report_valid,
    input logic [dnb_tx_pkg::RULE_CTX_W-1:0] rule_report_context,
    input logic [dnb_reg_pkg::ERR_MORE_W-1:0] rule_report_more,
    // Events and error report
    output logic evt_credit_error,
    output logic [1:0] stream_drops,
    output dnb_reg_pkg::err_report_t err_report
);

  localparam int NP = dnb_pkg::NUM_POOLS;
  localparam int EW = dnb_tx_pkg::EPOCH_W;
  localparam int UW = dnb_pkg::UNIT_W;
  localparam int MAX_UNITS = dnb_tx_pkg::s_units(CFG.axi_data_w);
  localparam int MSG_W = UW * MAX_UNITS;
  localparam int COUNT_W = $clog2(MAX_UNITS + 1);
  localparam int AX_W = UW * dnb_tx_pkg::AX_UNITS;
  localparam int W_W = UW * dnb_tx_pkg::w_units(CFG.axi_data_w);
  localparam int B_W = UW * dnb_tx_pkg::B_UNITS;
  localparam int R_W = UW * dnb_tx_pkg::r_units(CFG.axi_data_w);
  localparam int S_W = UW * dnb_tx_pkg::s_units(CFG.axi_data_w);
  localparam int AHEAD_W = $clog2(CFG.wr_tags + 1);
  localparam int P_AW = int'(dnb_pkg::POOL_WREQ_HDR);
  localparam int P_W = int'(dnb_pkg::POOL_WREQ_DATA);
  localparam int P_AR = int'(dnb_pkg::POOL_RREQ_HDR);
  localparam int P_B = int'(dnb_pkg::POOL_RSP_HDR);
  localparam int P_R = int'(dnb_pkg::POOL_RSP_DATA);
  localparam int P_S = int'(dnb_pkg::POOL_STRM_DATA);
  // Header flags, as masks of the header unit (positions from the dnb_pkg header structs)
  localparam dnb_pkg::w_hdr_t W_LAST_HDR = '{last: 1'b1, msg_type: dnb_pkg::MSG_PAD, default: '0};
  localparam dnb_pkg::w_hdr_t W_STRB_HDR = '{
      strb_present: 1'b1,
      msg_type: dnb_pkg::MSG_PAD,
      default: '0
  };
  localparam dnb_pkg::s_hdr_t S_KEEP_HDR = '{
      keep_present: 1'b1,
      msg_type: dnb_pkg::MSG_PAD,
      default: '0
  };
  localparam dnb_pkg::s_hdr_t S_STRB_HDR = '{
      strb_present: 1'b1,
      msg_type: dnb_pkg::MSG_PAD,
      default: '0
  };
  localparam logic [UW-1:0] W_LAST_FLAG = W_LAST_HDR;
  localparam logic [UW-1:0] W_STRB_FLAG = W_STRB_HDR;
  localparam logic [UW-1:0] S_KEEP_FLAG = S_KEEP_HDR;
  localparam logic [UW-1:0] S_STRB_FLAG = S_STRB_HDR;
  localparam logic [COUNT_W-1:0] AX_COUNT = COUNT_W'(dnb_tx_pkg::AX_UNITS);
  localparam logic [COUNT_W-1:0] B_COUNT = COUNT_W'(dnb_tx_pkg::B_UNITS);
  // Data and mask units of a beat message per ratio code (0: the local width)
  localparam logic [COUNT_W-1:0] D_COUNT0 = COUNT_W'(dnb_pkg::data_units_narrow(CFG, 0));
  localparam logic [COUNT_W-1:0] D_COUNT1 = COUNT_W'(dnb_pkg::data_units_narrow(CFG, 1));
  localparam logic [COUNT_W-1:0] D_COUNT2 = COUNT_W'(dnb_pkg::data_units_narrow(CFG, 2));
  localparam logic [COUNT_W-1:0] M_COUNT0 = COUNT_W'(dnb_pkg::strb_units_narrow(CFG, 0));
  localparam logic [COUNT_W-1:0] M_COUNT1 = COUNT_W'(dnb_pkg::strb_units_narrow(CFG, 1));
  localparam logic [COUNT_W-1:0] M_COUNT2 = COUNT_W'(dnb_pkg::strb_units_narrow(CFG, 2));

  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_tx_lclk: illegal configuration record");
  end
  if (EW != link.EPOCH_W) begin : g_bad_epoch_w
    $error("dnb_tx_lclk: crossing epoch width differs from dnb_link_if");
  end

  // Queue heads
  logic                     [     NP-1:0]         head_valid;
  logic                     [     NP-1:0][EW-1:0] head_epoch;
  logic                     [     NP-1:0]         stale;
  logic                     [     NP-1:0]         drop;
  logic                     [     NP-1:0]         has_credit;
  logic                     [     NP-1:0]         elig;
  logic                     [     NP-1:0]         take;
  logic                     [  MSG_W-1:0]         aw_units;
  logic                     [  MSG_W-1:0]         w_units;
  logic                     [  MSG_W-1:0]         ar_units;
  logic                     [  MSG_W-1:0]         b_units;
  logic                     [  MSG_W-1:0]         r_units;
  logic                     [  MSG_W-1:0]         s_units;
  logic                     [COUNT_W-1:0]         w_count;
  logic                     [COUNT_W-1:0]         s_count;
  logic                     [COUNT_W-1:0]         r_count;
  logic                     [COUNT_W-1:0]         d_count;
  logic                     [COUNT_W-1:0]         m_count;
  logic                                           w_head_last;
  logic                                           w_strb;
  logic                                           s_keep;
  logic                                           s_strb;
  logic                                           usable;
  logic                                           flush;

  // W-after-AW order
  logic                     [AHEAD_W-1:0]         aw_ahead_q;
  logic                     [AHEAD_W-1:0]         aw_ahead_d;

  // Class outputs
  logic                     [        2:0]         req_take;
  logic                     [        1:0]         rsp_take;
  logic                     [        0:0]         strm_take;
  logic                     [        1:0]         strm_held;  // stream messages in the output stage
  // The request and response output stages are not counted at a flush (no event counts them).
  logic                     [        1:0]         unused_req_held;
  logic                     [        1:0]         unused_rsp_held;

  // Errors
  logic                                           credit_report_valid;
  logic                     [        2:0]         credit_report_pool;
  dnb_reg_pkg::err_report_t                       credit_report;
  dnb_reg_pkg::err_report_t                       rule_report;
  dnb_reg_pkg::err_report_t                       report_d;
  dnb_reg_pkg::err_report_t                       report_q;

  // ---------------------------------------------------------------------------------------------
  // Heads: epoch check and message units (zero-extended to the class width)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    usable = link.link_up && !link.width_mismatch && x_rst_n;
    flush = !link.link_up;
    head_valid = '0;
    head_valid[P_AW] = aw_valid;
    head_valid[P_W] = w_valid;
    head_valid[P_AR] = ar_valid;
    head_valid[P_B] = b_valid;
    head_valid[P_R] = r_valid;
    head_valid[P_S] = s_valid;
    head_epoch[P_AW] = aw_data[AX_W+:EW];
    head_epoch[P_W] = w_data[W_W+:EW];
    head_epoch[P_AR] = ar_data[AX_W+:EW];
    head_epoch[P_B] = b_data[B_W+:EW];
    head_epoch[P_R] = r_data[R_W+:EW];
    head_epoch[P_S] = s_data[S_W+:EW];
  end

  always_comb begin
    aw_units = '0;
    w_units = '0;
    ar_units = '0;
    b_units = '0;
    r_units = '0;
    s_units = '0;
    aw_units[AX_W-1:0] = aw_data[AX_W-1:0];
    w_units[W_W-1:0] = w_data[W_W-1:0];
    ar_units[AX_W-1:0] = ar_data[AX_W-1:0];
    b_units[B_W-1:0] = b_data[B_W-1:0];
    r_units[R_W-1:0] = r_data[R_W-1:0];
    s_units[S_W-1:0] = s_data[S_W-1:0];
    w_strb = (w_data[UW-1:0] & W_STRB_FLAG) != '0;
    s_keep = (s_data[UW-1:0] & S_KEEP_FLAG) != '0;
    s_strb = (s_data[UW-1:0] & S_STRB_FLAG) != '0;
    // narrow_log2 is fixed while the link is up, so these counts are quasi-static selects.
    case (link.narrow_log2)
      2'd1: begin
        d_count = D_COUNT1;
        m_count = M_COUNT1;
      end
      2'd2: begin
        d_count = D_COUNT2;
        m_count = M_COUNT2;
      end
      default: begin
        d_count = D_COUNT0;
        m_count = M_COUNT0;
      end
    endcase
    r_count = COUNT_W'(1'b1) + d_count;
    w_count = COUNT_W'(1'b1) + d_count + (w_strb ? m_count : '0);
    s_count = COUNT_W'(1'b1) + d_count + (s_keep ? m_count : '0) + (s_strb ? m_count : '0);
    w_head_last = (w_data[UW-1:0] & W_LAST_FLAG) != '0;
  end

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      stale[p] = !usable || (head_epoch[p] != link.epoch);
      drop[p]  = head_valid[p] && stale[p];
      elig[p]  = head_valid[p] && !stale[p] && has_credit[p];
    end
    elig[P_W] = elig[P_W] && (aw_ahead_q != '0);
  end

  // ---------------------------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------------------------
  dnb_tx_credits u_credits (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (link.link_up),
      .credits_load (link.credits_load),
      .partner_pools(link.partner_pools),
      .raw_mode     (link.raw_mode),
      .return_valid (credit_rx.valid),
      .return_counts(credit_rx.credits),
      .consume      (take),
      .has_credit   (has_credit),
      .evt_error    (evt_credit_error),
      .report_valid (credit_report_valid),
      .report_pool  (credit_report_pool)
  );

  // ---------------------------------------------------------------------------------------------
  // Class outputs
  // ---------------------------------------------------------------------------------------------
  dnb_tx_msg_out #(
      .N      (3),
      .UNITS_W(MSG_W),
      .COUNT_W(COUNT_W)
  ) u_req_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (!usable),
      .flush        (flush),
      .src_elig     ({elig[P_AR], elig[P_W], elig[P_AW]}),
      .src_units    ({ar_units, w_units, aw_units}),
      .src_num_units({AX_COUNT, w_count, AX_COUNT}),
      .src_take     (req_take),
      .out_valid    (req_msg.valid),
      .out_ready    (req_msg.ready),
      .out_units    (req_msg.data),
      .out_num_units(req_msg.num_units),
      .held_count   (unused_req_held)
  );

  dnb_tx_msg_out #(
      .N      (2),
      .UNITS_W(MSG_W),
      .COUNT_W(COUNT_W)
  ) u_rsp_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (!usable),
      .flush        (flush),
      .src_elig     ({elig[P_R], elig[P_B]}),
      .src_units    ({r_units, b_units}),
      .src_num_units({r_count, B_COUNT}),
      .src_take     (rsp_take),
      .out_valid    (rsp_msg.valid),
      .out_ready    (rsp_msg.ready),
      .out_units    (rsp_msg.data),
      .out_num_units(rsp_msg.num_units),
      .held_count   (unused_rsp_held)
  );

  dnb_tx_msg_out #(
      .N      (1),
      .UNITS_W(MSG_W),
      .COUNT_W(COUNT_W)
  ) u_strm_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (!usable),
      .flush        (flush),
      .src_elig     (elig[P_S]),
      .src_units    (s_units),
      .src_num_units(s_count),
      .src_take     (strm_take),
      .out_valid    (strm_msg.valid),
      .out_ready    (strm_msg.ready),
      .out_units    (strm_msg.data),
      .out_num_units(strm_msg.num_units),
      .held_count   (strm_held)
  );

  always_comb begin
    take         = '0;
    take[P_AW]   = req_take[0];
    take[P_W]    = req_take[1];
    take[P_AR]   = req_take[2];
    take[P_B]    = rsp_take[0];
    take[P_R]    = rsp_take[1];
    take[P_S]    = strm_take[0];
    aw_ready     = drop[P_AW] || take[P_AW];
    w_ready      = drop[P_W] || take[P_W];
    ar_ready     = drop[P_AR] || take[P_AR];
    b_ready      = drop[P_B] || take[P_B];
    r_ready      = drop[P_R] || take[P_R];
    s_ready      = drop[P_S] || take[P_S];
    // Stream transfers lost here: a stale queue head, or the output stage at a flush (at most
    // two; a stale head and a flush together at most three).
    stream_drops = 2'(drop[P_S]) + (flush ? strm_held : 2'd0);
  end

  // ---------------------------------------------------------------------------------------------
  // W beats only behind their AW: one count per AW handed over whose burst is not finished
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    aw_ahead_d = aw_ahead_q;
    if (!usable) begin
      aw_ahead_d = '0;
    end else if (take[P_AW]) begin
      aw_ahead_d = aw_ahead_q + 1'b1;
    end else if (take[P_W] && w_head_last) begin
      aw_ahead_d = aw_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else begin
      aw_ahead_q <= aw_ahead_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error report: credit overflow (lower code) before an AXI rule report of the same cycle, which
  // then counts in the further errors
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    credit_report = '0;
    credit_report.code = dnb_reg_pkg::ERR_NONE;
    if (credit_report_valid) begin
      credit_report.valid       = 1'b1;
      credit_report.code        = dnb_reg_pkg::ERR_CREDIT_OVERFLOW;
      credit_report.err_context = dnb_reg_pkg::ERR_CONTEXT_W'(credit_report_pool);
    end
    rule_report = '0;
    rule_report.code = dnb_reg_pkg::ERR_NONE;
    if (rule_report_valid) begin
      rule_report.valid       = 1'b1;
      rule_report.code        = dnb_reg_pkg::ERR_AXI_RULE;
      rule_report.err_context = dnb_reg_pkg::ERR_CONTEXT_W'(rule_report_context);
      rule_report.more        = rule_report_more;
    end
    report_d = dnb_reg_pkg::err_merge(credit_report, rule_report);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= report_d;
    end
  end

  assign err_report = report_q;

endmodule
