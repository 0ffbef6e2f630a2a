// dnb_tx_axis_split_sva: bound checker of dnb_tx_axis_split (s_axis width conversion).
//
// Checks: s_axis TVALID and payload held until TREADY (the source's AXI4-Stream rule); a piece
//   offered with piece_ready low stays, unchanged, unless the transfer is discarded (drop) or the
//   link stops being usable (send_ok low); narrow_log2 within the ratios of the width and stable
//   while a transfer is held and the link usable; pieces in compact form (nothing above the
//   partner's width) with keep_full/strb_full equal to the AND of the piece's bits; no byte lost,
//   duplicated or reordered: every kept byte of an accepted transfer leaves in a piece, in order,
//   with its TSTRB, TID, TDEST and TUSER, and TLAST on the piece that ends its transfer (shadow
//   queue of bytes and TLAST marks; a discarded transfer's bytes are removed).
// Attached to every dnb_tx_axis_split by the bind at the end of this file.
module dnb_tx_axis_split_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              send_ok,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    input logic                              hold_q,
    input logic                              s_axis_tvalid,
    input logic                              s_axis_tready,
    input logic [        CFG.axi_data_w-1:0] s_axis_tdata,
    input logic [      CFG.axi_data_w/8-1:0] s_axis_tstrb,
    input logic [      CFG.axi_data_w/8-1:0] s_axis_tkeep,
    input logic                              s_axis_tlast,
    input logic [         CFG.axis_id_w-1:0] s_axis_tid,
    input logic [       CFG.axis_dest_w-1:0] s_axis_tdest,
    input logic [       CFG.axis_user_w-1:0] s_axis_tuser,
    input logic                              piece_valid,
    input logic                              piece_ready,
    input logic [        CFG.axi_data_w-1:0] piece_data,
    input logic [      CFG.axi_data_w/8-1:0] piece_strb,
    input logic [      CFG.axi_data_w/8-1:0] piece_keep,
    input logic                              piece_keep_full,
    input logic                              piece_strb_full,
    input logic                              piece_last,
    input logic [         CFG.axis_id_w-1:0] piece_id,
    input logic [       CFG.axis_dest_w-1:0] piece_dest,
    input logic [       CFG.axis_user_w-1:0] piece_user,
    input logic                              drop
);

  localparam int DW = CFG.axi_data_w;
  localparam int SB = DW / 8;
  localparam int MAX_LOG2 = $clog2(DW / 256);

  // One kept byte, or (mark) the end of a TLAST transfer.
  typedef struct packed {
    logic                       mark;
    logic [7:0]                 data;
    logic                       strb;
    logic [CFG.axis_id_w-1:0]   id;
    logic [CFG.axis_dest_w-1:0] dest;
    logic [CFG.axis_user_w-1:0] user;
  } entry_t;

  logic fire;
  logic piece_fire;
  int unsigned pbytes;
  logic [SB-1:0] low_mask;  // the partner's byte lanes
  assign fire       = s_axis_tvalid && s_axis_tready;
  assign piece_fire = piece_valid && piece_ready;
  assign pbytes     = unsigned'(SB) >> narrow_log2;
  assign low_mask   = {SB{1'b1}} >> (unsigned'(SB) - pbytes);

  a_axis_held :
  assert property (@(posedge clk) disable iff (!rst_n) (s_axis_tvalid && !s_axis_tready) |=>
                   (s_axis_tvalid && $stable(
      {s_axis_tdata, s_axis_tstrb, s_axis_tkeep, s_axis_tlast, s_axis_tid, s_axis_tdest,
       s_axis_tuser}
  )));

  a_piece_held :
  assert property (@(posedge clk) disable iff (!rst_n) (piece_valid && !piece_ready) |=>
                   (drop || !send_ok || (piece_valid && $stable(
      {piece_data, piece_strb, piece_keep, piece_last, piece_id, piece_dest, piece_user}
  ))));

  a_ratio_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(narrow_log2) <= MAX_LOG2);

  // The ratio changes only with a new link view, where send_ok is low and the held transfer is
  // discarded.
  a_ratio_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_q && $past(
      hold_q
  ) && send_ok) |-> $stable(
      narrow_log2
  ));

  a_piece_needs_link :
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid |-> send_ok);

  entry_t shadow[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (piece_valid) begin
        for (int b = 0; b < SB; b++) begin
          if (b >= int'(pbytes)) begin
            a_compact :
            assert (!piece_keep[b] && !piece_strb[b] && (piece_data[8*b+:8] == 8'h00))
            else $error("dnb_tx_axis_split_sva: piece not in compact form (byte lane %0d)", b);
          end
        end
        a_keep_full :
        assert (piece_keep_full == ((piece_keep | ~low_mask) == '1))
        else $error("dnb_tx_axis_split_sva: keep_full disagrees with the piece's TKEEP");
        a_strb_full :
        assert (piece_strb_full == ((piece_strb | ~low_mask) == '1))
        else $error("dnb_tx_axis_split_sva: strb_full disagrees with the piece's TSTRB");
      end
      // A discarded transfer: the held one (its bytes are all that is queued), or one taken while
      // the link is not usable (never queued).
      if (drop && !(fire && !send_ok)) begin
        shadow.delete();
      end
      // At ratio 1 the piece of a transfer leaves in its own handshake cycle: queue first.
      if (fire && send_ok) begin
        for (int b = 0; b < SB; b++) begin
          if (s_axis_tkeep[b]) begin
            shadow.push_back('{1'b0, s_axis_tdata[8*b+:8], s_axis_tstrb[b], s_axis_tid,
                             s_axis_tdest, s_axis_tuser});
          end
        end
        if (s_axis_tlast) begin
          shadow.push_back('{1'b1, 8'h00, 1'b0, s_axis_tid, s_axis_tdest, s_axis_tuser});
        end
      end
      if (piece_fire) begin
        for (int b = 0; b < SB; b++) begin
          if (piece_keep[b]) begin
            if (shadow.size() == 0) begin
              $error("dnb_tx_axis_split_sva: a piece carries a byte that was never accepted");
            end else begin
              a_byte_order :
              assert (!shadow[0].mark && shadow[0].data == piece_data[8*b+:8] &&
                      shadow[0].strb == piece_strb[b] && shadow[0].id == piece_id &&
                      shadow[0].dest == piece_dest && shadow[0].user == piece_user)
              else $error("dnb_tx_axis_split_sva: byte lost, reordered or changed (lane %0d)", b);
              void'(shadow.pop_front());
            end
          end
        end
        if (piece_last) begin
          a_last_mark :
          assert (shadow.size() > 0 && shadow[0].mark && shadow[0].id == piece_id &&
                  shadow[0].dest == piece_dest)
          else $error("dnb_tx_axis_split_sva: TLAST on a piece that does not end its transfer");
          if (shadow.size() > 0) begin
            void'(shadow.pop_front());
          end
        end
      end
    end
  end

endmodule

bind dnb_tx_axis_split dnb_tx_axis_split_sva #(
    .CFG(CFG)
) u_dnb_tx_axis_split_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .send_ok        (send_ok),
    .narrow_log2    (narrow_log2),
    .hold_q         (hold_q),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tstrb   (s_axis_tstrb),
    .s_axis_tkeep   (s_axis_tkeep),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tid     (s_axis_tid),
    .s_axis_tdest   (s_axis_tdest),
    .s_axis_tuser   (s_axis_tuser),
    .piece_valid    (piece_valid),
    .piece_ready    (piece_ready),
    .piece_data     (piece_data),
    .piece_strb     (piece_strb),
    .piece_keep     (piece_keep),
    .piece_keep_full(piece_keep_full),
    .piece_strb_full(piece_strb_full),
    .piece_last     (piece_last),
    .piece_id       (piece_id),
    .piece_dest     (piece_dest),
    .piece_user     (piece_user),
    .drop           (drop)
);
