// dnb_flit_unpack_extract: stage 2 of the flit unpacker: message extraction.
// Function: keeps the message in progress across flits (units still expected, units received,
//   length, class, and an assembly buffer of the units received so far). For each accepted flit
//   the first header starts where the message in progress ends (unit 0 if none); one lookup in
//   the stage-1 tables gives the positions of headers 0 to 3 and where each message ends. It
//   completes the message in progress (assembly buffer merged with the first units of the flit),
//   cuts out every message that starts and ends in the flit, and stores the start of a message
//   that runs into the next flit. A PAD ends the flit; a reserved type discards the rest of the
//   flit (type_error). Nothing is carried past an error: the next flit is parsed from unit 0
//   as a header. A fifth header (not PAD) where the rules allow none is also a type_error. A flit
//   dropped for its IDs discards the message in progress. In F68 on a wide FDI a message may
//   span more than two flits: the whole flit then continues it.
// Outputs: up to five completed messages in stream order (the continued one first), combinational
//   toward the class routing, each with its data units zero above its length.
// Latency: combinational from the stage-1 registers; carry state moves at the clock edge.
module dnb_flit_unpack_extract #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int S = dnb_pkg::fdi_units(CFG),
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int UW = dnb_pkg::UNIT_W,
    localparam int LEN_W = $clog2(M + 1),
    localparam int POS_W = $clog2(S + 1),  // positions 0..S, carries below M <= S
    localparam int STARTS = (M < S) ? M : S,
    localparam int HOPS = dnb_pkg::MAX_HDRS_PER_FLIT,
    localparam int HOP_W = POS_W + 3,
    localparam int INFO_W = LEN_W + 4,
    localparam int NMSG = HOPS + 1
) (
    // Clock and reset
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Control
    input  logic                                                   run,
    input  logic                                                   is_f256,
    input  logic                                                   is_fec,
    input  logic                                                   is_f68,
    // Decoded flit from stage 1
    input  logic                                                   flit_valid,
    input  logic                                                   flit_drop,
    input  logic                [   S-1:0][    UW-1:0]             flit_units,
    input  logic                [HOPS-1:0][STARTS-1:0][ HOP_W-1:0] hop_tab,
    input  logic                [HOPS-1:0][STARTS-1:0][INFO_W-1:0] info_tab,
    input  logic                [   S-1:0]                         unit_pad,
    // Completed messages, oldest first
    output logic                [NMSG-1:0]                         msg_valid,
    output dnb_pkg::msg_class_e [NMSG-1:0]                         msg_cls,
    output logic                [NMSG-1:0][ LEN_W-1:0]             msg_len,
    output logic                [NMSG-1:0][     M-1:0][    UW-1:0] msg_data,
    output logic                                                   type_error
);

  import dnb_pkg::*;

  localparam int OFF_W = $clog2(S);

  typedef struct packed {
    logic             stop;
    logic             err;
    logic             exit;
    logic [POS_W-1:0] pos;
  } hop_t;

  typedef struct packed {
    logic             pad;
    logic             rsvd;
    msg_class_e       cls;
    logic [LEN_W-1:0] len;
  } info_t;

  // -----------------------------------------------------------------------------------------
  // Message in progress
  // -----------------------------------------------------------------------------------------

  logic                           carry_q;  // a message continues in this flit
  logic       [POS_W-1:0]         carry_rem_q;  // its units still to come
  logic       [POS_W-1:0]         carry_got_q;  // its units received so far
  logic       [LEN_W-1:0]         carry_len_q;
  msg_class_e                     carry_cls_q;
  logic       [    M-1:0][UW-1:0] asm_q;

  logic       [POS_W-1:0]         p_units;
  logic                           carry_covers;  // the message in progress takes the whole flit
  logic                           carry_beyond;  // ... and still more after it
  logic                           carry_done;

  always_comb begin
    if (is_fec) begin
      p_units = POS_W'(F256_FEC_PAYLOAD_UNITS);
    end else if (is_f256) begin
      p_units = POS_W'(F256_PAYLOAD_UNITS);
    end else if (is_f68) begin
      p_units = POS_W'(F68_PAYLOAD_UNITS);
    end else begin
      p_units = POS_W'(S);
    end
    carry_covers = carry_q && (carry_rem_q >= p_units);
    carry_beyond = carry_q && (carry_rem_q > p_units);
    carry_done   = carry_q && !carry_beyond;
  end

  // -----------------------------------------------------------------------------------------
  // Header positions: one lookup by the start position
  // -----------------------------------------------------------------------------------------

  logic  [POS_W-1:0] start;
  hop_t  [ HOPS-1:0] hop;  // hop[j]: where message j ends (position of header j+1)
  info_t [ HOPS-1:0] info;  // info[j]: header j

  assign start = carry_q ? carry_rem_q : '0;

  always_comb begin
    hop  = '0;
    info = '0;
    for (int u = 0; u < STARTS; u++) begin
      if (start == POS_W'(unsigned'(u))) begin
        for (int j = 0; j < HOPS; j++) begin
          hop[j]  = hop_t'(hop_tab[j][u]);
          info[j] = info_t'(info_tab[j][u]);
        end
      end
    end
  end

  logic [HOPS-1:0]            hdr_inside;  // header j stands inside the flit
  logic [HOPS-1:0][OFF_W-1:0] hdr_pos;
  logic [HOPS-1:0]            hdr_ok;  // ... and is a message header (not PAD, not reserved)
  logic [HOPS-1:0]            hdr_done;  // its message ends in this flit
  logic [HOPS-1:0]            hdr_carry;  // its message runs into the next flit
  logic                       fifth_inside;
  logic                       rsvd_seen;

  always_comb begin
    for (int j = 0; j < HOPS; j++) begin
      if (j == 0) begin
        hdr_inside[j] = !carry_covers;
        hdr_pos[j]    = start[OFF_W-1:0];
      end else begin
        hdr_inside[j] = !carry_covers && !hop[j-1].stop && !hop[j-1].exit;
        hdr_pos[j]    = hop[j-1].pos[OFF_W-1:0];
      end
      hdr_ok[j]    = hdr_inside[j] && !info[j].pad && !info[j].rsvd;
      hdr_done[j]  = hdr_ok[j] && (!hop[j].exit || (hop[j].pos == '0));
      hdr_carry[j] = hdr_ok[j] && hop[j].exit && (hop[j].pos != '0);
    end
    fifth_inside = !carry_covers && !hop[HOPS-1].stop && !hop[HOPS-1].exit;
    rsvd_seen    = 1'b0;
    for (int j = 0; j < HOPS; j++) begin
      rsvd_seen = rsvd_seen || (hdr_inside[j] && info[j].rsvd);
    end
  end

  assign type_error = flit_valid &&
      (rsvd_seen || (fifth_inside && !unit_pad[hop[HOPS-1].pos[OFF_W-1:0]]));

  // -----------------------------------------------------------------------------------------
  // Data
  // -----------------------------------------------------------------------------------------

  logic [HOPS-1:0][ M-1:0][UW-1:0] hdr_units;
  logic [   M-1:0][UW-1:0]         cont_shifted;
  logic [   M-1:0][UW-1:0]         cont_units;

  for (genvar j = 0; j < HOPS; j++) begin : g_cut
    dnb_flit_unpack_shift #(
        .IN_N (S),
        .OUT_N(M),
        .AMT_W(OFF_W),
        .LEFT (1'b0)
    ) u_cut (
        .in_units (flit_units),
        .amount   (hdr_pos[j]),
        .out_units(hdr_units[j])
    );
  end

  dnb_flit_unpack_shift #(
      .IN_N (M),
      .OUT_N(M),
      .AMT_W(POS_W),
      .LEFT (1'b1)
  ) u_cont (
      .in_units (flit_units[M-1:0]),
      .amount   (carry_got_q),
      .out_units(cont_shifted)
  );

  // Continuation: units already received from the assembly buffer, the rest from this flit.
  always_comb begin
    for (int k = 0; k < M; k++) begin
      cont_units[k] = (POS_W'(unsigned'(k)) < carry_got_q) ? asm_q[k] : cont_shifted[k];
    end
  end

  // Completed messages in stream order, data zero above the length.
  always_comb begin
    msg_valid[0] = flit_valid && carry_done;
    msg_cls[0]   = carry_cls_q;
    msg_len[0]   = carry_len_q;
    for (int j = 0; j < HOPS; j++) begin
      msg_valid[j+1] = flit_valid && hdr_done[j];
      msg_cls[j+1]   = info[j].cls;
      msg_len[j+1]   = info[j].len;
    end
    for (int k = 0; k < M; k++) begin
      msg_data[0][k] = cont_units[k] & {UW{LEN_W'(unsigned'(k)) < carry_len_q}};
      for (int j = 0; j < HOPS; j++) begin
        msg_data[j+1][k] = hdr_units[j][k] & {UW{LEN_W'(unsigned'(k)) < info[j].len}};
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Next message in progress
  // -----------------------------------------------------------------------------------------

  logic                           carry_d;
  logic       [POS_W-1:0]         carry_rem_d;
  logic       [POS_W-1:0]         carry_got_d;
  logic       [LEN_W-1:0]         carry_len_d;
  msg_class_e                     carry_cls_d;
  logic                           asm_load;
  logic       [    M-1:0][UW-1:0] asm_d;

  always_comb begin
    carry_d     = carry_q;
    carry_rem_d = carry_rem_q;
    carry_got_d = carry_got_q;
    carry_len_d = carry_len_q;
    carry_cls_d = carry_cls_q;
    asm_load    = 1'b0;
    asm_d       = cont_units;
    if (!run || flit_drop) begin
      carry_d = 1'b0;
    end else if (flit_valid) begin
      carry_d = 1'b0;
      if (carry_beyond) begin
        carry_d     = 1'b1;
        carry_rem_d = carry_rem_q - p_units;
        carry_got_d = carry_got_q + p_units;
        asm_load    = 1'b1;
      end
      for (int j = 0; j < HOPS; j++) begin
        if (hdr_carry[j]) begin
          carry_d     = 1'b1;
          carry_rem_d = hop[j].pos;
          carry_got_d = POS_W'(info[j].len) - hop[j].pos;
          carry_len_d = info[j].len;
          carry_cls_d = info[j].cls;
          asm_load    = 1'b1;
          asm_d       = hdr_units[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= 1'b0;
    end else begin
      carry_q <= carry_d;
    end
  end

  always_ff @(posedge clk) begin
    if (carry_d) begin
      carry_rem_q <= carry_rem_d;
      carry_got_q <= carry_got_d;
      carry_len_q <= carry_len_d;
      carry_cls_q <= carry_cls_d;
    end
  end

  // The assembly register runs on a copy of clk gated by asm_load: no write-enable multiplexer
  // on its bits.
  logic asm_clk;

  dnb_clk_gate u_asm_clk_gate (
      .clk    (clk),
      .en     (asm_load),
      .test_en(1'b0),
      .gclk   (asm_clk)
  );

  always_ff @(posedge asm_clk) begin
    asm_q <= asm_d;
  end

endmodule
