// dnb_flit_unpacker: flit unpacker of the receive protocol layer.
// Function: takes one FDI payload flit per cycle (no backpressure). Drops flits whose protocol ID
//   is not 0 or whose stack ID is not stack_id (evt_unsupported_id; the message in progress is
//   discarded). Walks the message unit stream: a message in progress from the previous flit
//   continues, then up to 4 headers start; PAD ends the flit; a reserved type discards the rest
//   of the flit (evt_msg_type_error) and parsing restarts at unit 0 of the next flit as a header.
//   The flit payload is 31 units in F256, 30 with FEC (fec), 8 in F68, the beat in Raw.
//   Completed messages are delivered whole into their class's interface, up to 2 per class per
//   cycle with slot 0 the older; credit returns go to credit_rx. Message lengths follow the
//   registered data-width ratio (narrow_log2: W, R and stream beats of the narrower partner's
//   width, dnb_pkg::msg_units_narrow); the units are delivered as received.
// Pipeline: stage 1 ID check and header tables (dnb_flit_unpack_decode); stage 2 message
//   extraction (dnb_flit_unpack_extract) and class routing into the output registers
//   (dnb_flit_unpack_route).
// Latency: pl_valid in cycle t, delivery valid in cycle t+2.
// Handshakes: none (FDI receive and dnb_msg_rx_if have no backpressure). link_up low or an
//   unsupported flit_fmt: flits ignored, message in progress discarded, outputs idle.
// Events: one-cycle pulses, evt_unsupported_id one cycle and evt_msg_type_error two cycles
//   after the flit.
module dnb_flit_unpacker #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Flit payloads in
           dnb_fdi_if.proto_rx                              fdi,
    // Control
    input  dnb_pkg::flit_fmt_e                              flit_fmt,
    input  logic                                            fec,
    input  logic                                            link_up,
    input  logic                                            stack_id,
    // Data-width ratio of a mixed pair (dnb_link_if.narrow_log2, fixed while link_up)
    input  logic               [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    // Messages out, one interface per class
           dnb_msg_rx_if.src                                req_rx,
           dnb_msg_rx_if.src                                rsp_rx,
           dnb_msg_rx_if.src                                strm_rx,
    // Credit returns out
           dnb_credit_if.src                                credit_rx,
    // Events
    output logic                                            evt_unsupported_id,
    output logic                                            evt_msg_type_error
);

  import dnb_pkg::*;

  localparam int S = fdi_units(CFG);
  localparam int M = max_msg_units(CFG);
  localparam int UW = UNIT_W;
  localparam int LEN_W = $clog2(M + 1);
  localparam int POS_W = $clog2(S + 1);
  localparam int STARTS = (M < S) ? M : S;
  localparam int HOPS = MAX_HDRS_PER_FLIT;
  localparam int HOP_W = POS_W + 3;
  localparam int INFO_W = LEN_W + 4;
  localparam int NMSG = HOPS + 1;
  localparam int NOUT = 3;
  localparam int SLOTS = MAX_CLASS_ENDS_PER_FLIT;
  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != '0;
  localparam bit HAS_F68 = (CFG.formats & FMT_MASK_F68) != '0;
  localparam bit HAS_RAW = (CFG.formats & FMT_MASK_RAW) != '0;

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_flit_unpacker: illegal configuration record (rule %0d)", cfg_error(CFG));
  end
  if (S < F68_PAYLOAD_UNITS || (S & (S - 1)) != 0) begin : g_bad_fdi
    $error("dnb_flit_unpacker: the FDI beat must be a power-of-two number of units, at least 8");
  end
  // A message that continues from the previous flit ends at most M-1 units into this one; the
  // tables cover those start positions, which must lie inside the beat.
  if (M > S) begin : g_bad_msg
    $error("dnb_flit_unpacker: the longest message (%0d units) exceeds the FDI beat", M);
  end

  // -----------------------------------------------------------------------------------------
  // Run control and format
  // -----------------------------------------------------------------------------------------

  logic                          run_q;
  logic                          run;
  flit_fmt_e                     fmt_q;
  logic                          fec_q;
  logic      [NARROW_LOG2_W-1:0] narrow_q;
  logic                          fmt_supported;
  logic                          is_f256;
  logic                          is_fec;
  logic                          is_f68;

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
      run_q    <= 1'b0;
      fmt_q    <= FMT_NONE;
      fec_q    <= 1'b0;
      narrow_q <= '0;
    end else begin
      run_q    <= link_up && fmt_supported;
      fmt_q    <= flit_fmt;
      fec_q    <= fec;
      narrow_q <= narrow_log2;
    end
  end

  assign run     = run_q && link_up;
  assign is_f256 = HAS_F256 && (fmt_q == FMT_F256);
  assign is_fec  = is_f256 && fec_q;
  assign is_f68  = (fmt_q == FMT_F68);

  // -----------------------------------------------------------------------------------------
  // Stage 1: ID check and header tables
  // -----------------------------------------------------------------------------------------

  logic                                    flit_valid;
  logic                                    flit_drop;
  logic [   S-1:0][    UW-1:0]             flit_units;
  logic [HOPS-1:0][STARTS-1:0][ HOP_W-1:0] hop_tab;
  logic [HOPS-1:0][STARTS-1:0][INFO_W-1:0] info_tab;
  logic [   S-1:0]                         unit_pad;

  dnb_flit_unpack_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .is_f256           (is_f256),
      .is_fec            (is_fec),
      .is_f68            (is_f68),
      .narrow_log2       (narrow_q),
      .stack_id          (stack_id),
      .pl_valid          (fdi.pl_valid),
      .pl_data           (fdi.pl_data),
      .pl_proto_id       (fdi.pl_proto_id),
      .pl_stack_id       (fdi.pl_stack_id),
      .flit_valid        (flit_valid),
      .flit_drop         (flit_drop),
      .flit_units        (flit_units),
      .hop_tab           (hop_tab),
      .info_tab          (info_tab),
      .unit_pad          (unit_pad),
      .evt_unsupported_id(evt_unsupported_id)
  );

  // -----------------------------------------------------------------------------------------
  // Stage 2: extraction and delivery
  // -----------------------------------------------------------------------------------------

  logic       [NMSG-1:0]                    msg_valid;
  msg_class_e [NMSG-1:0]                    msg_cls;
  logic       [NMSG-1:0][LEN_W-1:0]         msg_len;
  logic       [NMSG-1:0][    M-1:0][UW-1:0] msg_data;
  logic                                     type_error;

  dnb_flit_unpack_extract #(
      .CFG(CFG)
  ) u_extract (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .is_f256   (is_f256),
      .is_fec    (is_fec),
      .is_f68    (is_f68),
      .flit_valid(flit_valid),
      .flit_drop (flit_drop),
      .flit_units(flit_units),
      .hop_tab   (hop_tab),
      .info_tab  (info_tab),
      .unit_pad  (unit_pad),
      .msg_valid (msg_valid),
      .msg_cls   (msg_cls),
      .msg_len   (msg_len),
      .msg_data  (msg_data),
      .type_error(type_error)
  );

  logic [NOUT-1:0][SLOTS-1:0]                    out_valid;
  logic [NOUT-1:0][SLOTS-1:0][    M-1:0][UW-1:0] out_data;
  logic [NOUT-1:0][SLOTS-1:0][LEN_W-1:0]         out_len;

  dnb_flit_unpack_route #(
      .CFG(CFG)
  ) u_route (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .msg_valid    (msg_valid),
      .msg_cls      (msg_cls),
      .msg_len      (msg_len),
      .msg_data     (msg_data),
      .type_error   (type_error),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_len      (out_len),
      .cred_valid   (credit_rx.valid),
      .cred_credits (credit_rx.credits),
      .evt_msg_error(evt_msg_type_error)
  );

  assign req_rx.valid      = out_valid[CLS_REQ];
  assign req_rx.data       = out_data[CLS_REQ];
  assign req_rx.num_units  = out_len[CLS_REQ];
  assign rsp_rx.valid      = out_valid[CLS_RSP];
  assign rsp_rx.data       = out_data[CLS_RSP];
  assign rsp_rx.num_units  = out_len[CLS_RSP];
  assign strm_rx.valid     = out_valid[CLS_STRM];
  assign strm_rx.data      = out_data[CLS_STRM];
  assign strm_rx.num_units = out_len[CLS_STRM];

endmodule
