// dnb_rx_lclk: lclk half of the RX bridge: class demux, ingress buffers and credit release.
//
// Function: takes the up to two messages per class and cycle of the flit unpacker, sorts those of
//   REQ into AW, W and AR and those of RSP into B and R, reduces each to its entry (the fields the
//   aclk side needs; strobe and keep units expanded to whole masks, all ones when absent; with
//   a narrower partner (narrow_log2 = n > 0) in compact form: the low DW >> n bits) and
//   writes it into the ingress buffer of its pool (dnb_rx_ingress, pool-sized, two writes per
//   cycle). Each buffer drains one entry per cycle into its crossing queue, tagged with the
//   current epoch, while drain_ok shows that aclk has seen that epoch; every entry that leaves
//   frees a credit (dnb_rx_credit_return). While the link is down, or the crossing reset is
//   asserted, buffers and counts are empty; while the widths mismatch, arriving messages are
//   dropped and counted as message errors, and ERR_WIDTH_MISMATCH (context: the partner's data
//   width) is reported once per link up. A message for a full buffer is dropped and counted as a
//   credit error (Raw format only; a design error otherwise). The report of a cycle names its
//   first message or credit error and carries the others as further errors (report_more).
// Latency: 0 cycles from the unpacker's delivery to the crossing queue write when the buffer is
//   empty (bypass); the credit-return message follows the rules of dnb_rx_credit_return.
// Handshakes: no backpressure from the unpacker; the queue writes are enables of cycles with the
//   queue's wr_ready high; dnb_msg_if toward the packer.
// Reset: synchronous (lclk domain reset).
module dnb_rx_lclk #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and resets (lclk)
    input logic clk,
    input logic rst_n,
    input logic x_rst_n,
    // Messages from the flit unpacker
    dnb_msg_rx_if.dst req_rx,
    dnb_msg_rx_if.dst rsp_rx,
    dnb_msg_rx_if.dst strm_rx,
    // Credit-return messages toward the packer
    dnb_msg_if.src cred_msg,
    // Link status and control values
    dnb_link_if.proto_in link,
    input logic [dnb_reg_pkg::TIMER_W-1:0] credit_timer,
    input logic [dnb_reg_pkg::LIMIT_W-1:0] credit_threshold,
    input logic [dnb_reg_pkg::AXI_DATA_W_FIELD_W-1:0] partner_axi_data_w,
    // aclk has seen the link usable in the current epoch (returned through the event crossing)
    input logic drain_ok,
    // Crossing queues, write side: {epoch, entry}
    output logic aw_valid,
    input logic aw_ready,
    output logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::AX_ENTRY_W-1:0] aw_data,
    output logic w_valid,
    input logic w_ready,
    output logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::w_entry_w(CFG.axi_data_w)-1:0] w_data,
    output logic ar_valid,
    input logic ar_ready,
    output logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::AX_ENTRY_W-1:0] ar_data,
    output logic b_valid,
    input logic b_ready,
    output logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::B_ENTRY_W-1:0] b_data,
    output logic r_valid,
    input logic r_ready,
    output logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::r_entry_w(CFG.axi_data_w)-1:0] r_data,
    output logic s_valid,
    input logic s_ready,
    output logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::s_entry_w(CFG.axi_data_w)-1:0] s_data,
    // lclk events of this cycle and the lclk error report toward the event merge
    output logic [2:0] msg_errors,
    output logic [2:0] credit_errors,
    output logic report_valid,
    output dnb_reg_pkg::err_code_e report_code,
    output logic [dnb_rx_pkg::MSG_CTX_W-1:0] report_context,
    output logic [dnb_reg_pkg::ERR_MORE_W-1:0] report_more,
    // Ingress occupancies and pending credits (for the bound checker)
    output logic [dnb_pkg::NUM_POOLS-1:0][dnb_pkg::CREDIT_W:0] occupancy,
    output logic [dnb_pkg::NUM_POOLS-1:0] overflow,
    output logic [dnb_pkg::NUM_POOLS-1:0][dnb_pkg::CREDIT_W-1:0] pending
);

  localparam int unsigned WR_TAGS = CFG.wr_tags;
  localparam int unsigned RD_TAGS = CFG.rd_tags;
  localparam int NP = dnb_pkg::NUM_POOLS;
  localparam int UW = dnb_pkg::UNIT_W;
  localparam int DW = CFG.axi_data_w;
  localparam int SW = DW / 8;
  localparam int MAX_UNITS = dnb_pkg::max_msg_units(CFG);
  localparam int MSG_W = UW * MAX_UNITS;
  localparam int DATA_LSB = UW;  // data units follow the header unit
  localparam int EW = dnb_rx_pkg::EPOCH_W;
  localparam int AX_E = dnb_rx_pkg::AX_ENTRY_W;
  localparam int W_E = dnb_rx_pkg::w_entry_w(DW);
  localparam int B_E = dnb_rx_pkg::B_ENTRY_W;
  localparam int R_E = dnb_rx_pkg::r_entry_w(DW);
  localparam int S_E = dnb_rx_pkg::s_entry_w(DW);
  localparam int Q_AW = dnb_rx_pkg::Q_AW;
  localparam int Q_W = dnb_rx_pkg::Q_W;
  localparam int Q_AR = dnb_rx_pkg::Q_AR;
  localparam int Q_B = dnb_rx_pkg::Q_B;
  localparam int Q_R = dnb_rx_pkg::Q_R;
  localparam int Q_S = dnb_rx_pkg::Q_S;
  // Data-width ratios this die converts (its width over the partner's: 1, 2 or 4), never below
  // the narrowest protocol width.
  localparam int AXI_DATA_W_MIN = 256;
  localparam int NARROW_N = $clog2(DW / AXI_DATA_W_MIN) + 1;

  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_rx_lclk: illegal configuration record");
  end
  if (EW != link.EPOCH_W) begin : g_bad_epoch_w
    $error("dnb_rx_lclk: crossing epoch width differs from dnb_link_if");
  end
  if (req_rx.SLOTS != 2 || MSG_W != req_rx.UNITS_W) begin : g_bad_rx_if
    $error("dnb_rx_lclk: dnb_msg_rx_if layout differs from the one this unit expects");
  end

  // Link state
  logic                                                                       usable;
  logic                                                                       flush;
  logic                                                                       mismatch_drop;

  // Per slot: message kind
  dnb_pkg::msg_type_e [                             1:0]                      req_type;
  dnb_pkg::msg_type_e [                             1:0]                      rsp_type;
  dnb_pkg::msg_type_e [                             1:0]                      strm_type;
  logic               [                          NP-1:0][                1:0] match;
  logic               [                             1:0]                      req_other;
  dnb_pkg::ax_hdr_t   [                             1:0]                      req_hdr;
  logic               [                             1:0]                      req_tag_ok;
  logic               [                             1:0]                      rsp_other;
  logic               [                             1:0]                      strm_other;

  // Per slot: header units and entries
  dnb_pkg::w_hdr_t    [                             1:0]                      w_hdr;
  dnb_pkg::rb_hdr_t   [                             1:0]                      rb_hdr;
  dnb_pkg::s_hdr_t    [                             1:0]                      s_hdr;
  logic               [                             1:0][           AX_E-1:0] ax_entry;
  logic               [                             1:0][            W_E-1:0] w_entry;
  logic               [                             1:0][            B_E-1:0] b_entry;
  logic               [                             1:0][            R_E-1:0] r_entry;
  logic               [                             1:0][            S_E-1:0] s_entry;

  // Ingress inputs and outputs
  logic               [                          NP-1:0][                1:0] in_valid;
  logic               [                          NP-1:0][                1:0] in_drop;
  logic               [                          NP-1:0]                      out_valid;
  logic               [                          NP-1:0]                      out_ready;
  logic               [                          NP-1:0]                      freed;
  logic               [                             1:0][           AX_E-1:0] aw_in;
  logic               [                             1:0][           AX_E-1:0] ar_in;
  logic               [                             1:0][            W_E-1:0] w_in;
  logic               [                             1:0][            B_E-1:0] b_in;
  logic               [                             1:0][            R_E-1:0] r_in;
  logic               [                             1:0][            S_E-1:0] s_in;
  logic               [                        AX_E-1:0]                      aw_out;
  logic               [                        AX_E-1:0]                      ar_out;
  logic               [                         W_E-1:0]                      w_out;
  logic               [                         B_E-1:0]                      b_out;
  logic               [                         R_E-1:0]                      r_out;
  logic               [                         S_E-1:0]                      s_out;
  logic               [                          NP-1:0][dnb_pkg::CREDIT_W:0] occ;
  logic               [ $clog2(CFG.pool_wreq_hdr+2)-1:0]                      occ_aw;
  logic               [$clog2(CFG.pool_wreq_data+2)-1:0]                      occ_w;
  logic               [ $clog2(CFG.pool_rreq_hdr+2)-1:0]                      occ_ar;
  logic               [  $clog2(CFG.pool_rsp_hdr+2)-1:0]                      occ_b;
  logic               [ $clog2(CFG.pool_rsp_data+2)-1:0]                      occ_r;
  logic               [$clog2(CFG.pool_strm_data+2)-1:0]                      occ_s;

  // Events
  logic               [                             5:0]                      msg_err_slot;
  logic               [                          NP-1:0]                      pool_drop;
  logic               [                             2:0]                      first_drop_pool;
  logic               [       dnb_rx_pkg::MSG_CTX_W-1:0]                      mismatch_context;
  logic                                                                       mismatch_report;
  logic                                                                       mismatch_reported_q;

  // Data-width ratio (one-hot; a ratio this die does not convert selects ratio 1)
  logic               [                    NARROW_N-1:0]                      ratio_sel;

  // ---------------------------------------------------------------------------------------------
  // Link state: the buffers hold messages only while the link is usable
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    usable        = link.link_up && !link.width_mismatch && x_rst_n;
    flush         = !usable;
    mismatch_drop = link.link_up && link.width_mismatch && x_rst_n;
  end

  // The ratio is fixed while the link is up; it only selects among constant field positions.
  always_comb begin
    ratio_sel = '0;
    for (int n = 0; n < NARROW_N; n++) begin
      ratio_sel[n] = (int'(link.narrow_log2) == n);
    end
    if (ratio_sel == '0) begin
      ratio_sel[0] = 1'b1;
    end
  end

  // Field positions of a beat of DW >> n bits: data units follow the header unit, then the mask
  // units (keep before strobe for a stream beat).
  function automatic int mask_lsb(int n);
    return UW * (1 + dnb_tx_pkg::beat_units(DW >> n));
  endfunction

  function automatic int mask2_lsb(int n);
    return UW * (1 + dnb_tx_pkg::beat_units(DW >> n) + dnb_tx_pkg::mask_units(DW >> n));
  endfunction

  // Compact data: the beat's DW >> n data bits, zero above.
  function automatic logic [DW-1:0] compact_data(logic [DW-1:0] data, logic [NARROW_N-1:0] sel);
    logic [DW-1:0] d;
    d = '0;
    for (int n = 0; n < NARROW_N; n++) begin
      if (sel[n]) begin
        d = d | (data & ({DW{1'b1}} >> (DW - (DW >> n))));
      end
    end
    return d;
  endfunction

  // Compact mask from mask units at lsb(n) (second mask when second is set): SW >> n bits; all
  // ones there when absent.
  function automatic logic [SW-1:0] compact_mask(logic [MSG_W-1:0] msg, logic present, logic second,
                                                 logic [NARROW_N-1:0] sel);
    logic [SW-1:0] m;
    logic [SW-1:0] low;
    m = '0;
    for (int n = 0; n < NARROW_N; n++) begin
      low = {SW{1'b1}} >> (SW - (SW >> n));
      if (sel[n]) begin
        if (!present) begin
          m = m | low;
        end else if (second) begin
          m = m | (msg[mask2_lsb(n)+:SW] & low);
        end else begin
          m = m | (msg[mask_lsb(n)+:SW] & low);
        end
      end
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Message kinds per slot
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    match = '0;
    for (int s = 0; s < 2; s++) begin
      req_type[s] = dnb_pkg::msg_type_e'(req_rx.data[s][3:0]);
      rsp_type[s] = dnb_pkg::msg_type_e'(rsp_rx.data[s][3:0]);
      strm_type[s] = dnb_pkg::msg_type_e'(strm_rx.data[s][3:0]);
      // The completer side's issue tables hold this die's tag counts: an AW or AR with a larger
      // tag (a partner with more tags) is a message error and is dropped.
      req_hdr[s] = dnb_pkg::ax_hdr_t'(req_rx.data[s][UW-1:0]);
      req_tag_ok[s] = (req_type[s] == dnb_pkg::MSG_AW) ? (32'(req_hdr[s].tag) < WR_TAGS) :
          (req_type[s] == dnb_pkg::MSG_AR) ? (32'(req_hdr[s].tag) < RD_TAGS) : 1'b1;
      match[Q_AW][s] = req_rx.valid[s] && usable && req_tag_ok[s] &&
          (req_type[s] == dnb_pkg::MSG_AW);
      match[Q_W][s] = req_rx.valid[s] && usable && (req_type[s] == dnb_pkg::MSG_W);
      match[Q_AR][s] = req_rx.valid[s] && usable && req_tag_ok[s] &&
          (req_type[s] == dnb_pkg::MSG_AR);
      match[Q_B][s] = rsp_rx.valid[s] && usable && (rsp_type[s] == dnb_pkg::MSG_B);
      match[Q_R][s] = rsp_rx.valid[s] && usable && (rsp_type[s] == dnb_pkg::MSG_R);
      match[Q_S][s] = strm_rx.valid[s] && usable && (strm_type[s] == dnb_pkg::MSG_STREAM);
      // The unpacker routes by class, so another type here is a message error.
      req_other[s] = req_rx.valid[s] && usable &&
          (!req_tag_ok[s] ||
           !(req_type[s] inside {dnb_pkg::MSG_AW, dnb_pkg::MSG_W, dnb_pkg::MSG_AR}));
      rsp_other[s] = rsp_rx.valid[s] && usable &&
          !(rsp_type[s] inside {dnb_pkg::MSG_B, dnb_pkg::MSG_R});
      strm_other[s] = strm_rx.valid[s] && usable && (strm_type[s] != dnb_pkg::MSG_STREAM);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entries per slot
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      dnb_rx_pkg::w_meta_t w_meta;
      dnb_rx_pkg::b_entry_t b_ent;
      dnb_rx_pkg::r_meta_t r_meta;
      dnb_rx_pkg::s_meta_t s_meta;
      logic [SW-1:0] wstrb;
      logic [SW-1:0] tkeep;
      logic [SW-1:0] tstrb;

      ax_entry[s] = req_rx.data[s][AX_E-1:0];

      w_hdr[s] = dnb_pkg::w_hdr_t'(req_rx.data[s][UW-1:0]);
      wstrb = compact_mask(req_rx.data[s], w_hdr[s].strb_present, 1'b0, ratio_sel);
      w_meta.user = w_hdr[s].user;
      w_meta.last = w_hdr[s].last;
      w_meta.tag = w_hdr[s].tag;
      w_entry[s] = {wstrb, compact_data(req_rx.data[s][DATA_LSB+:DW], ratio_sel), w_meta};

      rb_hdr[s] = dnb_pkg::rb_hdr_t'(rsp_rx.data[s][UW-1:0]);
      b_ent.user = rb_hdr[s].user;
      b_ent.resp = rb_hdr[s].resp;
      b_ent.tag = rb_hdr[s].tag;
      b_entry[s] = b_ent;
      r_meta.user = rb_hdr[s].user;
      r_meta.resp = rb_hdr[s].resp;
      r_meta.last = rb_hdr[s].last;
      r_meta.tag = rb_hdr[s].tag;
      r_entry[s] = {compact_data(rsp_rx.data[s][DATA_LSB+:DW], ratio_sel), r_meta};

      // Keep units first when present; strobe units in their place when keep is absent.
      s_hdr[s] = dnb_pkg::s_hdr_t'(strm_rx.data[s][UW-1:0]);
      tkeep = compact_mask(strm_rx.data[s], s_hdr[s].keep_present, 1'b0, ratio_sel);
      tstrb =
          compact_mask(strm_rx.data[s], s_hdr[s].strb_present, s_hdr[s].keep_present, ratio_sel);
      s_meta.tuser = s_hdr[s].tuser;
      s_meta.tdest = s_hdr[s].tdest;
      s_meta.tid = s_hdr[s].tid;
      s_meta.last = s_hdr[s].last;
      s_entry[s] = {tstrb, tkeep, compact_data(strm_rx.data[s][DATA_LSB+:DW], ratio_sel), s_meta};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Compaction: the pool's first message goes to ingress slot 0 (slot 1 only with slot 0)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      in_valid[p][0] = match[p][0] || match[p][1];
      in_valid[p][1] = match[p][0] && match[p][1];
    end
    aw_in[0] = match[Q_AW][0] ? ax_entry[0] : ax_entry[1];
    aw_in[1] = ax_entry[1];
    ar_in[0] = match[Q_AR][0] ? ax_entry[0] : ax_entry[1];
    ar_in[1] = ax_entry[1];
    w_in[0]  = match[Q_W][0] ? w_entry[0] : w_entry[1];
    w_in[1]  = w_entry[1];
    b_in[0]  = match[Q_B][0] ? b_entry[0] : b_entry[1];
    b_in[1]  = b_entry[1];
    r_in[0]  = match[Q_R][0] ? r_entry[0] : r_entry[1];
    r_in[1]  = r_entry[1];
    s_in[0]  = match[Q_S][0] ? s_entry[0] : s_entry[1];
    s_in[1]  = s_entry[1];
  end

  // ---------------------------------------------------------------------------------------------
  // Ingress buffers, one per pool, sized to the pool
  // ---------------------------------------------------------------------------------------------
  dnb_rx_ingress #(
      .WIDTH(AX_E),
      .DEPTH(CFG.pool_wreq_hdr)
  ) u_aw_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid[Q_AW]),
      .in_data  (aw_in),
      .in_drop  (in_drop[Q_AW]),
      .out_valid(out_valid[Q_AW]),
      .out_ready(out_ready[Q_AW]),
      .out_data (aw_out),
      .occupancy(occ_aw)
  );

  dnb_rx_ingress #(
      .WIDTH(W_E),
      .DEPTH(CFG.pool_wreq_data)
  ) u_w_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid[Q_W]),
      .in_data  (w_in),
      .in_drop  (in_drop[Q_W]),
      .out_valid(out_valid[Q_W]),
      .out_ready(out_ready[Q_W]),
      .out_data (w_out),
      .occupancy(occ_w)
  );

  dnb_rx_ingress #(
      .WIDTH(AX_E),
      .DEPTH(CFG.pool_rreq_hdr)
  ) u_ar_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid[Q_AR]),
      .in_data  (ar_in),
      .in_drop  (in_drop[Q_AR]),
      .out_valid(out_valid[Q_AR]),
      .out_ready(out_ready[Q_AR]),
      .out_data (ar_out),
      .occupancy(occ_ar)
  );

  dnb_rx_ingress #(
      .WIDTH(B_E),
      .DEPTH(CFG.pool_rsp_hdr)
  ) u_b_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid[Q_B]),
      .in_data  (b_in),
      .in_drop  (in_drop[Q_B]),
      .out_valid(out_valid[Q_B]),
      .out_ready(out_ready[Q_B]),
      .out_data (b_out),
      .occupancy(occ_b)
  );

  dnb_rx_ingress #(
      .WIDTH(R_E),
      .DEPTH(CFG.pool_rsp_data)
  ) u_r_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid[Q_R]),
      .in_data  (r_in),
      .in_drop  (in_drop[Q_R]),
      .out_valid(out_valid[Q_R]),
      .out_ready(out_ready[Q_R]),
      .out_data (r_out),
      .occupancy(occ_r)
  );

  dnb_rx_ingress #(
      .WIDTH(S_E),
      .DEPTH(CFG.pool_strm_data)
  ) u_s_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid[Q_S]),
      .in_data  (s_in),
      .in_drop  (in_drop[Q_S]),
      .out_valid(out_valid[Q_S]),
      .out_ready(out_ready[Q_S]),
      .out_data (s_out),
      .occupancy(occ_s)
  );

  // ---------------------------------------------------------------------------------------------
  // Drain into the crossing queues: a write only in a cycle with the queue's ready high and with
  // aclk in the current epoch (an entry of a new epoch must not reach aclk before its view does,
  // or aclk would take it for an entry of an ended epoch and drop it)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    out_ready[Q_AW] = aw_ready && drain_ok;
    out_ready[Q_W]  = w_ready && drain_ok;
    out_ready[Q_AR] = ar_ready && drain_ok;
    out_ready[Q_B]  = b_ready && drain_ok;
    out_ready[Q_R]  = r_ready && drain_ok;
    out_ready[Q_S]  = s_ready && drain_ok;
    freed           = out_valid & out_ready;
    aw_valid        = freed[Q_AW];
    w_valid         = freed[Q_W];
    ar_valid        = freed[Q_AR];
    b_valid         = freed[Q_B];
    r_valid         = freed[Q_R];
    s_valid         = freed[Q_S];
    aw_data         = {link.epoch, aw_out};
    w_data          = {link.epoch, w_out};
    ar_data         = {link.epoch, ar_out};
    b_data          = {link.epoch, b_out};
    r_data          = {link.epoch, r_out};
    s_data          = {link.epoch, s_out};
  end

  dnb_rx_credit_return #(
      .CFG(CFG)
  ) u_credit_return (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .freed           (freed),
      .credit_timer    (credit_timer),
      .credit_threshold(credit_threshold),
      .cred_msg        (cred_msg),
      .pending         (pending)
  );

  // ---------------------------------------------------------------------------------------------
  // Events of this cycle and the lclk error report (the lowest error code wins)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    msg_err_slot = {strm_other, rsp_other, req_other};
    if (mismatch_drop) begin
      msg_err_slot = {strm_rx.valid, rsp_rx.valid, req_rx.valid};
    end
    for (int p = 0; p < NP; p++) begin
      pool_drop[p] = (in_drop[p] != '0);
    end
    // At most two messages per class arrive per cycle, so at most six are refused.
    msg_errors    = 3'(unsigned'($countones(msg_err_slot)));
    credit_errors = 3'(unsigned'($countones(in_drop)));
    first_drop_pool = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (pool_drop[p]) begin
        first_drop_pool = 3'(unsigned'(p));
      end
    end
  end

  // Context of a message error: the first offending slot in class order (REQ, RSP, STRM).
  always_comb begin
    mismatch_context = '0;
    for (int s = 1; s >= 0; s--) begin
      if (msg_err_slot[4+s]) begin
        mismatch_context = dnb_rx_pkg::msg_context(strm_type[s], strm_rx.data[s][15:8]);
      end
    end
    for (int s = 1; s >= 0; s--) begin
      if (msg_err_slot[2+s]) begin
        mismatch_context = dnb_rx_pkg::msg_context(rsp_type[s], rsp_rx.data[s][15:8]);
      end
    end
    for (int s = 1; s >= 0; s--) begin
      if (msg_err_slot[s]) begin
        mismatch_context = dnb_rx_pkg::msg_context(req_type[s], req_rx.data[s][15:8]);
      end
    end
  end

  // ERR_WIDTH_MISMATCH once per link up with unequal widths (rule E7); it has the highest code of
  // this unit's reports, so it waits for a cycle without another report.
  always_comb begin
    mismatch_report = mismatch_drop && !mismatch_reported_q && (msg_err_slot == '0) &&
        (pool_drop == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link.link_up) begin
      mismatch_reported_q <= 1'b0;
    end else if (mismatch_report) begin
      mismatch_reported_q <= 1'b1;
    end
  end

  // Every refused message is an error of its own: the report stands for the message errors and
  // the credit errors of its cycle, the ones not named counted in its further errors.
  always_comb begin
    report_valid   = 1'b0;
    report_code    = dnb_reg_pkg::ERR_NONE;
    report_context = '0;
    report_more    = '0;
    if (mismatch_report) begin
      report_valid   = 1'b1;
      report_code    = dnb_reg_pkg::ERR_WIDTH_MISMATCH;
      report_context = dnb_rx_pkg::MSG_CTX_W'(partner_axi_data_w);
    end
    if (msg_err_slot != '0) begin
      report_valid   = 1'b1;
      report_code    = dnb_reg_pkg::ERR_MSG_RSVD;
      report_context = mismatch_context;
    end else if (pool_drop != '0) begin
      report_valid   = 1'b1;
      report_code    = dnb_reg_pkg::ERR_CREDIT_OVERFLOW;
      report_context = dnb_rx_pkg::MSG_CTX_W'(first_drop_pool);
    end
    if ((msg_err_slot != '0) || (pool_drop != '0)) begin
      report_more = dnb_reg_pkg::ERR_MORE_W'(msg_errors) + dnb_reg_pkg::ERR_MORE_W'(credit_errors) -
          1'b1;
    end
  end

  // Message lengths follow from the headers; the header fields not listed in the entries are
  // type and reserved bits.
  (* maybe_unused *) logic unused_rx;
  assign unused_rx = (^req_rx.num_units) ^ (^rsp_rx.num_units) ^ (^strm_rx.num_units) ^ (^w_hdr) ^
      (^rb_hdr) ^ (^s_hdr);

  always_comb begin
    occ       = '0;
    occ[Q_AW] = (dnb_pkg::CREDIT_W + 1)'(occ_aw);
    occ[Q_W]  = (dnb_pkg::CREDIT_W + 1)'(occ_w);
    occ[Q_AR] = (dnb_pkg::CREDIT_W + 1)'(occ_ar);
    occ[Q_B]  = (dnb_pkg::CREDIT_W + 1)'(occ_b);
    occ[Q_R]  = (dnb_pkg::CREDIT_W + 1)'(occ_r);
    occ[Q_S]  = (dnb_pkg::CREDIT_W + 1)'(occ_s);
    occupancy = occ;
    overflow  = pool_drop;
  end

endmodule
