// dnb_flit_pack_buffer: stage 2 of the flit packer: unit buffer, flit cut and FDI output.
// Function: registers the (up to two) messages placed by stage 1, rotates each into position and
//   writes its units into a ring of NSLOT slots of S units (flops, one write enable per unit and
//   a valid bit per unit). The head flit (one slot; in F68 one 8-unit part of a slot) is cut into
//   the FDI output register when it is complete (the tail has moved past it) or when stage 1
//   closes it, and the output register is free or being emptied. The cut reads the buffer's next
//   value, so a flit completed by this cycle's write leaves at once. Units never written (PAD, the
//   F256 unit 31, with FEC units 30 and 31, F68 units 8 and up) read as zero through the valid
//   bits. Each unit, message
//   register and the output register is clocked through its own dnb_clk_gate (no enable mux).
// Latency: message taken in cycle t, written in t+1, lp_valid from t+2 (flit full or closed).
// Handshakes: lp_valid/pl_trdy; lp_valid, lp_data and lp_stack_id hold until pl_trdy. run low
//   empties the buffer and drops lp_valid.
// Events: evt_flit_sent per FDI transfer, evt_partial_flit per transfer of a flit ending in PAD;
//   registered, one cycle after the transfer.
module dnb_flit_pack_buffer #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int S = dnb_pkg::fdi_units(CFG),
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int UW = dnb_pkg::UNIT_W,
    localparam int NSLOT = 4,
    localparam int SUBS = S / dnb_pkg::F68_PAYLOAD_UNITS,
    localparam int FA_W = $clog2(NSLOT * SUBS) + 1,  // flit address plus a wrap bit
    localparam int SLOT_W = $clog2(NSLOT),
    localparam int OFF_W = $clog2(S),
    localparam int EDGE_W = OFF_W + 1
) (
    // Clock and reset
    input  logic                                clk,
    input  logic                                rst_n,
    // Control: run low empties the buffer
    input  logic                                run,
    input  logic                                is_f256,
    input  logic                                is_fec,
    input  logic                                is_f68,
    // Messages taken by stage 1 this cycle, with their placement
    input  logic [     1:0]                     load,
    input  logic [     1:0][     M-1:0][UW-1:0] load_units,
    input  logic [     1:0][SLOT_W-1:0]         load_slot,
    input  logic [     1:0][ OFF_W-1:0]         load_start,
    input  logic [     1:0][EDGE_W-1:0]         load_end,
    // Tail of the stream and partial-flit close from stage 1; head toward stage 1
    input  logic [FA_W-1:0]                     tail_fa,
    input  logic                                close_now,
    output logic [FA_W-1:0]                     head_fa,
    // FDI transmit
    input  logic                                stack_id,
    output logic                                lp_valid,
    output logic [   S-1:0][    UW-1:0]         lp_data,
    output logic                                lp_stack_id,
    input  logic                                pl_trdy,
    // Events
    output logic                                evt_flit_sent,
    output logic                                evt_partial_flit
);

  localparam int SUB_SH = $clog2(SUBS);
  localparam int F68_UNITS = dnb_pkg::F68_PAYLOAD_UNITS;

  // -----------------------------------------------------------------------------------------
  // Stage-2 message registers
  // -----------------------------------------------------------------------------------------

  logic [1:0]                     msg_vld_q;
  logic [1:0][     M-1:0][UW-1:0] msg_units_q;
  logic [1:0][SLOT_W-1:0]         msg_slot_q;
  logic [1:0][ OFF_W-1:0]         msg_start_q;
  logic [1:0][EDGE_W-1:0]         msg_end_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_vld_q <= '0;
    end else begin
      msg_vld_q <= run ? load : 2'b00;
    end
  end

  // Each message register runs on its own gated copy of clk, enabled by its load: no
  // write-enable multiplexer on its bits.
  // Each register is local to its generate block (one clocking per variable).
  for (genvar i = 0; i < 2; i++) begin : g_msg_reg
    logic                      msg_clk;
    logic [     M-1:0][UW-1:0] units_q;
    logic [SLOT_W-1:0]         slot_q;
    logic [ OFF_W-1:0]         start_q;
    logic [EDGE_W-1:0]         end_q;

    dnb_clk_gate u_clk_gate (
        .clk    (clk),
        .en     (load[i]),
        .test_en(1'b0),
        .gclk   (msg_clk)
    );

    always_ff @(posedge msg_clk) begin
      units_q <= load_units[i];
      slot_q  <= load_slot[i];
      start_q <= load_start[i];
      end_q   <= load_end[i];
    end

    assign msg_units_q[i] = units_q;
    assign msg_slot_q[i]  = slot_q;
    assign msg_start_q[i] = start_q;
    assign msg_end_q[i]   = end_q;
  end

  // -----------------------------------------------------------------------------------------
  // Rotation and write enables
  // -----------------------------------------------------------------------------------------

  logic [1:0][S-1:0][UW-1:0] rot_units;
  logic [1:0][S-1:0]         in_first;  // unit k of the start slot is written
  logic [1:0][S-1:0]         in_second;  // unit k of the following slot is written

  for (genvar i = 0; i < 2; i++) begin : g_place
    dnb_flit_pack_rotate #(
        .CFG(CFG)
    ) u_rotate (
        .msg_units  (msg_units_q[i]),
        .amount     (msg_start_q[i]),
        .ring_short (is_f256 && !is_fec),
        .ring_short2(is_fec),
        .slot_units (rot_units[i])
    );

    // The message covers units start .. end-1 of its start slot (below the ring end R) and
    // units 0 .. end-R-1 of the next slot. R = S-1 in F256, S-2 with FEC, S otherwise.
    for (genvar k = 0; k < S; k++) begin : g_unit
      localparam logic [EDGE_W-1:0] K_EDGE = EDGE_W'(k);
      localparam logic [EDGE_W-1:0] K_NEXT_FULL = EDGE_W'(k + S);
      localparam logic [EDGE_W-1:0] K_NEXT_SHORT = EDGE_W'(k + S - 1);
      localparam logic [EDGE_W-1:0] K_NEXT_SHORT2 = EDGE_W'(k + S - 2);
      localparam logic [OFF_W-1:0] K_OFF = OFF_W'(k);
      logic after_start;
      logic next_full;
      logic next_short;
      logic next_short2;
      // Comparisons that are constant at the ends of the slot are written as constants.
      if (k == S - 1) begin : g_last
        assign after_start = 1'b1;
      end else begin : g_other
        assign after_start = (K_OFF >= msg_start_q[i]);
      end
      if (k + S >= 2 * S - 1) begin : g_no_full
        assign next_full = 1'b0;
      end else begin : g_full
        assign next_full = (K_NEXT_FULL < msg_end_q[i]);
      end
      if (k + S - 1 >= 2 * S - 1) begin : g_no_short
        assign next_short = 1'b0;
      end else begin : g_short
        assign next_short = (K_NEXT_SHORT < msg_end_q[i]);
      end
      if (k + S - 2 >= 2 * S - 1) begin : g_no_short2
        assign next_short2 = 1'b0;
      end else begin : g_short2
        assign next_short2 = (K_NEXT_SHORT2 < msg_end_q[i]);
      end
      always_comb begin
        in_first[i][k] = after_start && (K_EDGE < msg_end_q[i]) && !(is_f256 && (k == S - 1)) &&
            !(is_fec && (k == S - 2));
        if (is_fec) begin
          in_second[i][k] = next_short2;
        end else if (is_f256) begin
          in_second[i][k] = next_short;
        end else begin
          in_second[i][k] = next_full;
        end
      end
    end
  end

  logic [NSLOT-1:0][S-1:0]         wen;
  logic [NSLOT-1:0][S-1:0][UW-1:0] wdata;

  always_comb begin
    for (int j = 0; j < NSLOT; j++) begin
      for (int k = 0; k < S; k++) begin
        logic [1:0] hit;
        for (int i = 0; i < 2; i++) begin
          hit[i] = msg_vld_q[i] && (((msg_slot_q[i] == SLOT_W'(unsigned'(j))) && in_first[i][k]) ||
                                    (((msg_slot_q[i] + SLOT_W'(unsigned'(1))) ==
                                      SLOT_W'(unsigned'(j))) && in_second[i][k]));
        end
        wen[j][k]   = |hit;
        wdata[j][k] = hit[1] ? rot_units[1][k] : rot_units[0][k];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Unit buffer
  // -----------------------------------------------------------------------------------------

  logic [NSLOT-1:0][S-1:0][UW-1:0] buf_q;
  logic [NSLOT-1:0][S-1:0]         unit_vld_q;
  logic [NSLOT-1:0][S-1:0]         unit_vld_d;
  logic [NSLOT-1:0][S-1:0][UW-1:0] buf_next;
  logic [NSLOT-1:0][S-1:0]         vld_next;

  // One gated copy of clk per unit, enabled by the unit's write enable: a stored bit is a flop
  // without a write-enable multiplexer. The gate takes wen while clk is low, like a D input.
  for (genvar j = 0; j < NSLOT; j++) begin : g_slot
    for (genvar k = 0; k < S; k++) begin : g_unit
      logic          unit_clk;
      logic [UW-1:0] unit_q;

      dnb_clk_gate u_clk_gate (
          .clk    (clk),
          .en     (wen[j][k]),
          .test_en(1'b0),
          .gclk   (unit_clk)
      );

      always_ff @(posedge unit_clk) begin
        unit_q <= wdata[j][k];
      end

      assign buf_q[j][k] = unit_q;
    end
  end

  // Buffer content after this cycle's write, seen by the flit cut.
  always_comb begin
    for (int j = 0; j < NSLOT; j++) begin
      for (int k = 0; k < S; k++) begin
        buf_next[j][k] = wen[j][k] ? wdata[j][k] : buf_q[j][k];
        vld_next[j][k] = wen[j][k] || unit_vld_q[j][k];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Flit cut
  // -----------------------------------------------------------------------------------------

  logic [ FA_W-1:0] head_fa_q;
  logic [ FA_W-1:0] head_fa_d;
  logic [ FA_W-1:0] step;
  logic [NSLOT-1:0] head_slot_oh;
  logic             out_free;
  logic             cut;
  logic             lp_valid_q;

  assign head_fa  = head_fa_q;
  assign step     = is_f68 ? FA_W'(unsigned'(1)) : FA_W'(unsigned'(SUBS));
  assign out_free = !lp_valid_q || pl_trdy;
  // The head is complete once the tail has moved on; a close of the tail completes it too.
  assign cut      = run && out_free && ((head_fa_q != tail_fa) || close_now);

  always_comb begin
    for (int j = 0; j < NSLOT; j++) begin
      head_slot_oh[j] = (SLOT_W'(head_fa_q >> SUB_SH) == SLOT_W'(unsigned'(j)));
    end
  end

  // Head slot after this cycle's write, masked by the unit valid bits.
  logic [S-1:0][UW-1:0] head_units;
  logic [S-1:0]         head_vld;

  always_comb begin
    head_units = '0;
    head_vld   = '0;
    for (int j = 0; j < NSLOT; j++) begin
      for (int k = 0; k < S; k++) begin
        head_units[k] = head_units[k] | (buf_next[j][k] & {UW{head_slot_oh[j] && vld_next[j][k]}});
        head_vld[k]   = head_vld[k] | (head_slot_oh[j] && vld_next[j][k]);
      end
    end
  end

  // Payload of the head flit in FDI unit order, whether its last unit holds a message unit, and
  // the units it frees.
  logic [S-1:0][UW-1:0] flit_units;
  logic                 flit_full;
  logic [S-1:0]         flit_mask;

  if (SUBS > 1) begin : g_sub
    logic [FA_W-1:0] head_sub;
    assign head_sub = head_fa_q & FA_W'(unsigned'(SUBS - 1));
    always_comb begin
      flit_units = '0;
      flit_full  = 1'b0;
      flit_mask  = '0;
      if (is_f68) begin
        for (int q = 0; q < SUBS; q++) begin
          if (head_sub == FA_W'(unsigned'(q))) begin
            for (int k = 0; k < F68_UNITS; k++) begin
              flit_units[k] = head_units[q*F68_UNITS+k];
              flit_mask[q*F68_UNITS+k] = 1'b1;
            end
            flit_full = head_vld[q*F68_UNITS+F68_UNITS-1];
          end
        end
      end else begin
        flit_units = head_units;
        flit_mask  = '1;
        flit_full  = is_fec ? head_vld[S-3] : (is_f256 ? head_vld[S-2] : head_vld[S-1]);
      end
    end
  end else begin : g_nosub
    always_comb begin
      flit_units = head_units;
      flit_mask  = '1;
      flit_full  = is_fec ? head_vld[S-3] : (is_f256 ? head_vld[S-2] : head_vld[S-1]);
    end
  end

  always_comb begin
    for (int j = 0; j < NSLOT; j++) begin
      for (int k = 0; k < S; k++) begin
        unit_vld_d[j][k] = run && vld_next[j][k] && !(cut && head_slot_oh[j] && flit_mask[k]);
      end
    end
  end

  always_comb begin
    if (!run) begin
      head_fa_d = '0;
    end else if (cut) begin
      head_fa_d = head_fa_q + step;
    end else begin
      head_fa_d = head_fa_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_fa_q  <= '0;
      unit_vld_q <= '0;
    end else begin
      head_fa_q  <= head_fa_d;
      unit_vld_q <= unit_vld_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // FDI output register
  // -----------------------------------------------------------------------------------------

  logic                 lp_valid_d;
  logic [S-1:0][UW-1:0] lp_data_q;
  logic                 lp_stack_id_q;
  logic                 lp_partial_q;
  logic                 evt_flit_sent_q;
  logic                 evt_partial_flit_q;

  always_comb begin
    if (!run) begin
      lp_valid_d = 1'b0;
    end else if (cut) begin
      lp_valid_d = 1'b1;
    end else begin
      lp_valid_d = lp_valid_q && !pl_trdy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lp_valid_q         <= 1'b0;
      evt_flit_sent_q    <= 1'b0;
      evt_partial_flit_q <= 1'b0;
    end else begin
      lp_valid_q         <= lp_valid_d;
      evt_flit_sent_q    <= lp_valid_q && pl_trdy;
      evt_partial_flit_q <= lp_valid_q && pl_trdy && lp_partial_q;
    end
  end

  // The output register runs on a gated copy of clk, enabled by the cut.
  logic out_clk;

  dnb_clk_gate u_out_clk_gate (
      .clk    (clk),
      .en     (cut),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  always_ff @(posedge out_clk) begin
    lp_data_q     <= flit_units;
    lp_stack_id_q <= stack_id;
    lp_partial_q  <= !flit_full;
  end

  assign lp_valid         = lp_valid_q;
  assign lp_data          = lp_data_q;
  assign lp_stack_id      = lp_stack_id_q;
  assign evt_flit_sent    = evt_flit_sent_q;
  assign evt_partial_flit = evt_partial_flit_q;

endmodule
