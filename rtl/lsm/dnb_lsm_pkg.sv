// dnb_lsm_pkg: constants, types and elaboration functions of the adapter link state manager and
// the flit-to-RDI gearboxes. Holds the granule arithmetic of the 68-byte gearbox, the PDS flit,
// the data layout of LM_PARAM_REQ and LM_PARAM_RSP, the LSM phases with their mapping to
// lsm_state_e, the sideband acceptance table of the phases and the format selection of the
// parameter exchange (specification chapter "Die-to-die adapter", sections "68-byte gearbox",
// "Adapter link state manager" and "Parameter exchange").
package dnb_lsm_pkg;

  import dnb_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Gearbox granules: every F68 flit position is a multiple of 4 bytes, because flits are 68 bytes
  // (17 granules) and the granule G of the pause rule is 32 x 2^k bytes.
  // ---------------------------------------------------------------------------------------------

  localparam int GRAN_BYTES = 4;
  localparam int GRAN_W = GRAN_BYTES * 8;
  localparam int F68_GRANS = F68_BYTES / GRAN_BYTES;
  localparam int F68_W = F68_BYTES * 8;
  localparam int FLIT_W = F256_BYTES * 8;

  // RDI width code of the parameter exchange: log2(rdi_bytes / 32), 0 (32 bytes) to 4 (512 bytes).
  localparam int RDI_CODE_W = 3;
  localparam int RDI_CODE_BASE_BYTES = 32;
  localparam int RDI_CODE_MAX = 4;
  // Widest G in granules (512 bytes) and the width of a stream position modulo that G.
  localparam int G_MAX_GRANS = (RDI_CODE_BASE_BYTES << RDI_CODE_MAX) / GRAN_BYTES;
  localparam int G_POS_W = $clog2(G_MAX_GRANS);
  // Granules of the smallest G (32 bytes).
  localparam int G_MIN_GRANS = RDI_CODE_BASE_BYTES / GRAN_BYTES;

  localparam logic [RDI_CODE_W-1:0] RDI_CODE_TOP = RDI_CODE_W'(RDI_CODE_MAX);

  // G - 1 in granules for an RDI width code (a code above the widest counts as the widest).
  function automatic logic [G_POS_W-1:0] gran_mask(logic [RDI_CODE_W-1:0] code);
    logic [G_POS_W-1:0] mask;
    mask = '1;
    if (code < RDI_CODE_TOP) begin
      mask = mask >> (RDI_CODE_TOP - code);
    end
    return mask;
  endfunction

  function automatic int rdi_code(cfg_t cfg);
    int code;
    code = 0;
    for (int k = 0; k <= RDI_CODE_MAX; k++) begin
      if ((RDI_CODE_BASE_BYTES << k) < rdi_bytes(cfg)) code = k + 1;
    end
    return code;
  endfunction

  // The PDS flit of the F68 format: type PDS, every other header bit 0, payload zero, valid CRC
  // (CRC-16 over bytes 0..65 as the chapter "Flit and message formats" defines it, bit-serial).
  function automatic logic [F68_W-1:0] pds_flit();
    logic [  F68_W-1:0] flit;
    logic [CRC16_W-1:0] crc;
    logic               feedback;
    flit      = '0;
    flit[1:0] = FLIT_PDS;
    crc       = CRC16_INIT;
    for (int i = 0; i < F68_BYTES - F68_CRC_BYTES; i++) begin
      for (int b = 7; b >= 0; b--) begin
        feedback = crc[CRC16_W-1] ^ flit[8*i+b];
        crc = {crc[CRC16_W-2:0], 1'b0} ^ (feedback ? CRC16_POLY : '0);
      end
    end
    flit[8*(F68_BYTES-2)+:8] = crc[15:8];
    flit[8*(F68_BYTES-1)+:8] = crc[7:0];
    return flit;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // F68 receive ring (dnb_gearbox_f68_rx): the backlog bound of the unit document (section
  // "68-byte receive gearbox", "Ring sizing"), in RDI words, at the word rate of the top rate
  // ---------------------------------------------------------------------------------------------

  // Cycles from the issue of a cut to the issue of the cut that restarts after it: the cut
  // register, the two CRC-16 stages and the decision.
  localparam int F68_RX_RESTART = 4;

  // Link-clock cycles per RDI word at the top rate: 1 at 8 GT/s, 2 at 4 GT/s, 4 at 2 GT/s.
  function automatic int f68_rx_word_cycles(rate_e max_rate);
    case (max_rate)
      RATE_GT8: return 1;
      RATE_GT4: return 2;
      RATE_GT2, RATE_RSVD: return 4;
      default: return 4;
    endcase
  endfunction

  // The most RDI words that arrive in n consecutive cycles at a word every t cycles.
  function automatic int f68_rx_words_in(int t, int n);
    return (n + t - 1) / t;
  endfunction

  // Words one cut can touch: an offset of up to a word less one granule, plus 17 granules.
  function automatic int f68_rx_win_words(cfg_t cfg);
    int wg;
    wg = rdi_bytes(cfg) / GRAN_BYTES;
    return (wg - 1 + F68_GRANS - 1) / wg + 1;
  endfunction

  // RESYNC lag limit (TG6) in words before the next word to arrive: the lag of the first
  // candidate after a flit error cut as soon as its last word was in, so that an isolated error
  // skips no candidate. At least one window, so that a candidate at the limit can be cut.
  function automatic int f68_rx_skip_words(cfg_t cfg);
    int wg;
    int t;
    int skip;
    wg = rdi_bytes(cfg) / GRAN_BYTES;
    t = f68_rx_word_cycles(cfg.max_rate);
    skip = f68_rx_win_words(cfg) + f68_rx_words_in(t, F68_RX_RESTART - 1) -
        (F68_GRANS + wg - 1) / wg;
    return (skip < f68_rx_win_words(cfg)) ? f68_rx_win_words(cfg) : skip;
  endfunction

  // The most words the ring holds for a RESYNC lag limit of skip words: the lag of a cut behind
  // the next word to arrive (a RESYNC candidate at most skip + 1; the first cut after a good
  // candidate that much more the words of a restart, less the words a flit covers; one word more
  // in step where a flit is shorter than a word; at least a window), plus the words that arrive
  // while that cut is in flight and in the cycle after it.
  function automatic int f68_rx_need(cfg_t cfg, int skip);
    int wg;
    int t;
    int lag;
    wg  = rdi_bytes(cfg) / GRAN_BYTES;
    t   = f68_rx_word_cycles(cfg.max_rate);
    lag = skip + f68_rx_words_in(t, 1) + f68_rx_words_in(t, F68_RX_RESTART) - F68_GRANS / wg;
    if (F68_GRANS < wg) lag = lag + 1;
    if (lag < f68_rx_win_words(cfg)) lag = f68_rx_win_words(cfg);
    return lag + f68_rx_words_in(t, F68_RX_RESTART + 1);
  endfunction

  // A legal configuration of the parameter range with an RDI word of 32 << wc bytes (modules of 16
  // lanes up to 64 bytes, of 64 lanes from 128 bytes) and the top rate max_rate (chapter
  // "Parameters and configurations"): the bound depends on the word and the rate only, so these
  // cover every legal configuration.
  function automatic cfg_t f68_rx_range_cfg(int wc, rate_e max_rate);
    cfg_t c;
    c             = CFG_BASEBAND_DFE;
    c.lanes       = (wc < 2) ? 16 : 64;
    c.num_modules = (wc < 2) ? (1 << wc) : (1 << (wc - 2));
    c.max_rate    = max_rate;
    return c;
  endfunction

  // Ring depth: the smallest power of 2 that holds the bound.
  function automatic int f68_rx_ring_words(cfg_t cfg);
    int need;
    int words;
    need  = f68_rx_need(cfg, f68_rx_skip_words(cfg));
    words = 1;
    while (words < need) words = words * 2;
    return words;
  endfunction

  // A configuration record whose only format is F68: the CRC checker of the receive gearbox then
  // carries and reduces only the 68 bytes of an F68 flit.
  function automatic cfg_t f68_only(cfg_t cfg);
    cfg_t c;
    c = cfg;
    c.formats = FMT_MASK_F68;
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Parameter exchange: data of LM_PARAM_REQ and LM_PARAM_RSP (PX1)
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [4:0]            rsvd59;    // [63:59] sent 0
    logic [RDI_CODE_W-1:0] rdi_code;  // [58:56] log2(rdi_bytes / 32)
    credits_t              pools;     // [55:8]  WREQ_HDR in [15:8] .. STRM_DATA in [55:48]
    logic [1:0]            rsvd6;     // [7:6]   sent 0
    logic                  fdi_256;   // [5]     FDI is 256 bytes (1) or 64 bytes (0)
    logic                  stack_id;  // [4]     sender's local stack ID
    logic                  fec;       // [3]     sender asks for F256 with FEC (request, support)
    logic [FMT_MASK_W-1:0] formats;   // [2:0]   REQ: formats offered; RSP: selected, one bit set
  } lm_param_t;

  // The LINKMGMT codes (dnb_phy_pkg LM_*) are 1 to 11: the LSM's transition logic carries their
  // low LM_IDX_W bits and widens them once for the message header (checked at elaboration).
  localparam int LM_IDX_W = 4;

  // The upper bits of a code are 0 (LM_CODES_FIT).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LM_IDX_W-1:0] lm_idx(logic [7:0] code);
    return code[LM_IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // 1 when every LM_* code fits in LM_IDX_W bits.
  localparam logic [7:0] LM_ALL_CODES = dnb_phy_pkg::LM_PARAM_REQ | dnb_phy_pkg::LM_PARAM_RSP |
      dnb_phy_pkg::LM_ACTIVE_REQ | dnb_phy_pkg::LM_ACTIVE_RSP | dnb_phy_pkg::LM_PM_REQ |
      dnb_phy_pkg::LM_PM_ACK | dnb_phy_pkg::LM_PM_NAK | dnb_phy_pkg::LM_WAKE_REQ |
      dnb_phy_pkg::LM_WAKE_RSP | dnb_phy_pkg::LM_RETRAIN_REQ | dnb_phy_pkg::LM_LINKERROR;
  localparam bit LM_CODES_FIT = (LM_ALL_CODES >> LM_IDX_W) == '0;

  // LM_PM_REQ and LM_PM_ACK data: [1:0] power state (pm_req_e encoding).
  localparam int LM_PM_STATE_W = 2;
  // LM_PM_NAK data: 1 when the sender ends the entry because traffic waits at its FDI (abort).
  localparam int LM_PM_NAK_ABORT_BIT = 0;
  // LM_RETRAIN_REQ and LM_LINKERROR data: [7:0] reason (error code of the cause).
  localparam int LM_REASON_W = 8;

  // Selected format of PX2: F256 if common, else F68, else Raw; Raw only between equal FDI widths.
  // Returns the one-hot mask of the selection, 0 when nothing is common.
  function automatic logic [FMT_MASK_W-1:0] fmt_select(
      logic [FMT_MASK_W-1:0] local_mask, logic [FMT_MASK_W-1:0] partner_mask, logic same_fdi);
    logic [FMT_MASK_W-1:0] common;
    common = local_mask & partner_mask;
    if (!same_fdi) common = common & ~FMT_MASK_RAW;
    if ((common & FMT_MASK_F256) != '0) return FMT_MASK_F256;
    if ((common & FMT_MASK_F68) != '0) return FMT_MASK_F68;
    if ((common & FMT_MASK_RAW) != '0) return FMT_MASK_RAW;
    return '0;
  endfunction

  function automatic flit_fmt_e fmt_of_mask(logic [FMT_MASK_W-1:0] mask);
    case (mask)
      FMT_MASK_F256: return FMT_F256;
      FMT_MASK_F68: return FMT_F68;
      FMT_MASK_RAW: return FMT_RAW;
      default: return FMT_NONE;
    endcase
  endfunction

  function automatic logic [FMT_MASK_W-1:0] fmt_mask(flit_fmt_e fmt);
    case (fmt)
      FMT_F256: return FMT_MASK_F256;
      FMT_F68:  return FMT_MASK_F68;
      FMT_RAW:  return FMT_MASK_RAW;
      FMT_NONE: return '0;
      default:  return '0;
    endcase
  endfunction

  // Width of the link epoch (dnb_link_if).
  localparam int EPOCH_W = 4;

  // ---------------------------------------------------------------------------------------------
  // LSM phases. The states of lsm_state_e split into the phases of the specification's state
  // table plus three internal phases: PM_ENTER (ACTIVE after the PM handshake, waiting for the
  // PHY to report L1 or L2), RETRAIN_STOP (RETRAIN while the transmitter stops at a flit boundary)
  // and LE_FLUSH (LINKERROR while the receive queue is flushed on the way to RESET.IDLE).
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [4:0] {
    PH_IDLE = 5'd0,
    PH_TRAIN = 5'd1,
    PH_PARAM = 5'd2,
    PH_ACTIVATE = 5'd3,
    PH_RUN = 5'd4,
    PH_PM_DRAIN = 5'd5,
    PH_PM_WAIT = 5'd6,
    PH_PM_REMOTE = 5'd7,
    PH_PM_ENTER = 5'd8,
    PH_RETRAIN_STOP = 5'd9,
    PH_RETRAIN = 5'd10,
    PH_L1_IDLE = 5'd11,
    PH_L1_WAKE = 5'd12,
    PH_L2_IDLE = 5'd13,
    PH_L2_WAKE = 5'd14,
    PH_L2_ACTIVATE = 5'd15,
    PH_LINKERROR = 5'd16,
    PH_LE_FLUSH = 5'd17
  } lsm_phase_e;

  function automatic lsm_state_e phase_state(lsm_phase_e ph);
    case (ph)
      PH_IDLE, PH_TRAIN, PH_PARAM, PH_ACTIVATE: return LSM_RESET;
      PH_RUN, PH_PM_DRAIN, PH_PM_WAIT, PH_PM_REMOTE, PH_PM_ENTER: return LSM_ACTIVE;
      PH_RETRAIN_STOP, PH_RETRAIN: return LSM_RETRAIN;
      PH_L1_IDLE, PH_L1_WAKE: return LSM_L1;
      PH_L2_IDLE, PH_L2_WAKE, PH_L2_ACTIVATE: return LSM_L2;
      PH_LINKERROR, PH_LE_FLUSH: return LSM_LINKERROR;
      default: return LSM_LINKERROR;
    endcase
  endfunction

  localparam int NUM_PHASES = int'(PH_LE_FLUSH) + 1;

  // ---------------------------------------------------------------------------------------------
  // Actions of one cycle. Each unit of the LSM proposes the actions of the phases it owns (all
  // zero in the others); the phase unit ORs the proposals (exactly one owner per phase, one-hot)
  // and applies the LINKERROR row over them. Messages, data and error contexts are chosen by
  // small codes and widened once in the LINKMGMT unit and the error report.
  // ---------------------------------------------------------------------------------------------

  // Data of a message sent (the LINKMGMT unit forms the 64-bit word).
  typedef enum logic [3:0] {
    SD_NONE      = 4'd0,
    SD_OFFER     = 4'd1,  // own LM_PARAM_REQ data
    SD_OFFER_SEL = 4'd2,  // own data with the selection for the partner's request at the head
    SD_OFFER_FMT = 4'd3,  // own data with the format fixed at RESET.ACTIVATE
    SD_PM_OWN    = 4'd4,  // the state this die asks for
    SD_PM_AGREE  = 4'd5,  // the agreed state of crossed requests
    SD_PM_STATE  = 4'd6,  // the agreed state
    SD_PM_HEAD   = 4'd7,  // the state of the LM_PM_ACK at the head
    SD_PM_ABORT  = 4'd8,  // LM_PM_NAK with ABORT set
    SD_RETRAIN   = 4'd9,  // reason of LM_RETRAIN_REQ
    SD_LE_REASON = 4'd10  // reason of LM_LINKERROR
  } snd_data_e;

  // Context of an error report (the error-report unit forms the 32-bit word).
  typedef enum logic [2:0] {
    CTX_STATE_MSG   = 3'd0,  // state | message code in [15:8]
    CTX_FMT_PARTNER = 3'd1,  // the recorded partner formats and the local mask
    CTX_FMT_HEAD    = 3'd2,  // the formats of the LM_PARAM_REQ at the head and the local mask
    CTX_PARTNER_LE  = 3'd3,  // state | LM_LINKERROR and its reason
    CTX_WIDTH       = 3'd4   // the partner's protocol data width
  } ctx_kind_e;

  typedef struct packed {
    logic                   go;                // a transition: nxt is the next phase
    lsm_phase_e             nxt;
    logic                   pop;               // the head of the receive queue is acted on
    logic                   snd;               // a message is sent
    logic [LM_IDX_W-1:0]    snd_msg;           // its LM_* code, low bits
    snd_data_e              snd_sel;           // its data
    logic                   le;                // enter LINKERROR
    logic                   le_report;         // and report le_code
    dnb_reg_pkg::err_code_e le_code;
    ctx_kind_e              le_ctx_kind;
    logic [LM_IDX_W-1:0]    le_ctx_msg;
    logic                   perr;              // an error report beside le_code's
    dnb_reg_pkg::err_code_e perr_code;
    ctx_kind_e              perr_ctx_kind;
    logic [LM_IDX_W-1:0]    perr_ctx_msg;
    logic                   resend;            // a handshake request is sent again
    logic                   pm_entry;          // L1.IDLE or L2.IDLE entered
    logic                   pm_exit;           // ACTIVE.RUN reached from L1 or L2
    logic                   pm_abort;          // a PM entry ended for traffic at the FDI
    logic                   sw_retrain_done;   // LINK_CMD.RETRAIN acted on
    logic                   esc_retrain_done;  // the retrain escalation acted on
    logic                   late_clear;        // the late LM_ACTIVE_RSP has arrived
  } lsm_act_t;

  // The state both dies agree on: L1 when either asked L1, else L2.
  function automatic dnb_reg_pkg::pm_req_e pm_agree(dnb_reg_pkg::pm_req_e a,
                                                    dnb_reg_pkg::pm_req_e b);
    return ((a == dnb_reg_pkg::PM_REQ_L1) || (b == dnb_reg_pkg::PM_REQ_L1)) ?
        dnb_reg_pkg::PM_REQ_L1 : dnb_reg_pkg::PM_REQ_L2;
  endfunction

  // link_up: ACTIVE, L1, L2 and RETRAIN.
  function automatic logic phase_up(lsm_phase_e ph);
    lsm_state_e st;
    st = phase_state(ph);
    return (st == LSM_ACTIVE) || (st == LSM_L1) || (st == LSM_L2) || (st == LSM_RETRAIN);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sideband message acceptance ("Sideband message acceptance" table). ACT: expected, acted on
  // (popped when the phase can act); WAIT: early, stays at the head; STALE: popped, discarded and
  // counted; FLUSH: popped without counting (LINKERROR on its way to RESET.IDLE).
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ACC_ACT   = 2'd0,
    ACC_WAIT  = 2'd1,
    ACC_STALE = 2'd2,
    ACC_FLUSH = 2'd3
  } sb_accept_e;

  // late_rsp: the link came up on an implied LM_ACTIVE_RSP and the real one has not arrived yet.
  function automatic sb_accept_e lm_accept(lsm_phase_e ph, logic [7:0] code, logic late_rsp);
    import dnb_phy_pkg::*;
    sb_accept_e acc;
    acc = ACC_STALE;
    if (code == LM_LINKERROR) acc = ACC_ACT;
    case (ph)
      PH_IDLE, PH_TRAIN: begin
        if (code == LM_PARAM_REQ) acc = ACC_WAIT;
      end
      PH_PARAM: begin
        if (code == LM_PARAM_REQ || code == LM_PARAM_RSP) acc = ACC_ACT;
        if (code == LM_ACTIVE_REQ) acc = ACC_WAIT;
      end
      PH_ACTIVATE: begin
        if (code == LM_PARAM_REQ || code == LM_ACTIVE_REQ || code == LM_ACTIVE_RSP) acc = ACC_ACT;
      end
      PH_RUN, PH_PM_DRAIN: begin
        if (code == LM_PM_REQ || code == LM_RETRAIN_REQ || code == LM_WAKE_REQ) acc = ACC_ACT;
        // The answer to a PM request this die already refused (both refused at once).
        if (code == LM_PM_NAK) acc = ACC_ACT;
        if (code == LM_ACTIVE_RSP && late_rsp) acc = ACC_ACT;
      end
      PH_PM_WAIT: begin
        if (code == LM_PM_ACK || code == LM_PM_NAK || code == LM_PM_REQ) acc = ACC_ACT;
        if (code == LM_RETRAIN_REQ) acc = ACC_ACT;
      end
      PH_PM_REMOTE: begin
        // LM_PM_NAK: the initiator withdrew its request (PM entry abort).
        if (code == LM_RETRAIN_REQ || code == LM_PM_NAK) acc = ACC_ACT;
      end
      PH_PM_ENTER: begin
        // The partner may leave the power state before this die has entered it.
        if (code == LM_WAKE_REQ) acc = ACC_WAIT;
        // The partner's LM_PM_ACK sent again (this die's reached it): popped, nothing else.
        if (code == LM_PM_ACK) acc = ACC_ACT;
      end
      PH_RETRAIN_STOP, PH_RETRAIN: begin
        if (code == LM_RETRAIN_REQ) acc = ACC_ACT;
        if (code == LM_PM_REQ || code == LM_WAKE_REQ) acc = ACC_WAIT;
      end
      PH_L1_IDLE, PH_L2_IDLE: begin
        // LM_PM_ACK: sent again by the partner before its PHY reached the state (popped).
        if (code == LM_WAKE_REQ || code == LM_PM_ACK) acc = ACC_ACT;
      end
      PH_L1_WAKE: begin
        if (code == LM_WAKE_REQ || code == LM_WAKE_RSP) acc = ACC_ACT;
      end
      PH_L2_WAKE: begin
        if (code == LM_WAKE_REQ || code == LM_WAKE_RSP || code == LM_PARAM_REQ) acc = ACC_ACT;
        if (code == LM_ACTIVE_REQ || code == LM_ACTIVE_RSP) acc = ACC_WAIT;
      end
      PH_L2_ACTIVATE: begin
        if (code == LM_WAKE_REQ || code == LM_WAKE_RSP || code == LM_PARAM_REQ) acc = ACC_ACT;
        if (code == LM_ACTIVE_REQ || code == LM_ACTIVE_RSP) acc = ACC_ACT;
      end
      PH_LINKERROR: begin
        if (code == LM_PARAM_REQ) acc = ACC_WAIT;
      end
      PH_LE_FLUSH: acc = ACC_FLUSH;
      default: acc = ACC_STALE;
    endcase
    return acc;
  endfunction

endpackage
