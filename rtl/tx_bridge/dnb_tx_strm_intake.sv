// dnb_tx_strm_intake: s_axis intake and stream message build.
//
// Function: dnb_tx_axis_split turns each s_axis transfer into pieces of the partner's width (the
//   transfer itself when the partner is not narrower, narrow_log2 = 0). Each piece becomes one
//   stream message: header (TID, TDEST, TUSER, TLAST and the keep/strobe presence flags), d data
//   units, keep units only when the piece's TKEEP is not all ones, then strobe units only when its
//   TSTRB is not all ones, d and m (mask units) of the partner's width (dnb_pkg::data_units_narrow,
//   strb_units_narrow); with the aclk epoch it is written into the stream crossing queue. While
//   send_ok is low every transfer is taken and discarded, and counted (drop).
// Latency: narrow_log2 = 0: the message is written on the edge of the s_axis handshake; else the
//   first piece one edge later, then one piece per cycle.
// Handshakes: s_axis valid/ready (TREADY from registers only); the queue write is an enable of a
//   cycle with the queue's ready high, so it never waits.
// Reset: control state of the split on rst_n; run holds TREADY low while the domain is in reset.
module dnb_tx_strm_intake #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    // Domain state and link view
    input  logic                                                                run,
    input  logic                                                                send_ok,
    input  logic [                                     dnb_tx_pkg::EPOCH_W-1:0] epoch,
    input  logic [                                  dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    // AXI4-Stream input
    input  logic                                                                s_axis_tvalid,
    output logic                                                                s_axis_tready,
    input  logic [                                          CFG.axi_data_w-1:0] s_axis_tdata,
    input  logic [                                        CFG.axi_data_w/8-1:0] s_axis_tstrb,
    input  logic [                                        CFG.axi_data_w/8-1:0] s_axis_tkeep,
    input  logic                                                                s_axis_tlast,
    input  logic [                                           CFG.axis_id_w-1:0] s_axis_tid,
    input  logic [                                         CFG.axis_dest_w-1:0] s_axis_tdest,
    input  logic [                                         CFG.axis_user_w-1:0] s_axis_tuser,
    // Stream crossing queue
    input  logic                                                                fifo_ready,
    output logic                                                                fifo_valid,
    output logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::s_units(CFG.axi_data_w))-1:0] fifo_data,
    // A transfer discarded because the link is not usable
    output logic                                                                drop
);

  localparam int DW = CFG.axi_data_w;
  localparam int SB = DW / 8;
  localparam int UW = dnb_pkg::UNIT_W;
  localparam int MSG_W = dnb_tx_pkg::s_units(DW) * UW;
  localparam int NARROWEST_W = 256;  // smallest legal axi_data_w (dnb_pkg::cfg_error)
  localparam int MAX_LOG2 = $clog2(DW / NARROWEST_W);

  if (CFG.axis_id_w > 8 || CFG.axis_dest_w > 8 ||
      CFG.axis_user_w > dnb_pkg::MSG_TUSER_W) begin : g_bad_axis_widths
    $error("dnb_tx_strm_intake: TID, TDEST or TUSER wider than the stream header fields");
  end

  logic                                  piece_valid;
  logic            [             DW-1:0] piece_data;
  logic            [             SB-1:0] piece_strb;
  logic            [             SB-1:0] piece_keep;
  logic                                  piece_keep_full;
  logic                                  piece_strb_full;
  logic                                  piece_last;
  logic            [  CFG.axis_id_w-1:0] piece_id;
  logic            [CFG.axis_dest_w-1:0] piece_dest;
  logic            [CFG.axis_user_w-1:0] piece_user;
  dnb_pkg::s_hdr_t                       hdr;
  logic                                  keep_present;
  logic                                  strb_present;
  logic            [             SB-1:0] first_mask;
  logic            [             SB-1:0] second_mask;
  logic            [          MSG_W-1:0] mask_units      [MAX_LOG2+1];
  logic            [          MSG_W-1:0] msg;

  dnb_tx_axis_split #(
      .CFG(CFG)
  ) u_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .send_ok        (send_ok),
      .epoch          (epoch),
      .narrow_log2    (narrow_log2),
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
      .piece_ready    (fifo_ready),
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

  // The queue write is the piece handshake: fifo_ready is the piece's ready.
  assign fifo_valid = piece_valid;

  always_comb begin
    keep_present = !piece_keep_full;
    strb_present = !piece_strb_full;
  end

  // Keep bits come first when present; strobe bits follow them, or take their place. Pieces are
  // in compact form, so the bits above the partner's width are zero.
  always_comb begin
    first_mask  = '0;
    second_mask = '0;
    if (keep_present) begin
      first_mask = piece_keep;
      if (strb_present) begin
        second_mask = piece_strb;
      end
    end else if (strb_present) begin
      first_mask = piece_strb;
    end
  end

  // Mask units of each ratio: after the d data units of the partner's width, m units each.
  for (genvar n = 0; n <= MAX_LOG2; n++) begin : g_ratio
    localparam int D_N = dnb_pkg::data_units_narrow(CFG, n);
    localparam int M_N = dnb_pkg::strb_units_narrow(CFG, n);
    localparam int PS = SB >> n;  // mask bits of one piece
    always_comb begin
      mask_units[n] = '0;
      mask_units[n][(1+D_N)*UW+:PS] = first_mask[PS-1:0];
      mask_units[n][(1+D_N+M_N)*UW+:PS] = second_mask[PS-1:0];
    end
  end

  always_comb begin
    hdr = '0;
    hdr.msg_type = dnb_pkg::MSG_STREAM;
    hdr.last = piece_last;
    hdr.keep_present = keep_present;
    hdr.strb_present = strb_present;
    hdr.tid[CFG.axis_id_w-1:0] = piece_id;
    hdr.tdest[CFG.axis_dest_w-1:0] = piece_dest;
    hdr.tuser[CFG.axis_user_w-1:0] = piece_user;
  end

  // Data units from unit 1 (zero above the partner's width), the mask units of the ratio above.
  always_comb begin
    msg = '0;
    msg[UW-1:0] = hdr;
    msg[UW+:DW] = piece_data;
    for (int n = 0; n <= MAX_LOG2; n++) begin
      if (int'(narrow_log2) == n) begin
        msg = msg | mask_units[n];
      end
    end
    fifo_data = {epoch, msg};
  end

endmodule
