// dnb_rx_axis_pack_sva: bound checker of dnb_rx_axis_pack (m_axis width conversion).
//
// Checks: m_axis TVALID and payload held until TREADY (AXI4-Stream); narrow_log2 within the ratios
//   of the width; a piece is taken only when offered; no byte lost, duplicated or reordered: every
//   kept byte of an accepted piece (the partner's lanes only) leaves on m_axis in order with its
//   TSTRB, TID and TDEST, and TLAST on the transfer that ends the piece's packet (shadow queue of
//   bytes and TLAST marks); a transfer on m_axis carries no kept byte that was not accepted.
// Attached to every dnb_rx_axis_pack by the bind at the end of this file.
module dnb_rx_axis_pack_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    input logic                                             piece_valid,
    input logic                                             piece_ready,
    input logic                [        CFG.axi_data_w-1:0] piece_data,
    input logic                [      CFG.axi_data_w/8-1:0] piece_strb,
    input logic                [      CFG.axi_data_w/8-1:0] piece_keep,
    input dnb_rx_pkg::s_meta_t                              piece_meta,
    input logic                                             t_valid,
    input logic                                             t_ready,
    input logic                [        CFG.axi_data_w-1:0] t_data,
    input logic                [      CFG.axi_data_w/8-1:0] t_strb,
    input logic                [      CFG.axi_data_w/8-1:0] t_keep,
    input dnb_rx_pkg::s_meta_t                              t_meta
);

  localparam int DW = CFG.axi_data_w;
  localparam int SB = DW / 8;
  localparam int MAX_LOG2 = $clog2(DW / 256);

  typedef struct packed {
    logic       mark;
    logic [7:0] data;
    logic       strb;
    logic [7:0] id;
    logic [7:0] dest;
  } entry_t;

  int unsigned pbytes;
  assign pbytes = unsigned'(SB) >> narrow_log2;

  a_axis_held :
  assert
      property (@(posedge clk) disable iff (!rst_n) (t_valid && !t_ready) |=> (t_valid && $stable(
      {t_data, t_strb, t_keep, t_meta}
  )));

  a_ratio_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(narrow_log2) <= MAX_LOG2);

  a_ready_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n) piece_ready |-> piece_valid);

  entry_t shadow[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (piece_valid && piece_ready) begin
        for (int b = 0; b < int'(pbytes); b++) begin
          if (piece_keep[b]) begin
            shadow.push_back('{1'b0, piece_data[8*b+:8], piece_strb[b], piece_meta.tid,
                             piece_meta.tdest});
          end
        end
        if (piece_meta.last) begin
          shadow.push_back('{1'b1, 8'h00, 1'b0, piece_meta.tid, piece_meta.tdest});
        end
      end
      if (t_valid && t_ready) begin
        for (int b = 0; b < SB; b++) begin
          if (t_keep[b]) begin
            if (shadow.size() == 0) begin
              $error("dnb_rx_axis_pack_sva: a transfer carries a byte that was never accepted");
            end else begin
              a_byte_order :
              assert (!shadow[0].mark && shadow[0].data == t_data[8*b+:8] && shadow[0].strb ==
                      t_strb[b] && shadow[0].id == t_meta.tid && shadow[0].dest == t_meta.tdest)
              else $error("dnb_rx_axis_pack_sva: byte lost, reordered or changed (lane %0d)", b);
              void'(shadow.pop_front());
            end
          end
        end
        if (t_meta.last) begin
          a_last_mark :
          assert (shadow.size() > 0 && shadow[0].mark && shadow[0].id == t_meta.tid &&
                  shadow[0].dest == t_meta.tdest)
          else $error("dnb_rx_axis_pack_sva: TLAST on a transfer that does not end its packet");
          if (shadow.size() > 0) begin
            void'(shadow.pop_front());
          end
        end
      end
    end
  end

endmodule

bind dnb_rx_axis_pack dnb_rx_axis_pack_sva #(
    .CFG(CFG)
) u_dnb_rx_axis_pack_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .narrow_log2(narrow_log2),
    .piece_valid(piece_valid),
    .piece_ready(piece_ready),
    .piece_data (piece_data),
    .piece_strb (piece_strb),
    .piece_keep (piece_keep),
    .piece_meta (piece_meta),
    .t_valid    (t_valid),
    .t_ready    (t_ready),
    .t_data     (t_data),
    .t_strb     (t_strb),
    .t_keep     (t_keep),
    .t_meta     (t_meta)
);
