// dnb_adapter_sva: bound checker of dnb_adapter (retry engine and adapter link state manager).
//
// Checks, from the chapter "Die-to-die adapter":
//   - Order across the link: in F256 and F68 every FDI beat a die takes is recorded under its
//     number (beats taken since link reset) with a 32-bit signature of its payload units and IDs;
//     the partner's FDI must deliver beats numbered 0, 1, 2, .. since its link reset, each with the
//     signature recorded under that number. A flit lost, duplicated or reordered across a replay
//     or retrain fails. The records are shared through dnb_adapter_sva_pkg; the check runs when
//     exactly two adapters are bound (the two-die testbench) and skips a number whose record was
//     dropped by the sender's link reset.
//   - The retry buffer never holds more than retry_flits beats (counted here from the FDI takes
//     and the acks seen by the transmitter), so no write lands on an unacknowledged flit.
//   - Power-management entry (ACTIVE to L1 or L2) only with the retry buffer empty and every
//     received flit acknowledged; no FDI beat taken in L1 or L2.
//   - No LINKMGMT message acted on before the phase that expects it: a message the acceptance
//     table lists as waiting at the head in the current phase is never popped, and a popped
//     message that the phase does not expect is discarded as stale (evt_stale_msg next cycle).
// Attached to every dnb_adapter by the bind in dv/assertions/dnb_tb_bind.sv.
module dnb_adapter_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int FDI_W = CFG.fdi_bytes * 8
) (
    input logic                                         clk,
    input logic                                         rst_n,
    // Link control from the LSM
    input dnb_pkg::flit_fmt_e                           flit_fmt,
    input logic                                         link_reset,
    input dnb_pkg::lsm_state_e                          lsm_state,
    input dnb_lsm_pkg::lsm_phase_e                      phase,
    // FDI
    input logic                                         lp_valid,
    input logic                                         pl_trdy,
    input logic                    [         FDI_W-1:0] lp_data,
    input logic                    [               1:0] lp_proto_id,
    input logic                                         lp_stack_id,
    input logic                                         pl_valid,
    input logic                    [         FDI_W-1:0] pl_data,
    input logic                    [               1:0] pl_proto_id,
    input logic                                         pl_stack_id,
    // Retry state
    input logic                                         retry_empty,
    input logic                                         rx_all_acked,
    input logic                    [dnb_pkg::SEQ_W-1:0] una,
    // LINKMGMT receive head
    input logic                                         sb_rx_valid,
    input logic                                         sb_rx_ready,
    input logic                    [              63:0] sb_rx_hdr,
    input logic                                         evt_stale_msg
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_pkg::*;

  localparam int SIG_W = 32;
  localparam logic [SEQ_W-1:0] SEQ_DEPTH = SEQ_W'(CFG.retry_flits);

  int slot = -1;
  initial slot = dnb_adapter_sva_pkg::claim();

  logic seq_fmt;
  logic take;
  logic deliver;
  logic [SEQ_W-1:0] tx_count_q;  // beats taken since link reset
  logic [SEQ_W-1:0] rx_count_q;  // beats delivered since link reset
  logic [SEQ_W-1:0] out;
  logic deliver_ok;
  sb_hdr_t head_hdr;
  logic pop;

  assign seq_fmt = (flit_fmt == FMT_F256) || (flit_fmt == FMT_F68);
  assign take    = lp_valid && pl_trdy && seq_fmt && !link_reset;
  assign deliver = pl_valid && seq_fmt && !link_reset;

  // Signature of one beat: the payload units of the format, each 32-bit word rotated by its
  // position (so that moved words change it), and the protocol and stack IDs.
  function automatic logic [SIG_W-1:0] signature(logic [FDI_W-1:0] data, logic [1:0] proto,
                                                 logic stack, flit_fmt_e fmt);
    logic [SIG_W-1:0] s;
    logic [SIG_W-1:0] w;
    int bits;
    bits = (fmt == FMT_F256) ? F256_PAYLOAD_UNITS * UNIT_W : F68_PAYLOAD_UNITS * UNIT_W;
    if (bits > FDI_W) bits = FDI_W;
    s = {29'h0, proto, stack};
    for (int k = 0; k < FDI_W / SIG_W; k++) begin
      if (k * SIG_W < bits) begin
        w = data[k*SIG_W+:SIG_W];
        s = s ^ ((w << (k % SIG_W)) | (w >> ((SIG_W - (k % SIG_W)) % SIG_W))) ^
            SIG_W'(unsigned'(k));
      end
    end
    return s;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      tx_count_q <= '0;
      rx_count_q <= '0;
      if (slot >= 0) dnb_adapter_sva_pkg::drop_all(slot);
    end else begin
      if (take) begin
        if (slot >= 0) begin
          dnb_adapter_sva_pkg::record(slot, int'(tx_count_q), signature(
                                      lp_data, lp_proto_id, lp_stack_id, flit_fmt));
        end
        tx_count_q <= tx_count_q + 1'b1;
      end
      if (deliver) rx_count_q <= rx_count_q + 1'b1;
    end
  end

  // The partner's record of the beat numbered rx_count_q, if any.
  always_comb begin
    deliver_ok = 1'b1;
    if (deliver && slot >= 0 && dnb_adapter_sva_pkg::paired()) begin
      deliver_ok = dnb_adapter_sva_pkg::sig_equal(
          1 - slot, int'(rx_count_q), signature(pl_data, pl_proto_id, pl_stack_id, flit_fmt));
    end
  end

  a_delivery_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> deliver_ok)
  else
    $error(
        "dnb_adapter_sva: delivered beat %0d differs from the partner's beat of that number",
        rx_count_q
    );

  // Retry buffer occupancy from the FDI takes and the transmitter's oldest unacknowledged number.
  assign out = tx_count_q - una;

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) take |-> (out < SEQ_DEPTH));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) out <= SEQ_DEPTH);

  // Power management entry: retry buffer empty, every received flit acknowledged.
  a_pm_entry_drained :
  assert property (
      @(posedge clk) disable iff (!rst_n) ((lsm_state == LSM_L1 || lsm_state == LSM_L2) && $past(
      lsm_state
  ) == LSM_ACTIVE) |-> $past(
      retry_empty && rx_all_acked
  ));

  a_no_take_in_pm :
  assert property (@(posedge clk) disable iff (!rst_n) (lsm_state == LSM_L1 || lsm_state == LSM_L2)
                   |-> !(lp_valid && pl_trdy));

  // LINKMGMT acceptance (table "Sideband message acceptance"). Phases outside the table (the
  // LSM's internal PM_ENTER, L2_ACTIVATE and LE_FLUSH steps) are not checked.
  function automatic logic in_table(lsm_phase_e ph);
    return !(ph inside {PH_PM_ENTER, PH_L2_ACTIVATE, PH_LE_FLUSH});
  endfunction

  function automatic logic waits(lsm_phase_e ph, logic [7:0] c);
    case (ph)
      PH_IDLE, PH_TRAIN: return c == LM_PARAM_REQ;
      PH_PARAM: return c == LM_ACTIVE_REQ;
      PH_RETRAIN_STOP, PH_RETRAIN: return c == LM_PM_REQ || c == LM_WAKE_REQ;
      PH_LINKERROR: return c == LM_PARAM_REQ;
      // Phases in which no message waits at the head.
      PH_ACTIVATE, PH_RUN, PH_PM_DRAIN, PH_PM_WAIT, PH_PM_REMOTE, PH_PM_ENTER, PH_L1_IDLE,
          PH_L1_WAKE, PH_L2_IDLE, PH_L2_WAKE, PH_L2_ACTIVATE, PH_LE_FLUSH:
      return 1'b0;
      // A phase value outside the enumeration.
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic expected(lsm_phase_e ph, logic [7:0] c);
    if (c == LM_LINKERROR) return 1'b1;
    case (ph)
      PH_PARAM: return c == LM_PARAM_REQ || c == LM_PARAM_RSP;
      PH_ACTIVATE: return c == LM_PARAM_REQ || c == LM_ACTIVE_REQ || c == LM_ACTIVE_RSP;
      // LM_ACTIVE_RSP after the link came up on a good mainband word is taken in RUN (a known
      // difference of the LSM from the table); LM_PM_NAK is the second answer of a PM entry both
      // dies refused (PM entry abort).
      PH_RUN, PH_PM_DRAIN:
      return c == LM_PM_REQ || c == LM_RETRAIN_REQ || c == LM_WAKE_REQ || c == LM_ACTIVE_RSP ||
          c == LM_PM_NAK;
      PH_PM_WAIT: return c == LM_PM_ACK || c == LM_PM_NAK || c == LM_PM_REQ || c == LM_RETRAIN_REQ;
      PH_PM_REMOTE: return c == LM_RETRAIN_REQ || c == LM_PM_NAK;
      // LM_PM_ACK: the partner's, sent again before its PHY reached the state (lost PM
      // acknowledge).
      PH_L1_IDLE, PH_L2_IDLE: return c == LM_WAKE_REQ || c == LM_PM_ACK;
      PH_L1_WAKE: return c == LM_WAKE_REQ || c == LM_WAKE_RSP;
      PH_L2_WAKE:
      return c == LM_WAKE_REQ || c == LM_WAKE_RSP || c == LM_ACTIVE_REQ || c == LM_ACTIVE_RSP ||
          c == LM_PARAM_REQ;
      PH_RETRAIN_STOP, PH_RETRAIN: return c == LM_RETRAIN_REQ;
      // Phases that expect no message but LM_LINKERROR (PH_PM_ENTER, PH_L2_ACTIVATE and
      // PH_LE_FLUSH are outside the table and not checked).
      PH_IDLE, PH_TRAIN, PH_PM_ENTER, PH_L2_ACTIVATE, PH_LINKERROR, PH_LE_FLUSH: return 1'b0;
      // A phase value outside the enumeration.
      default: return 1'b0;
    endcase
  endfunction

  assign head_hdr = sb_hdr_t'(sb_rx_hdr);
  assign pop = sb_rx_valid && sb_rx_ready;

  a_early_msg_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (pop && in_table(
      phase
  )) |-> !waits(
      phase, head_hdr.code
  ))
  else
    $error(
        "dnb_adapter_sva: LINKMGMT code %0h popped early in phase %s", head_hdr.code, phase.name()
    );

  a_unexpected_msg_stale :
  assert property (@(posedge clk) disable iff (!rst_n) (pop && in_table(
      phase
  ) && !expected(
      phase, head_hdr.code
  )) |=> evt_stale_msg)
  else
    $error(
        "dnb_adapter_sva: LINKMGMT code %0h acted on in phase %s",
        $past(
            head_hdr.code
        ),
        $past(
            phase
        )
    );

endmodule
