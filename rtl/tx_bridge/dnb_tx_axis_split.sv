// dnb_tx_axis_split: s_axis width conversion toward a narrower partner (aclk).
//
// Function: at narrow_log2 = 0 the s_axis transfer is the piece (no register, no added cycle).
//   At narrow_log2 = n > 0 an accepted transfer is held and sent as up to 2**n pieces of the
//   partner's width P = DW/8 >> n bytes, in byte-lane order, each in compact form (its bytes in
//   lanes [0, P), the rest zero) with its TKEEP/TSTRB bits, TID, TDEST and TUSER; a piece with
//   no byte kept is skipped, except that a TLAST transfer with no byte kept at all sends its last
//   piece with TKEEP 0; TLAST goes on the last piece sent. A transfer with no byte kept and no
//   TLAST sends nothing. While send_ok is low, transfers are taken and discarded (drop); a held
//   transfer is discarded (drop, once) when send_ok falls or the epoch changes under it.
// Latency: n = 0: the piece is offered in the cycle of the s_axis handshake; n > 0: the first
//   piece one cycle after it, then one piece per cycle while piece_ready is high.
// Handshakes: s_axis valid/ready, TREADY a function of registers and piece_ready (the crossing
//   queue's wr_ready, itself a register); the next transfer is taken in the cycle of the last
//   piece, so whole-width transfers leave at one piece per cycle without a gap. piece_valid may
//   depend on s_axis_tvalid (n = 0); a piece offered with piece_ready low stays unchanged unless
//   send_ok falls or the epoch changes.
// Reset: synchronous on control state (holding flag, pieces left); payload registers not reset.
module dnb_tx_axis_split #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                              clk,
    input  logic                              rst_n,
    // Domain state and link view (aclk)
    input  logic                              run,
    input  logic                              send_ok,
    input  logic [   dnb_tx_pkg::EPOCH_W-1:0] epoch,
    input  logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    // AXI4-Stream input
    input  logic                              s_axis_tvalid,
    output logic                              s_axis_tready,
    input  logic [        CFG.axi_data_w-1:0] s_axis_tdata,
    input  logic [      CFG.axi_data_w/8-1:0] s_axis_tstrb,
    input  logic [      CFG.axi_data_w/8-1:0] s_axis_tkeep,
    input  logic                              s_axis_tlast,
    input  logic [         CFG.axis_id_w-1:0] s_axis_tid,
    input  logic [       CFG.axis_dest_w-1:0] s_axis_tdest,
    input  logic [       CFG.axis_user_w-1:0] s_axis_tuser,
    // Pieces toward the message build (compact form; keep_full/strb_full: every bit of the
    // partner's width set)
    output logic                              piece_valid,
    input  logic                              piece_ready,
    output logic [        CFG.axi_data_w-1:0] piece_data,
    output logic [      CFG.axi_data_w/8-1:0] piece_strb,
    output logic [      CFG.axi_data_w/8-1:0] piece_keep,
    output logic                              piece_keep_full,
    output logic                              piece_strb_full,
    output logic                              piece_last,
    output logic [         CFG.axis_id_w-1:0] piece_id,
    output logic [       CFG.axis_dest_w-1:0] piece_dest,
    output logic [       CFG.axis_user_w-1:0] piece_user,
    // A transfer discarded because the link is not usable (at most one per cycle)
    output logic                              drop
);

  localparam int DW = CFG.axi_data_w;
  localparam int SB = DW / 8;
  // Narrowest partner: the smallest legal axi_data_w (dnb_pkg::cfg_error). Lane groups of its
  // bytes; a piece of ratio 2**n is 2**(MAX_LOG2 - n) groups.
  localparam int NARROWEST_W = 256;
  localparam int GROUP_BYTES = NARROWEST_W / 8;
  localparam int MAX_LOG2 = $clog2(DW / NARROWEST_W);
  localparam int GROUPS = 1 << MAX_LOG2;
  localparam int EW = dnb_tx_pkg::EPOCH_W;

  if (DW % NARROWEST_W != 0 || MAX_LOG2 > dnb_pkg::NARROW_MAX_LOG2) begin : g_bad_w
    $error("dnb_tx_axis_split: axi_data_w must be 256, 512 or 1024");
  end

  // Per lane group of the input: any byte kept, every keep bit set, every strobe bit set
  logic [GROUPS-1:0] in_grp_any;
  logic [GROUPS-1:0] in_grp_keep_full;
  logic [GROUPS-1:0] in_grp_strb_full;
  // Per piece of the current ratio (index = piece number, 2**narrow_log2 pieces)
  logic [GROUPS-1:0] in_send;
  logic [GROUPS-1:0] in_piece_keep_full;
  logic [GROUPS-1:0] in_piece_strb_full;

  // The same per ratio n (index 0 unused)
  logic [MAX_LOG2:0][GROUPS-1:0] rn_any;
  logic [MAX_LOG2:0][GROUPS-1:0] rn_keep_full;
  logic [MAX_LOG2:0][GROUPS-1:0] rn_strb_full;
  logic [DW-1:0] rn_data[MAX_LOG2+1];
  logic [SB-1:0] rn_keep[MAX_LOG2+1];
  logic [SB-1:0] rn_strb[MAX_LOG2+1];

  // Held transfer
  logic hold_q;
  logic [GROUPS-1:0] left_q;  // pieces still to send
  logic [GROUPS-1:0] keep_full_q;
  logic [GROUPS-1:0] strb_full_q;
  logic [EW-1:0] epoch_q;
  logic [DW-1:0] data_q;
  logic [SB-1:0] keep_q;
  logic [SB-1:0] strb_q;
  logic last_q;
  logic [CFG.axis_id_w-1:0] id_q;
  logic [CFG.axis_dest_w-1:0] dest_q;
  logic [CFG.axis_user_w-1:0] user_q;

  logic convert;
  logic fire;
  logic load;
  logic discard;
  logic held_valid;
  logic held_take;
  logic [GROUPS-1:0] cur;  // one-hot: the lowest piece still to send
  logic cur_final;  // no piece after cur
  logic [DW-1:0] held_data;
  logic [SB-1:0] held_keep;
  logic [SB-1:0] held_strb;

  // ---------------------------------------------------------------------------------------------
  // Input: which pieces of the current ratio carry a kept byte (OR trees of 32 bits)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      in_grp_any[g]       = |s_axis_tkeep[g*GROUP_BYTES+:GROUP_BYTES];
      in_grp_keep_full[g] = &s_axis_tkeep[g*GROUP_BYTES+:GROUP_BYTES];
      in_grp_strb_full[g] = &s_axis_tstrb[g*GROUP_BYTES+:GROUP_BYTES];
    end
  end

  // Piece k of ratio n covers groups [k * 2**(MAX_LOG2-n), (k+1) * 2**(MAX_LOG2-n)).
  for (genvar n = 1; n <= MAX_LOG2; n++) begin : g_in_ratio
    localparam int PIECES = 1 << n;
    localparam int GPP = GROUPS >> n;  // lane groups per piece
    for (genvar k = 0; k < PIECES; k++) begin : g_piece
      assign rn_any[n][k]       = |in_grp_any[k*GPP+:GPP];
      assign rn_keep_full[n][k] = &in_grp_keep_full[k*GPP+:GPP];
      assign rn_strb_full[n][k] = &in_grp_strb_full[k*GPP+:GPP];
    end
    for (genvar k = PIECES; k < GROUPS; k++) begin : g_unused
      assign rn_any[n][k]       = 1'b0;
      assign rn_keep_full[n][k] = 1'b0;
      assign rn_strb_full[n][k] = 1'b0;
    end
  end

  always_comb begin
    in_send            = '0;
    in_piece_keep_full = '0;
    in_piece_strb_full = '0;
    for (int n = 1; n <= MAX_LOG2; n++) begin
      if (int'(narrow_log2) == n) begin
        in_send            = rn_any[n];
        in_piece_keep_full = rn_keep_full[n];
        in_piece_strb_full = rn_strb_full[n];
        // A TLAST transfer with no byte kept still carries TLAST, on its last piece.
        if (!(|rn_any[n]) && s_axis_tlast) begin
          in_send[(1<<n)-1] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Held transfer: the lowest piece left is offered; the next transfer loads with the last one
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    convert    = (narrow_log2 != '0);
    cur        = left_q & (~left_q + 1'b1);
    cur_final  = (left_q & ~cur) == '0;
    // The link view changed under the held transfer: its remaining pieces are discarded.
    discard    = hold_q && (!send_ok || (epoch_q != epoch));
    held_valid = hold_q && !discard;
    held_take  = held_valid && piece_ready;
  end

  always_comb begin
    if (convert) begin
      s_axis_tready = run && (!hold_q || (held_take && cur_final));
    end else begin
      s_axis_tready = run && !discard && (piece_ready || !send_ok);
    end
    fire = s_axis_tvalid && s_axis_tready;
    load = convert && fire && send_ok && (in_send != '0);
    drop = (fire && !send_ok) || discard;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      left_q <= '0;
    end else begin
      if (load) begin
        hold_q <= 1'b1;
        left_q <= in_send;
      end else if (discard || (held_take && cur_final)) begin
        hold_q <= 1'b0;
        left_q <= '0;
      end else if (held_take) begin
        left_q <= left_q & ~cur;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      keep_full_q <= in_piece_keep_full;
      strb_full_q <= in_piece_strb_full;
      epoch_q     <= epoch;
      data_q      <= s_axis_tdata;
      keep_q      <= s_axis_tkeep;
      strb_q      <= s_axis_tstrb;
      last_q      <= s_axis_tlast;
      id_q        <= s_axis_tid;
      dest_q      <= s_axis_tdest;
      user_q      <= s_axis_tuser;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Piece of the held transfer moved to the low lanes: one-hot AND-OR per ratio, then by ratio
  // ---------------------------------------------------------------------------------------------
  for (genvar n = 1; n <= MAX_LOG2; n++) begin : g_held_ratio
    localparam int PIECES = 1 << n;
    localparam int PW = DW >> n;  // piece data bits
    localparam int PS = SB >> n;  // piece keep/strobe bits
    logic [PW-1:0] data_n;
    logic [PS-1:0] keep_n;
    logic [PS-1:0] strb_n;
    always_comb begin
      data_n = '0;
      keep_n = '0;
      strb_n = '0;
      for (int k = 0; k < PIECES; k++) begin
        data_n = data_n | (data_q[k*PW+:PW] & {PW{cur[k]}});
        keep_n = keep_n | (keep_q[k*PS+:PS] & {PS{cur[k]}});
        strb_n = strb_n | (strb_q[k*PS+:PS] & {PS{cur[k]}});
      end
    end
    assign rn_data[n] = DW'(data_n);
    assign rn_keep[n] = SB'(keep_n);
    assign rn_strb[n] = SB'(strb_n);
  end

  // Ratio 1 uses no held piece.
  assign rn_any[0]       = '0;
  assign rn_keep_full[0] = '0;
  assign rn_strb_full[0] = '0;
  assign rn_data[0]      = '0;
  assign rn_keep[0]      = '0;
  assign rn_strb[0]      = '0;

  always_comb begin
    held_data = '0;
    held_keep = '0;
    held_strb = '0;
    for (int n = 1; n <= MAX_LOG2; n++) begin
      if (int'(narrow_log2) == n) begin
        held_data = rn_data[n];
        held_keep = rn_keep[n];
        held_strb = rn_strb[n];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Piece output: the s_axis transfer itself at ratio 1, else the held piece
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (convert) begin
      piece_valid     = held_valid;
      piece_data      = held_data;
      piece_keep      = held_keep;
      piece_strb      = held_strb;
      piece_keep_full = (keep_full_q & cur) != '0;
      piece_strb_full = (strb_full_q & cur) != '0;
      piece_last      = last_q && cur_final;
      piece_id        = id_q;
      piece_dest      = dest_q;
      piece_user      = user_q;
    end else begin
      piece_valid     = s_axis_tvalid && run && !discard && send_ok;
      piece_data      = s_axis_tdata;
      piece_keep      = s_axis_tkeep;
      piece_strb      = s_axis_tstrb;
      piece_keep_full = &s_axis_tkeep;
      piece_strb_full = &s_axis_tstrb;
      piece_last      = s_axis_tlast;
      piece_id        = s_axis_tid;
      piece_dest      = s_axis_tdest;
      piece_user      = s_axis_tuser;
    end
  end

  // At the narrowest width there is no narrower partner: the held payload and the group flags
  // have no reader (the hold register is never loaded).
  if (MAX_LOG2 == 0) begin : g_no_ratio
    (* maybe_unused *) logic unused_hold;
    assign unused_hold = (^in_grp_any) ^ (^in_grp_keep_full) ^ (^in_grp_strb_full) ^ (^data_q) ^
        (^keep_q) ^ (^strb_q);
  end

endmodule
