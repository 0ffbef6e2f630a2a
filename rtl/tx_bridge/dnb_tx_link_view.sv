// dnb_tx_link_view: aclk copy of the link status (crossing X7) and the link-loss decision.
//
// Function: the lclk side holds the last status word {link_up, width_mismatch, epoch,
//   narrow_log2, partner_tags} sent (the last two 0 while the link is down) and,
//   whenever the current word differs and no word is in flight, captures the current word and
//   sends it through dnb_cdc_handshake, so aclk always ends at the latest value and sees every
//   epoch change. The aclk copy reads link_up = 0 while the crossing reset is asserted.
//   link_lost is high in the first aclk cycle that sees the link not usable or a new epoch after a
//   usable one (also when the crossing reset clears the copy); send_ok = usable and not link_lost:
//   only then does the TX bridge forward a request or a response. narrow_log2 and partner_tags
//   (the partner's RSP_HDR pool) are the aclk copies for the data-width converters.
// Latency: about 2 lclk + 3 aclk cycles from a status change to the aclk copy.
// Handshakes: none at the ports; the copy and link_lost are registers or functions of registers.
// Reset: lclk side and aclk copy on the crossing resets; link_lost state on a_rst_n.
module dnb_tx_link_view (
    // lclk: status source
    input  logic                              lclk,
    input  logic                              lx_rst_n,
    input  logic                              l_link_up,
    input  logic                              l_width_mismatch,
    input  logic [   dnb_tx_pkg::EPOCH_W-1:0] l_epoch,
    input  logic [dnb_pkg::NARROW_LOG2_W-1:0] l_narrow_log2,
    input  logic [     dnb_pkg::CREDIT_W-1:0] l_partner_tags,
    // aclk: clock, domain reset and crossing reset
    input  logic                              aclk,
    input  logic                              a_rst_n,
    input  logic                              ax_rst_n,
    // aclk: link view
    output logic                              usable,
    output logic [   dnb_tx_pkg::EPOCH_W-1:0] epoch,
    output logic                              link_lost,
    output logic                              send_ok,
    output logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    output logic [     dnb_pkg::CREDIT_W-1:0] partner_tags
);

  localparam int WORD_W = $bits(dnb_tx_pkg::link_word_t);

  // lclk side
  dnb_tx_pkg::link_word_t                           l_current;
  dnb_tx_pkg::link_word_t                           l_sent_q;
  dnb_tx_pkg::link_word_t                           l_pend_word_q;
  logic                                             l_pend_valid_q;
  logic                                             l_src_ready;
  logic                                             l_start;
  logic                                             l_done;

  // aclk side
  logic                                             a_dst_valid;
  logic                   [             WORD_W-1:0] a_dst_data;
  dnb_tx_pkg::link_word_t                           a_word_q;
  logic                                             prev_usable_q;
  logic                   [dnb_tx_pkg::EPOCH_W-1:0] prev_epoch_q;

  // ---------------------------------------------------------------------------------------------
  // lclk: capture a changed word when idle, hold it until the crossing takes it
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    l_current.link_up        = l_link_up;
    l_current.width_mismatch = l_width_mismatch;
    l_current.epoch          = l_epoch;
    l_current.narrow_log2    = l_link_up ? l_narrow_log2 : '0;
    l_current.partner_tags   = l_link_up ? l_partner_tags : '0;
    l_start                  = !l_pend_valid_q && (l_current != l_sent_q);
    l_done                   = l_pend_valid_q && l_src_ready;
  end

  always_ff @(posedge lclk) begin
    if (!lx_rst_n) begin
      l_pend_valid_q <= 1'b0;
      l_sent_q       <= '0;
    end else begin
      if (l_start) begin
        l_pend_valid_q <= 1'b1;
      end else if (l_done) begin
        l_pend_valid_q <= 1'b0;
      end
      if (l_done) begin
        l_sent_q <= l_pend_word_q;
      end
    end
  end

  always_ff @(posedge lclk) begin
    if (l_start) begin
      l_pend_word_q <= l_current;
    end
  end

  dnb_cdc_handshake #(
      .WIDTH(WORD_W)
  ) u_status_cdc (
      .src_clk  (lclk),
      .src_rst_n(lx_rst_n),
      .src_valid(l_pend_valid_q),
      .src_ready(l_src_ready),
      .src_data (l_pend_word_q),
      .dst_clk  (aclk),
      .dst_rst_n(ax_rst_n),
      .dst_valid(a_dst_valid),
      .dst_ready(1'b1),
      .dst_data (a_dst_data)
  );

  // ---------------------------------------------------------------------------------------------
  // aclk: the copy (cleared by the crossing reset) and the loss detection (domain reset)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge aclk) begin
    if (!ax_rst_n) begin
      a_word_q <= '0;
    end else if (a_dst_valid) begin
      a_word_q <= dnb_tx_pkg::link_word_t'(a_dst_data);
    end
  end

  always_comb begin
    usable       = a_word_q.link_up && !a_word_q.width_mismatch;
    epoch        = a_word_q.epoch;
    link_lost    = prev_usable_q && (!usable || (epoch != prev_epoch_q));
    send_ok      = usable && !link_lost;
    narrow_log2  = a_word_q.narrow_log2;
    partner_tags = a_word_q.partner_tags;
  end

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      prev_usable_q <= 1'b0;
      prev_epoch_q  <= '0;
    end else begin
      prev_usable_q <= usable;
      prev_epoch_q  <= epoch;
    end
  end

endmodule
