// dnb_rx_strm_out: AXI4-Stream output from the head of the stream crossing queue (aclk).
//
// Function: a head entry {epoch, TSTRB, TKEEP, TDATA, s_meta_t} of the current epoch (aclk view
//   usable, no loss in this cycle, same epoch) is a piece for dnb_rx_axis_pack, which loads it
//   into the m_axis output register (narrow_log2 = 0) or packs the partner's narrower transfers
//   into transfers of the local width (narrow_log2 > 0); TID, TDEST and TUSER are cut to the
//   local widths, TKEEP and TSTRB were restored to whole masks in lclk. Any other head is read and
//   dropped (transfers of an ended epoch are discarded); a partial packed transfer is sent
//   as it stands at the loss. A transfer already presented stays until its handshake. TREADY low
//   holds the queue, which holds the STRM ingress buffer and, through its credits, the partner.
// Latency: one cycle from the queue head to TVALID (narrow: from the completing piece); one
//   transfer per cycle, and one piece per cycle while packing.
// Handshakes: AXI4-Stream valid/ready, valid and payload from registers.
// Reset: synchronous; channel idle, no partial transfer. Payload registers are not reset.
module dnb_rx_strm_out #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    // aclk link view
    input  logic                                                                 usable,
    input  logic [                                      dnb_rx_pkg::EPOCH_W-1:0] epoch,
    input  logic                                                                 link_lost,
    input  logic [                                   dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    // Stream crossing queue head
    input  logic                                                                 q_valid,
    output logic                                                                 q_ready,
    input  logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::s_entry_w(CFG.axi_data_w)-1:0] q_data,
    // AXI4-Stream output
    output logic                                                                 t_valid,
    input  logic                                                                 t_ready,
    output logic [                                           CFG.axi_data_w-1:0] t_data,
    output logic [                                         CFG.axi_data_w/8-1:0] t_strb,
    output logic [                                         CFG.axi_data_w/8-1:0] t_keep,
    output logic                                                                 t_last,
    output logic [                                            CFG.axis_id_w-1:0] t_id,
    output logic [                                          CFG.axis_dest_w-1:0] t_dest,
    output logic [                                          CFG.axis_user_w-1:0] t_user
);

  localparam int DW = CFG.axi_data_w;
  localparam int SW = DW / 8;
  localparam int EW = dnb_rx_pkg::EPOCH_W;
  localparam int MW = dnb_rx_pkg::S_META_W;
  localparam int S_E = dnb_rx_pkg::s_entry_w(DW);

  dnb_rx_pkg::s_meta_t          q_meta;
  logic                [EW-1:0] q_epoch;
  logic                         head_ok;
  logic                         piece_ready;
  dnb_rx_pkg::s_meta_t          meta_q;

  always_comb begin
    q_epoch = q_data[S_E+:EW];
    q_meta  = dnb_rx_pkg::s_meta_t'(q_data[MW-1:0]);
    head_ok = usable && !link_lost && (q_epoch == epoch);
    q_ready = (q_valid && head_ok && piece_ready) || (q_valid && !head_ok);
  end

  dnb_rx_axis_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .narrow_log2(narrow_log2),
      .clear      (!usable || link_lost),
      .piece_valid(q_valid && head_ok),
      .piece_ready(piece_ready),
      .piece_data (q_data[MW+:DW]),
      .piece_strb (q_data[MW+DW+SW+:SW]),
      .piece_keep (q_data[MW+DW+:SW]),
      .piece_meta (q_meta),
      .t_valid    (t_valid),
      .t_ready    (t_ready),
      .t_data     (t_data),
      .t_strb     (t_strb),
      .t_keep     (t_keep),
      .t_meta     (meta_q)
  );

  always_comb begin
    t_last = meta_q.last;
    t_id   = meta_q.tid[CFG.axis_id_w-1:0];
    t_dest = meta_q.tdest[CFG.axis_dest_w-1:0];
    t_user = meta_q.tuser[CFG.axis_user_w-1:0];
  end

  // Upper bits of TID, TDEST and TUSER are beyond the local widths.
  (* maybe_unused *) logic unused_meta;
  assign unused_meta = ^meta_q;

endmodule
