// dnb_rx_issue_table: manager-port issue table of one direction (writes or reads), per tag value.
//
// Function: one issued flag and one stale flag per tag value below TAGS (the partner's tags are
//   the m_axi IDs and are below this die's tag count of the direction; the RX bridge drops a
//   request with a larger tag as a message error, so no other value reaches the table). The AW
//   (AR) handshake sets issued, and stale when the request belongs to an ended epoch; a link loss
//   marks every issued entry stale; the completion report of the TX bridge (B handshake, or R
//   handshake with RLAST, one cycle later) clears both. stale tells the TX bridge to discard the
//   response and holds back a request of the new epoch that uses the same tag value. A stale
//   flag instead of the epoch of issue cannot alias when the 4-bit epoch wraps.
// Latency: flags change on the edge after the event.
// Handshakes: none; a completion never meets an issue of the same tag value (a tag value is
//   issued again only after its completion has cleared it).
// Reset: synchronous; nothing issued.
module dnb_rx_issue_table #(
    parameter int unsigned TAGS = 64
) (
    // Clock and reset (aclk)
    input  logic                         clk,
    input  logic                         rst_n,
    // Link loss seen by aclk
    input  logic                         link_lost,
    // Handshake on m_axi AW or AR
    input  logic                         issue_valid,
    input  logic [dnb_rx_pkg::TAG_W-1:0] issue_tag,
    input  logic                         issue_old,
    // Completion reported by the TX bridge
    input  logic                         done_valid,
    input  logic [dnb_rx_pkg::TAG_W-1:0] done_tag,
    // Tag values issued in an older epoch
    output logic [             TAGS-1:0] stale
);

  localparam int unsigned TAGV = TAGS;
  localparam int TW = dnb_rx_pkg::TAG_W;

  if ((TAGV < 1) || (TAGV > (1 << TW))) begin : g_bad_tag_space
    $error("dnb_rx_issue_table: TAGS must be between 1 and the message tag field's range");
  end

  logic [TAGV-1:0] issued_q;
  logic [TAGV-1:0] issued_d;
  logic [TAGV-1:0] stale_q;
  logic [TAGV-1:0] stale_d;

  always_comb begin
    for (int unsigned v = 0; v < TAGV; v++) begin
      issued_d[v] = issued_q[v];
      stale_d[v]  = stale_q[v];
      if (issue_valid && (issue_tag == TW'(v))) begin
        issued_d[v] = 1'b1;
        stale_d[v]  = issue_old;
      end else if (done_valid && (done_tag == TW'(v))) begin
        issued_d[v] = 1'b0;
        stale_d[v]  = 1'b0;
      end else if (link_lost) begin
        stale_d[v] = stale_q[v] || issued_q[v];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      stale_q  <= '0;
    end else begin
      issued_q <= issued_d;
      stale_q  <= stale_d;
    end
  end

  assign stale = stale_q;

endmodule
