// dnb_sb_tx_engine: sideband transmitter of one module (sbclk).
//
// Function: one byte per cycle on tx_word. On notice_start it sends the reset notice (SB_NOTICE0,
//   SB_NOTICE1, repeated, SB_NOTICE_BYTES bytes; an SBINIT ends it). In SBINIT, until the tail
//   is done, it sends SB_ALIGN (SB_ALIGN0, SB_ALIGN1, repeated); once this module's receiver has
//   locked it counts
//   SB_ALIGN_TAIL_BYTES more alignment bytes and then sets align_done (cleared at the next SBINIT
//   entry). Otherwise it sends SB_IDLE and, when allowed (SBINIT: align_done; outside SBINIT:
//   the module is enabled), packets: from the class queue heads that name this module it takes
//   the highest of TRAIN, LINKMGMT, REGCPL, REGREQ, and sends SB_SOP0, SB_SOP1, the 8 header
//   bytes, the 8 data bytes when the entry has data, and the CRC (crc[15:8] first), then at least
//   SB_IPG_BYTES idle bytes. The controller's header fields are set here: msg_class (the queue's
//   class), has_data (the entry's), sb_module (this module) and the reserved bits (0). A packet in
//   progress at an SBINIT entry is finished before the alignment bytes start.
// Latency: the first byte (SB_SOP0) is on tx_word the cycle after the one in which a head is
//   offered to the idle engine (tx_word is a register output).
// Handshakes: pop[c] is high for one cycle when the head of class c is taken; it is only raised
//   for a class whose req[c] is high.
module dnb_sb_tx_engine #(
    parameter int MODULE_IDX = 0
) (
    // Clock and reset (sbclk)
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Sideband initialization: level and its rising edge; this module's receive lock
    input  logic                                                sbinit,
    input  logic                                                sbinit_rise,
    input  logic                                                rx_locked,
    // Start of the reset notice (a pulse)
    input  logic                                                notice_start,
    // Outside SBINIT: this module may send packets
    input  logic                                                enabled,
    // Class queue heads that name this module
    input  logic                  [dnb_sb_pkg::NUM_CLASSES-1:0] req,
    input  dnb_sb_pkg::tx_entry_t [dnb_sb_pkg::NUM_CLASSES-1:0] head,
    output logic                  [dnb_sb_pkg::NUM_CLASSES-1:0] pop,
    // Serializer word and alignment status
    output logic                  [                        7:0] tx_word,
    output logic                                                align_done
);

  import dnb_sb_pkg::*;

  localparam int TAIL_W = $clog2(dnb_phy_pkg::SB_ALIGN_TAIL_BYTES + 1);
  localparam int NOTICE_W = $clog2(dnb_phy_pkg::SB_NOTICE_BYTES + 1);
  localparam logic [NOTICE_W-1:0] NOTICE_ALL = NOTICE_W'(dnb_phy_pkg::SB_NOTICE_BYTES);
  localparam logic [TAIL_W-1:0] TAIL_LAST = TAIL_W'(dnb_phy_pkg::SB_ALIGN_TAIL_BYTES - 1);
  localparam int GAP_W = $clog2(dnb_phy_pkg::SB_IPG_BYTES + 1);
  // TX_GAP runs SB_IPG_BYTES cycles, one idle byte each; the next packet's SB_SOP0 goes out in
  // the cycle that loads it.
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(dnb_phy_pkg::SB_IPG_BYTES - 1);
  localparam logic [BYTE_IDX_W-1:0] LAST_HDR_IDX = BYTE_IDX_W'(dnb_phy_pkg::SB_HDR_BYTES - 1);
  localparam logic [BYTE_IDX_W-1:0] LAST_BODY_IDX = BYTE_IDX_W'(BODY_BYTES - 1);

  if (dnb_phy_pkg::SB_IPG_BYTES < 1) begin : g_bad_ipg
    $error("dnb_sb_tx_engine: SB_IPG_BYTES must be at least 1");
  end
  if ((MODULE_IDX < 0) || (MODULE_IDX >= dnb_phy_pkg::PHY_MAX_MODULES)) begin : g_bad_module
    $error("dnb_sb_tx_engine: MODULE_IDX out of range");
  end

  // Control state
  tx_state_e                              state_q;
  tx_state_e                              state_d;
  logic                 [ BYTE_IDX_W-1:0] idx_q;
  logic                 [ BYTE_IDX_W-1:0] idx_d;
  logic                 [      GAP_W-1:0] gap_q;
  logic                 [      GAP_W-1:0] gap_d;
  logic                 [     TAIL_W-1:0] tail_q;
  logic                 [     TAIL_W-1:0] tail_d;
  logic                                   align_done_q;
  logic                                   align_done_d;
  logic                                   align_phase_q;
  logic                                   align_phase_d;
  logic                 [   NOTICE_W-1:0] notice_q;  // reset notice bytes still to send
  logic                 [   NOTICE_W-1:0] notice_d;
  logic                 [            7:0] word_q;
  logic                 [            7:0] word_d;

  // Packet selection and datapath
  logic                                   send_ok;
  logic                                   send_align;
  logic                                   send_notice;
  logic                                   load;
  logic                 [NUM_CLASSES-1:0] pick;
  tx_entry_t                              picked;
  dnb_pkg::sb_class_e                     picked_class;
  dnb_phy_pkg::sb_hdr_t                   load_hdr;
  logic                 [     BODY_W-1:0] body_q;
  logic                                   has_data_q;
  logic                 [      CRC_W-1:0] crc;
  logic                 [      CRC_W-1:0] crc_q;
  (* maybe_unused *)logic                                   unused_picked_module;

  // ---------------------------------------------------------------------------------------------
  // Class selection: fixed priority in TX_ORDER
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    pick         = '0;
    picked_class = TX_ORDER[NUM_CLASSES-1];
    for (int p = NUM_CLASSES - 1; p >= 0; p--) begin
      if (req[TX_ORDER[p]]) begin
        pick              = '0;
        pick[TX_ORDER[p]] = 1'b1;
        picked_class      = TX_ORDER[p];
      end
    end
    picked = head[picked_class];
  end

  // The module field routed the entry here; sb_module is set from MODULE_IDX.
  assign unused_picked_module = ^picked.tx_module;

  assign send_align = sbinit && !align_done_q;
  assign send_notice = !sbinit && (notice_q != '0);
  assign send_ok = sbinit ? align_done_q : enabled;
  assign load = (state_q == TX_IDLE) && !send_align && !send_notice && send_ok && (req != '0);
  assign pop = load ? pick : '0;

  // Header as sent: the controller's fields replace the client's
  always_comb begin
    load_hdr           = dnb_phy_pkg::sb_hdr_t'(picked.hdr);
    load_hdr.msg_class = picked_class;
    load_hdr.has_data  = picked.has_data;
    load_hdr.rsvd3     = 1'b0;
    load_hdr.sb_module = MOD_IDX_W'(unsigned'(MODULE_IDX));
    load_hdr.rsvd22    = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Byte sequencer
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    idx_d   = idx_q;
    gap_d   = gap_q;
    word_d  = dnb_phy_pkg::SB_IDLE;
    case (state_q)
      TX_IDLE: begin
        if (send_align) begin
          word_d = align_phase_q ? dnb_phy_pkg::SB_ALIGN1 : dnb_phy_pkg::SB_ALIGN0;
        end
        if (send_notice) begin
          word_d = notice_q[0] ? dnb_phy_pkg::SB_NOTICE1 : dnb_phy_pkg::SB_NOTICE0;
        end
        if (load) begin
          word_d  = dnb_phy_pkg::SB_SOP0;
          state_d = TX_SOP1;
        end
      end
      TX_SOP1: begin
        word_d  = dnb_phy_pkg::SB_SOP1;
        state_d = TX_BODY;
        idx_d   = '0;
      end
      TX_BODY: begin
        word_d = body_q[8*idx_q+:8];
        idx_d  = idx_q + 1'b1;
        if ((idx_q == LAST_BODY_IDX) || ((idx_q == LAST_HDR_IDX) && !has_data_q)) begin
          state_d = TX_CRC0;
        end
      end
      TX_CRC0: begin
        word_d  = crc_q[CRC_W-1:8];
        state_d = TX_CRC1;
      end
      TX_CRC1: begin
        word_d  = crc_q[7:0];
        state_d = TX_GAP;
        gap_d   = '0;
      end
      TX_GAP: begin
        gap_d = gap_q + 1'b1;
        if (gap_q == GAP_LAST) begin
          state_d = TX_IDLE;
        end
      end
      default: state_d = TX_IDLE;
    endcase
  end

  // Alignment tail: counted once the receiver has locked; restarted at every SBINIT entry
  always_comb begin
    tail_d        = tail_q;
    align_done_d  = align_done_q;
    align_phase_d = align_phase_q;
    if ((state_q == TX_IDLE) && send_align) begin
      align_phase_d = !align_phase_q;
      if (rx_locked) begin
        tail_d = tail_q + 1'b1;
        if (tail_q == TAIL_LAST) begin
          align_done_d = 1'b1;
        end
      end
    end
    if (sbinit_rise) begin
      tail_d        = '0;
      align_done_d  = 1'b0;
      align_phase_d = 1'b0;
    end
  end

  // Reset notice: counted down from notice_start, one byte a cycle in TX_IDLE; an SBINIT ends it
  // (its SB_ALIGN tells the partner the same).
  always_comb begin
    notice_d = notice_q;
    if (sbinit) notice_d = '0;
    else if (notice_start) notice_d = NOTICE_ALL;
    else if ((state_q == TX_IDLE) && send_notice) notice_d = notice_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_q <= '0;
    end else begin
      notice_q <= notice_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= TX_IDLE;
      idx_q         <= '0;
      gap_q         <= '0;
      tail_q        <= '0;
      align_done_q  <= 1'b0;
      align_phase_q <= 1'b0;
      word_q        <= dnb_phy_pkg::SB_IDLE;
    end else begin
      state_q       <= state_d;
      idx_q         <= idx_d;
      gap_q         <= gap_d;
      tail_q        <= tail_d;
      align_done_q  <= align_done_d;
      align_phase_q <= align_phase_d;
      word_q        <= word_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Packet register and CRC (computed while SB_SOP1 goes out)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (load) begin
      body_q     <= {picked.data, load_hdr};
      has_data_q <= picked.has_data;
    end
  end

  dnb_sb_crc u_crc (
      .body    (body_q),
      .has_data(has_data_q),
      .crc     (crc)
  );

  always_ff @(posedge clk) begin
    if (state_q == TX_SOP1) begin
      crc_q <= crc;
    end
  end

  assign tx_word    = word_q;
  assign align_done = align_done_q;

endmodule
