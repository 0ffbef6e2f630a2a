// dnb_flit_packer: flit packer and arbiter of the transmit protocol layer.
// Function: takes messages of the classes REQ, RSP, STRM and CRED, at most two per cycle and one
//   per class (weighted round robin over the four classes, a credit return's wait bounded), appends
//   them to the message unit stream and cuts it into FDI payloads of 31 (F256, unit 31 zero), 30
//   (F256 with FEC, fec: units 30 and 31 zero), 8 (F68) or fdi_bytes/8 (Raw) units, enforcing the
//   packing rules of the specification: at most 4 headers, 2 message ends per class and 1 credit
//   return per flit; PAD only where a header would start, the rest of the flit zero; a partly
//   filled flit only when nothing waits and partial_timeout cycles have passed since the last
//   message was taken, or when a rule forces it.
// Pipeline: stage 1 arbitration (dnb_flit_pack_arb) and unit placement (dnb_flit_pack_place);
//   stage 2 rotation into a 4-flit unit buffer and flit cut into the FDI output register
//   (dnb_flit_pack_buffer).
// Latency: message handshake in cycle t, lp_valid in cycle t+2 when the FDI is ready and the flit
//   is full or closed at once (partial_timeout 0).
// Handshakes: dnb_msg_if valid/ready per class (ready is combinational from valid and state);
//   FDI lp_valid/pl_trdy, lp_valid and data held until pl_trdy. link_up low or an unsupported
//   flit_fmt: nothing taken, the unit stream and the output flit are discarded.
// Events: evt_flit_sent per FDI transfer, evt_partial_flit per transfer of a flit that ends in
//   PAD; one-cycle pulses, registered (one cycle after the transfer).
module dnb_flit_packer #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Messages in, one interface per class (credit already consumed by the TX bridge)
           dnb_msg_if.dst                                      req_msg,
           dnb_msg_if.dst                                      rsp_msg,
           dnb_msg_if.dst                                      strm_msg,
           dnb_msg_if.dst                                      cred_msg,
    // Flit payloads out
           dnb_fdi_if.proto_tx                                 fdi,
    // Control
    input  dnb_pkg::flit_fmt_e                                 flit_fmt,
    input  logic                                               fec,
    input  logic                                               link_up,
    input  logic                                               stack_id,
    input  logic               [                     3:0][7:0] class_weight,
    input  logic               [dnb_reg_pkg::TIMER_W-1:0]      partial_timeout,
    // Events
    output logic                                               evt_flit_sent,
    output logic                                               evt_partial_flit
);

  import dnb_pkg::*;

  localparam int S = fdi_units(CFG);
  localparam int M = max_msg_units(CFG);
  localparam int UW = UNIT_W;
  localparam int LEN_W = $clog2(M + 1);
  localparam int NCLS = NUM_CLASSES;
  localparam int NSLOT = 4;
  localparam int SUBS = S / F68_PAYLOAD_UNITS;
  localparam int FA_W = $clog2(NSLOT * SUBS) + 1;
  localparam int SLOT_W = $clog2(NSLOT);
  localparam int OFF_W = $clog2(S);
  localparam int EDGE_W = OFF_W + 1;
  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != '0;
  localparam bit HAS_F68 = (CFG.formats & FMT_MASK_F68) != '0;
  localparam bit HAS_RAW = (CFG.formats & FMT_MASK_RAW) != '0;

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_flit_packer: illegal configuration record (rule %0d)", cfg_error(CFG));
  end
  if (S < F68_PAYLOAD_UNITS || (S & (S - 1)) != 0) begin : g_bad_fdi
    $error("dnb_flit_packer: the FDI beat must be a power-of-two number of units, at least 8");
  end
  // A message must fit in one slot ring (S, or S-1 in F256) so that it spans at most two slots.
  if (M > S - (HAS_F256 ? 1 : 0)) begin : g_bad_msg
    $error("dnb_flit_packer: the longest message (%0d units) exceeds the FDI beat", M);
  end

  // -----------------------------------------------------------------------------------------
  // Run control and format
  // -----------------------------------------------------------------------------------------

  // run_q: link up and a format this configuration supports, registered with the format so that
  // a format change that coincides with link up is seen before the first message is taken.
  logic      run_q;
  logic      run;
  flit_fmt_e fmt_q;
  logic      fec_q;
  logic      fmt_supported;
  logic      is_f256;
  logic      is_fec;
  logic      is_f68;

  always_comb begin
    case (flit_fmt)
      FMT_F256: fmt_supported = HAS_F256;
      FMT_F68:  fmt_supported = HAS_F68;
      FMT_RAW:  fmt_supported = HAS_RAW;
      FMT_NONE: fmt_supported = 1'b0;
      default:  fmt_supported = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      fmt_q <= FMT_NONE;
      fec_q <= 1'b0;
    end else begin
      run_q <= link_up && fmt_supported;
      fmt_q <= flit_fmt;
      fec_q <= fec;
    end
  end

  assign run     = run_q && link_up;
  assign is_f256 = HAS_F256 && (fmt_q == FMT_F256);
  assign is_fec  = is_f256 && fec_q;
  assign is_f68  = (fmt_q == FMT_F68);

  // -----------------------------------------------------------------------------------------
  // Class inputs
  // -----------------------------------------------------------------------------------------

  logic [NCLS-1:0]                    msg_valid;
  logic [NCLS-1:0]                    msg_ready;
  logic [NCLS-1:0][LEN_W-1:0]         msg_len;
  logic [NCLS-1:0][    M-1:0][UW-1:0] in_units;

  always_comb begin
    msg_valid[CLS_REQ]  = req_msg.valid;
    msg_valid[CLS_RSP]  = rsp_msg.valid;
    msg_valid[CLS_STRM] = strm_msg.valid;
    msg_valid[CLS_CRED] = cred_msg.valid;
    msg_len[CLS_REQ]    = req_msg.num_units;
    msg_len[CLS_RSP]    = rsp_msg.num_units;
    msg_len[CLS_STRM]   = strm_msg.num_units;
    msg_len[CLS_CRED]   = cred_msg.num_units;
    in_units[CLS_REQ]  = req_msg.data;
    in_units[CLS_RSP]  = rsp_msg.data;
    in_units[CLS_STRM] = strm_msg.data;
    in_units[CLS_CRED] = cred_msg.data;
  end

  assign req_msg.ready  = msg_ready[CLS_REQ];
  assign rsp_msg.ready  = msg_ready[CLS_RSP];
  assign strm_msg.ready = msg_ready[CLS_STRM];
  assign cred_msg.ready = msg_ready[CLS_CRED];

  // -----------------------------------------------------------------------------------------
  // Stage 1: arbitration and placement
  // -----------------------------------------------------------------------------------------

  logic [NCLS-1:0]             first_ok;
  logic [NCLS-1:0]             second_ok;
  logic                        hdr_room2;
  logic                        space_single;
  logic                        space_dual;
  logic                        take;
  logic                        dual;
  logic [NCLS-1:0]             sel0;
  logic [NCLS-1:0]             sel1;
  logic [FA_W-1:0]             tail_fa;
  logic [FA_W-1:0]             head_fa;
  logic                        close_now;
  logic [     1:0][SLOT_W-1:0] place_slot;
  logic [     1:0][ OFF_W-1:0] place_start;
  logic [     1:0][EDGE_W-1:0] place_end;

  dnb_flit_pack_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (msg_valid),
      .first_ok    (first_ok),
      .second_ok   (second_ok),
      .take_allowed(run && space_single),
      .dual_allowed(space_dual && hdr_room2),
      .class_weight(class_weight),
      .take        (take),
      .dual        (dual),
      .sel0        (sel0),
      .sel1        (sel1),
      .ready       (msg_ready)
  );

  dnb_flit_pack_place #(
      .CFG(CFG)
  ) u_place (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .is_f256        (is_f256),
      .is_fec         (is_fec),
      .is_f68         (is_f68),
      .partial_timeout(partial_timeout),
      .num_units      (msg_len),
      .any_valid      (msg_valid != '0),
      .take           (take),
      .dual           (dual),
      .sel0           (sel0),
      .sel1           (sel1),
      .head_fa        (head_fa),
      .first_ok       (first_ok),
      .second_ok      (second_ok),
      .hdr_room2      (hdr_room2),
      .space_single   (space_single),
      .space_dual     (space_dual),
      .tail_fa        (tail_fa),
      .close_now      (close_now),
      .place_slot     (place_slot),
      .place_start    (place_start),
      .place_end      (place_end)
  );

  // Units of the two messages taken (select over the one-hot class selects).
  logic [1:0][M-1:0][UW-1:0] load_units;

  always_comb begin
    load_units = '0;
    for (int c = 0; c < NCLS; c++) begin
      if (sel0[c]) load_units[0] = in_units[c];
      if (sel1[c]) load_units[1] = in_units[c];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage 2: unit buffer, flit cut and FDI output
  // -----------------------------------------------------------------------------------------

  logic [S-1:0][UW-1:0] lp_data;

  dnb_flit_pack_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .is_f256         (is_f256),
      .is_fec          (is_fec),
      .is_f68          (is_f68),
      .load            ({dual, take}),
      .load_units      (load_units),
      .load_slot       (place_slot),
      .load_start      (place_start),
      .load_end        (place_end),
      .tail_fa         (tail_fa),
      .close_now       (close_now),
      .head_fa         (head_fa),
      .stack_id        (stack_id),
      .lp_valid        (fdi.lp_valid),
      .lp_data         (lp_data),
      .lp_stack_id     (fdi.lp_stack_id),
      .pl_trdy         (fdi.pl_trdy),
      .evt_flit_sent   (evt_flit_sent),
      .evt_partial_flit(evt_partial_flit)
  );

  assign fdi.lp_data     = lp_data;
  assign fdi.lp_proto_id = PROTO_ID_DANUBE;

endmodule
