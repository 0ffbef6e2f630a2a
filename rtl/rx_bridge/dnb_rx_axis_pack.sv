// dnb_rx_axis_pack: m_axis width conversion from a narrower partner, and the m_axis register.
//
// Function: at narrow_log2 = 0 each piece is one m_axis transfer, loaded into the output
//   register. At narrow_log2 = n > 0 the pieces are the partner's transfers of P = DW/8 >> n bytes
//   in compact form (only lanes [0, P) are read); those of one TID and TDEST are packed into one
//   transfer, piece k into byte lanes [k*P, (k+1)*P), until a piece with TLAST or the 2**n-th
//   piece completes it (TLAST that of the last piece, TUSER that of the first). A piece of
//   another TID or TDEST first sends the partial transfer with TKEEP and TSTRB zero in the lanes
//   not filled (null bytes); so does clear (link loss), before any piece that follows it.
// Latency: one cycle from the completing piece to TVALID (n = 0: from every piece).
// Handshakes: piece valid/ready (ready may depend on the piece's TID, TDEST and TLAST); m_axis
//   valid/ready with valid and payload from registers. A piece is taken whenever it only extends
//   the partial transfer, and with the output register free or leaving when it sends one, so the
//   pieces of a stream are taken at one per cycle while m_axis takes a transfer per cycle.
// Reset: synchronous on control state (output valid, pieces filled, closing); payload registers
//   not reset.
module dnb_rx_axis_pack #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Ratio (fixed while the link is usable); link loss: the partial transfer is sent as it stands
    input  logic                [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    input  logic                                             clear,
    // Pieces (TID, TDEST and TUSER in the message field widths)
    input  logic                                             piece_valid,
    output logic                                             piece_ready,
    input  logic                [        CFG.axi_data_w-1:0] piece_data,
    input  logic                [      CFG.axi_data_w/8-1:0] piece_strb,
    input  logic                [      CFG.axi_data_w/8-1:0] piece_keep,
    input  dnb_rx_pkg::s_meta_t                              piece_meta,
    // AXI4-Stream output
    output logic                                             t_valid,
    input  logic                                             t_ready,
    output logic                [        CFG.axi_data_w-1:0] t_data,
    output logic                [      CFG.axi_data_w/8-1:0] t_strb,
    output logic                [      CFG.axi_data_w/8-1:0] t_keep,
    output dnb_rx_pkg::s_meta_t                              t_meta
);

  localparam int DW = CFG.axi_data_w;
  localparam int SB = DW / 8;
  localparam int NARROWEST_W = 256;  // smallest legal axi_data_w (dnb_pkg::cfg_error)
  localparam int MAX_LOG2 = $clog2(DW / NARROWEST_W);
  localparam int GROUPS = 1 << MAX_LOG2;  // lane groups of the narrowest width
  localparam int GW = NARROWEST_W;  // data bits of one group
  localparam int GS = NARROWEST_W / 8;  // keep/strobe bits of one group
  localparam int CNT_W = MAX_LOG2 + 1;  // pieces filled: 0 .. 2**MAX_LOG2

  if (DW % NARROWEST_W != 0 || MAX_LOG2 > dnb_pkg::NARROW_MAX_LOG2) begin : g_bad_w
    $error("dnb_rx_axis_pack: axi_data_w must be 256, 512 or 1024");
  end

  // Partial transfer: pieces [0, fill_q) filled, in lane groups
  logic                [ CNT_W-1:0]         fill_q;
  logic                [GROUPS-1:0]         grp_q;  // lane groups filled, whatever the ratio now
  logic                [GROUPS-1:0][GW-1:0] acc_data_q;
  logic                [GROUPS-1:0][GS-1:0] acc_keep_q;
  logic                [GROUPS-1:0][GS-1:0] acc_strb_q;
  dnb_rx_pkg::s_meta_t                      acc_meta_q;

  // Output register
  logic                                     valid_q;
  logic                [    DW-1:0]         data_q;
  logic                [    SB-1:0]         keep_q;
  logic                [    SB-1:0]         strb_q;
  dnb_rx_pkg::s_meta_t                      meta_q;

  logic                [ CNT_W-1:0]         pieces;  // 2**narrow_log2
  logic                                     active;
  logic                                     same;
  logic                                     closing_q;  // a link loss closes the partial
  logic                                     closing;
  logic                                     other;  // flush the partial first
  logic                                     flush;
  logic                                     complete;
  logic                                     fills;  // the piece is the last place
  logic                                     out_free;
  logic                                     send;  // output register loads
  logic                                     place;  // the piece is placed (acc or output)
  logic                                     keep_acc;  // placed piece stays in the partial
  logic                [ CNT_W-1:0]         slot;  // place of the piece
  logic                [GROUPS-1:0]         grp_filled;  // group holds an earlier piece
  logic                [GROUPS-1:0]         grp_at_slot;  // group belongs to the piece's slot
  logic                [GROUPS-1:0][GW-1:0] pc_data;  // group g's part of the piece at slot
  logic                [GROUPS-1:0][GS-1:0] pc_keep;
  logic                [GROUPS-1:0][GS-1:0] pc_strb;
  logic                [GROUPS-1:0][GW-1:0] mrg_data;  // partial transfer with the piece
  logic                [GROUPS-1:0][GS-1:0] mrg_keep;
  logic                [GROUPS-1:0][GS-1:0] mrg_strb;
  dnb_rx_pkg::s_meta_t                      mrg_meta;

  // ---------------------------------------------------------------------------------------------
  // Decision: extend the partial transfer, complete it, or flush it first
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    pieces = CNT_W'(1'b1) << narrow_log2;
    active = (fill_q != '0);
    // After a link loss the partial transfer goes out as it stands, before any later piece.
    closing = active && (closing_q || clear);
    same = active && !closing && (piece_meta.tid == acc_meta_q.tid) &&
        (piece_meta.tdest == acc_meta_q.tdest);
    other = active && !same;
    slot = other ? '0 : fill_q;
    fills = (slot + 1'b1) == pieces;
    out_free = !valid_q || t_ready;
  end

  // A flush sends the partial transfer; a following piece without TLAST starts the next partial
  // in the same cycle, one with TLAST waits for the next cycle. Otherwise a piece with TLAST, or
  // one that fills the last place, completes the transfer.
  always_comb begin
    flush = other && out_free && (closing || piece_valid);
    complete = piece_valid && !other && out_free && (piece_meta.last || fills);
    send = flush || complete;
    place = piece_valid &&
        (other ? (flush && !piece_meta.last) : (out_free || !(piece_meta.last || fills)));
    keep_acc = place && (other || !(piece_meta.last || fills));
    piece_ready = place;
  end

  // ---------------------------------------------------------------------------------------------
  // Placement by lane group: at ratio 2**n a piece spans 2**(MAX_LOG2-n) groups; group g belongs
  // to slot g >> (MAX_LOG2-n) and takes the piece's group g mod 2**(MAX_LOG2-n)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    grp_filled = grp_q;
    grp_at_slot = '0;
    pc_data = '0;
    pc_keep = '0;
    pc_strb = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int n = 0; n <= MAX_LOG2; n++) begin
        if (int'(narrow_log2) == n) begin
          grp_at_slot[g] = CNT_W'(unsigned'(g) >> (MAX_LOG2 - n)) == slot;
          pc_data[g]     = piece_data[(g&((1<<(MAX_LOG2-n))-1))*GW+:GW];
          pc_keep[g]     = piece_keep[(g&((1<<(MAX_LOG2-n))-1))*GS+:GS];
          pc_strb[g]     = piece_strb[(g&((1<<(MAX_LOG2-n))-1))*GS+:GS];
        end
      end
    end
  end

  // Transfer sent: the filled groups, then (unless flushing) the piece at its slot, the rest zero.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (grp_filled[g]) begin
        mrg_data[g] = acc_data_q[g];
        mrg_keep[g] = acc_keep_q[g];
        mrg_strb[g] = acc_strb_q[g];
      end else if (!other && grp_at_slot[g]) begin
        mrg_data[g] = pc_data[g];
        mrg_keep[g] = pc_keep[g];
        mrg_strb[g] = pc_strb[g];
      end else begin
        mrg_data[g] = '0;
        mrg_keep[g] = '0;
        mrg_strb[g] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Meta of the transfer sent: a flush sends the partial one (TLAST 0)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (other) begin
      mrg_meta      = acc_meta_q;
      mrg_meta.last = 1'b0;
    end else begin
      mrg_meta       = piece_meta;
      mrg_meta.tuser = active ? acc_meta_q.tuser : piece_meta.tuser;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      closing_q <= 1'b0;
      fill_q    <= '0;
      grp_q     <= '0;
    end else begin
      valid_q   <= send || (valid_q && !t_ready);
      closing_q <= closing && !flush;
      if (keep_acc) begin
        fill_q <= slot + 1'b1;
        grp_q  <= (other ? '0 : grp_q) | grp_at_slot;
      end else if (send) begin
        fill_q <= '0;
        grp_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      data_q <= mrg_data;
      keep_q <= mrg_keep;
      strb_q <= mrg_strb;
      meta_q <= mrg_meta;
    end
  end

  // The partial transfer: a group is written only when the piece is placed in it.
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (keep_acc && grp_at_slot[g]) begin
        acc_data_q[g] <= pc_data[g];
        acc_keep_q[g] <= pc_keep[g];
        acc_strb_q[g] <= pc_strb[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keep_acc && (slot == '0)) begin
      acc_meta_q <= piece_meta;
    end
  end

  always_comb begin
    t_valid = valid_q;
    t_data  = data_q;
    t_keep  = keep_q;
    t_strb  = strb_q;
    t_meta  = meta_q;
  end

endmodule
