// dnb_adapter_sva_nop: test observer bound into every dnb_d2d_top: it counts, per die, the flits
// the retry engine hands to the gearbox by type (NOP, payload) and the FDI beats it takes, and
// follows the receiver state NAK_SENT (entries, longest stay in link-clock cycles), in
// dnb_adapter_sva_pkg, where tests read them (err_nop_idle_f256, err_nop_idle_f68: the NOP that
// carries the next sequence number, chapter "Die-to-die adapter", TF5 and TR9). It drives nothing.
// With the plusarg +RETRY_TRACE it prints one line per flit sent and received (header, the receive
// gearbox's CRC and framing flags), per ack or nak the transmitter takes, and per change of
// NAK_SENT and of the F68 receive gearbox's RESYNC, for reading a failing seed.
// Latency: the counts are updated at the clock edge of the event. Handshakes: observes
// tx_flit_valid/tx_flit_ready and lp_valid/pl_trdy.
module dnb_adapter_sva_nop (
    input logic        clk,
    input logic        rst_n,
    // Retry engine transmit flit stream and its effective format
    input logic        tx_flit_valid,
    input logic        tx_flit_ready,
    input logic [31:0] tx_flit_hdr,
    input logic        seq_fmt,
    // FDI transmit handshake
    input logic        lp_valid,
    input logic        pl_trdy,
    // Received flits (header; flit error flags) and the F68 receive gearbox's RESYNC
    input logic        rx_flit_valid,
    input logic [31:0] rx_flit_hdr,
    input logic        rx_flit_bad,
    input logic        rx_resync,
    // Acks and naks taken by the transmitter
    input logic        ack_valid,
    input logic        ack_nak,
    input logic [ 7:0] ack_seq,
    // Receiver state: NORMAL (1) or NAK_SENT (0)
    input logic        rx_normal
);

  import dnb_pkg::*;

  int die_idx;
  longint cycle = 0;
  bit trace = 1'b0;
  logic resync_q = 1'b0;
  logic [1:0] tx_flit_type;

  assign tx_flit_type = tx_flit_hdr[1:0];

  initial begin
    die_idx = dnb_adapter_sva_pkg::die_of($sformatf("%m"));
    trace   = $test$plusargs("RETRY_TRACE");
  end

  // The trace reads the NAK_SENT state of the previous cycle, before the update below.
  always @(posedge clk) begin
    if (trace && rst_n === 1'b1) begin
      if (tx_flit_valid === 1'b1 && tx_flit_ready === 1'b1 && seq_fmt === 1'b1) begin
        $display("RETRY_TRACE die %0d cycle %0d tx hdr %08h", die_idx, cycle, tx_flit_hdr);
      end
      if (rx_flit_valid === 1'b1 && seq_fmt === 1'b1) begin
        $display("RETRY_TRACE die %0d cycle %0d rx hdr %08h%s", die_idx, cycle, rx_flit_hdr,
                 rx_flit_bad ? " flit error" : "");
      end
      if (ack_valid === 1'b1) begin
        $display("RETRY_TRACE die %0d cycle %0d takes %s %0d", die_idx, cycle,
                 ack_nak ? "nak" : "ack", ack_seq);
      end
      if (rx_resync !== resync_q) begin
        $display("RETRY_TRACE die %0d cycle %0d RESYNC %0b", die_idx, cycle, rx_resync);
      end
      if ((rx_normal === 1'b0) != dnb_adapter_sva_pkg::in_nak_sent[die_idx]) begin
        $display("RETRY_TRACE die %0d cycle %0d %s", die_idx, cycle,
                 rx_normal === 1'b0 ? "NAK_SENT" : "NORMAL");
      end
    end
    resync_q <= rx_resync;
    cycle++;
    dnb_adapter_sva_pkg::obs_cycle[die_idx] = cycle;
    if (rst_n === 1'b1) begin
      if (tx_flit_valid === 1'b1 && tx_flit_ready === 1'b1 && seq_fmt === 1'b1) begin
        if (tx_flit_type == FLIT_NOP) dnb_adapter_sva_pkg::nop_tx[die_idx]++;
        if (tx_flit_type == FLIT_PAYLOAD) dnb_adapter_sva_pkg::payload_tx[die_idx]++;
      end
      if (lp_valid === 1'b1 && pl_trdy === 1'b1) dnb_adapter_sva_pkg::beats_taken[die_idx]++;
      if (rx_normal === 1'b0 && !dnb_adapter_sva_pkg::in_nak_sent[die_idx]) begin
        dnb_adapter_sva_pkg::in_nak_sent[die_idx] = 1'b1;
        dnb_adapter_sva_pkg::nak_sent_since[die_idx] = cycle;
        dnb_adapter_sva_pkg::nak_sent_entries[die_idx]++;
      end else if (rx_normal !== 1'b0 && dnb_adapter_sva_pkg::in_nak_sent[die_idx]) begin
        dnb_adapter_sva_pkg::nak_sent_longest[die_idx] =
            dnb_adapter_sva_pkg::nak_sent_longest_now(die_idx);
        dnb_adapter_sva_pkg::in_nak_sent[die_idx] = 1'b0;
      end
    end
  end

endmodule

bind dnb_d2d_top dnb_adapter_sva_nop u_adapter_sva_nop (
    .clk          (lclk),
    .rst_n        (l_rst_sync_n),
    .tx_flit_valid(u_adapter.u_retry.tx_flit_valid),
    .tx_flit_ready(u_adapter.u_retry.tx_flit_ready),
    .tx_flit_hdr  (u_adapter.u_retry.tx_flit[31:0]),
    .seq_fmt      (u_adapter.u_retry.seq_fmt),
    .lp_valid     (u_fdi.lp_valid),
    .pl_trdy      (u_fdi.pl_trdy),
    .rx_flit_valid(u_adapter.u_retry.rx_flit_valid),
    .rx_flit_hdr  (u_adapter.u_retry.rx_flit[31:0]),
    .rx_flit_bad  (u_adapter.u_retry.rx_flit_err || u_adapter.u_retry.rx_flit_crc_bad),
    .rx_resync    (u_adapter.unused_rx_resync),
    .ack_valid    (u_adapter.u_retry.ack_valid),
    .ack_nak      (u_adapter.u_retry.ack_nak),
    .ack_seq      (u_adapter.u_retry.ack_seq),
    .rx_normal    (u_adapter.u_retry.rx_normal)
);
