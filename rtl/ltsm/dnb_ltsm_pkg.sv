// dnb_ltsm_pkg: internal definitions of the link training state machine (LTSM): the phases of
// ACTIVE and MBTRAIN.SPEEDCHANGE, the ordered causes of leaving ACTIVE, the RETRAIN_REQ reasons,
// the positions of the message fields inside the header info bits [63:24], the local exit of a
// state and the state groups of the units of dnb_ltsm_fsm, and the per-state pattern, compare
// mode and classification functions of chapter "Link training state machine".
// Message codes, layouts and the state encoding itself are in dnb_phy_pkg.
package dnb_ltsm_pkg;

  import dnb_phy_pkg::*;

  localparam int LANE_W = PHY_LANE_IDX_W;  // a physical lane index within a module
  localparam int LCNT_W = 7;  // a count of lanes, 0..68
  localparam int MOD_W = PHY_MODULE_IDX_W;  // a module index
  localparam int INFO_W = 40;  // header bits [63:24]: the message fields
  localparam int INFO_LSB = 24;

  // Field positions inside the info bits (header bit - INFO_LSB).
  localparam int INFO_MASK_LSB = SBH_MASK_LSB - INFO_LSB;  // 4-bit module mask, [27:24]
  localparam int INFO_MASK2_LSB = SBH_MASK2_LSB - INFO_LSB;  // second mask, [31:28]
  localparam int INFO_MOD_LSB = SBH_MOD_LSB - INFO_LSB;  // module of a record, [25:24]
  localparam int INFO_RATE_LSB = SBH_RATE_LSB - INFO_LSB;  // rate_e, [25:24]
  localparam int INFO_WIDTH_LSB = SBH_WIDTH_LSB - INFO_LSB;  // width_e, [27:26]
  localparam int INFO_PM_LSB = SBH_PM_LSB - INFO_LSB;  // PM_REQ: 0 L1, 1 L2, [24]
  localparam int INFO_REASON_LSB = SBH_REASON_LSB - INFO_LSB;  // 8-bit reason or code, [31:24]

  // RETRAIN_REQ reasons (header bits [31:24]).
  localparam logic [7:0] RETRAIN_REASON_ADAPTER = 8'd0;
  localparam logic [7:0] RETRAIN_REASON_L1_EXIT = 8'd1;
  localparam logic [7:0] RETRAIN_REASON_PARTNER = 8'd2;

  // Phases of ACTIVE: running, stall handshake with the adapter, power-management handshake.
  typedef enum logic [1:0] {
    ACT_RUN   = 2'd0,
    ACT_STALL = 2'd1,
    ACT_PM    = 2'd2
  } act_phase_e;

  // Causes of leaving ACTIVE, in increasing priority (a later cause replaces an earlier one).
  typedef enum logic [1:0] {
    CAUSE_NONE      = 2'd0,
    CAUSE_PM        = 2'd1,
    CAUSE_RETRAIN   = 2'd2,
    CAUSE_LINKERROR = 2'd3
  } leave_cause_e;

  // Phases of MBTRAIN.SPEEDCHANGE: pattern to QUIET, PLL relock floor, receive clock lock, DONE.
  typedef enum logic [1:0] {
    SPC_QUIET    = 2'd0,
    SPC_RELOCK   = 2'd1,
    SPC_CLK_LOCK = 2'd2,
    SPC_DONE     = 2'd3
  } spc_phase_e;

  // Local exit of the current state, formed by the unit of dnb_ltsm_fsm that owns the state:
  // go_state when go; fail: TRAINERROR with an error report of fail_code (context module and
  // lane); quiet: TRAINERROR without a report. All 0 outside the unit's states.
  typedef struct packed {
    logic                   go;
    ltsm_state_e            go_state;
    logic                   fail;
    dnb_reg_pkg::err_code_e fail_code;
    logic [MOD_W-1:0]       fail_module;
    logic [7:0]             fail_lane;
    logic                   quiet;
  } exit_t;

  // State groups of the units of dnb_ltsm_fsm: sideband and mainband init (RESET to REPAIRMB),
  // mainband training (SPEEDCHANGE to SPEEDDEGRADE), link (RETRAIN, LINKINIT to L2); TRAINERROR
  // and the unused encodings belong to the train error unit.
  function automatic logic is_init_state(ltsm_state_e s);
    return s <= LTSM_MBINIT_REPAIRMB;
  endfunction

  function automatic logic is_train_state(ltsm_state_e s);
    return (s >= LTSM_MBTRAIN_SPEEDCHANGE) && (s <= LTSM_MBTRAIN_SPEEDDEGRADE);
  endfunction

  function automatic logic is_link_state(ltsm_state_e s);
    return (s == LTSM_RETRAIN) || ((s >= LTSM_LINKINIT) && (s <= LTSM_L2));
  endfunction

  // Pattern substates: REPAIRCLK, REPAIRVAL, REVERSAL, REPAIRMB, DATATRAIN.
  function automatic logic is_pattern_state(ltsm_state_e s);
    return (s == LTSM_MBINIT_REPAIRCLK) || (s == LTSM_MBINIT_REPAIRVAL) ||
        (s == LTSM_MBINIT_REVERSAL) || (s == LTSM_MBINIT_REPAIRMB) || (s == LTSM_MBTRAIN_DATATRAIN);
  endfunction

  // Substates whose results are per-module repair records (one RESULT_REQ per active module).
  function automatic logic is_record_state(ltsm_state_e s);
    return (s == LTSM_MBINIT_REPAIRMB) || (s == LTSM_MBTRAIN_DATATRAIN);
  endfunction

  // Every encoding of ltsm_state_e is a legal state.
  function automatic logic is_legal_state(ltsm_state_e s);
    return s <= LTSM_TRAINERROR;
  endfunction

  // Mainband on (MB_ON) in these states for the active modules.
  function automatic logic state_mb_on(ltsm_state_e s);
    return (s >= LTSM_MBINIT_CAL) && (s <= LTSM_ACTIVE);
  endfunction

  // The programmable state timer runs in these states (ACTIVE: during the stall handshake).
  function automatic logic state_has_timer(ltsm_state_e s);
    return (s >= LTSM_SBINIT) && (s <= LTSM_LINKINIT);
  endfunction

  // Scrambler LFSRs held at their seeds everywhere but in DATATRAIN, LINKINIT, ACTIVE, RETRAIN.
  function automatic logic state_scr_init(ltsm_state_e s);
    return !((s == LTSM_MBTRAIN_DATATRAIN) || (s == LTSM_LINKINIT) || (s == LTSM_ACTIVE) ||
             (s == LTSM_RETRAIN));
  endfunction

  // Transmit pattern of a state (DATATRAIN: ALIGN until the switch to PRBS).
  function automatic train_pattern_e state_pattern(ltsm_state_e s, logic prbs);
    case (s)
      LTSM_MBINIT_REPAIRCLK: return PAT_CLOCK;
      LTSM_MBINIT_REPAIRVAL: return PAT_ALIGN;
      LTSM_MBINIT_REVERSAL: return PAT_LANEID;
      LTSM_MBINIT_REPAIRMB: return PAT_PRBS;
      LTSM_MBTRAIN_DATATRAIN: return prbs ? PAT_PRBS : PAT_ALIGN;
      LTSM_RETRAIN, LTSM_LINKINIT, LTSM_ACTIVE: return PAT_DATA;
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_MBTRAIN_SPEEDCHANGE,
          LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      return PAT_QUIET;
      default: return PAT_QUIET;
    endcase
  endfunction

  // Receive compare mode of a pattern substate.
  function automatic cmp_mode_e state_cmp_mode(ltsm_state_e s);
    case (s)
      LTSM_MBINIT_REPAIRCLK: return CMP_TRACK;
      LTSM_MBINIT_REPAIRVAL: return CMP_ALIGN;
      LTSM_MBINIT_REVERSAL: return CMP_LANEID;
      LTSM_MBINIT_REPAIRMB: return CMP_PRBS;
      LTSM_MBTRAIN_DATATRAIN: return CMP_ALIGN_PRBS;
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_RETRAIN,
          LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_LINKINIT,
          LTSM_ACTIVE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      return CMP_NONE;
      default: return CMP_NONE;
    endcase
  endfunction

  // Lane counts of this release are powers of two, 1..64.
  function automatic logic lanes_is_pow2(logic [LCNT_W-1:0] v);
    return (v != '0) && ((v & (v - 1'b1)) == '0);
  endfunction

  function automatic logic [2:0] lanes_log2(logic [LCNT_W-1:0] v);
    logic [2:0] r;
    r = '0;
    for (int i = 0; i < LCNT_W; i++) begin
      if (v[i]) r = 3'(unsigned'(i));
    end
    return r;
  endfunction

  // newer(a, b) of the attempt rule: b when (b - a) mod 256 is 1..127, the larger of the two
  // (unsigned) when it is 128, else a. The tie-break makes newer symmetric, so both dies compute
  // the same number from the same pair whichever is local.
  function automatic logic [ATTEMPT_W-1:0] attempt_newer(logic [ATTEMPT_W-1:0] a,
                                                         logic [ATTEMPT_W-1:0] b);
    logic [ATTEMPT_W-1:0] d;
    logic                 half;
    d = b - a;
    half = (d == {1'b1, {(ATTEMPT_W - 1) {1'b0}}});
    if (half) return (b > a) ? b : a;
    return ((d != '0) && !d[ATTEMPT_W-1]) ? b : a;
  endfunction

  // Index of the lowest set bit of a module mask (0 when none).
  function automatic logic [MOD_W-1:0] lowest_module(logic [3:0] mask);
    logic [MOD_W-1:0] r;
    r = '0;
    for (int i = 3; i >= 0; i--) begin
      if (mask[i]) r = MOD_W'(unsigned'(i));
    end
    return r;
  endfunction

endpackage
