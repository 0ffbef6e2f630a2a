// dnb_phy_pkg: encodings of the logical PHY, the link training state machine (LTSM) and the
// sideband controller: LTSM states, training patterns, compare modes, scrambler polynomial and
// per-lane seeds, valid-lane framing codes, the sideband packet framing and header, every sideband
// message code and the data layouts of the training messages, and the fixed training constants.
// Bit layouts are those of the specification chapters "Logical PHY", "Link training state
// machine" and "Sideband controller"; a change here is a change of the link protocol and is made
// there first. Timer registers (reset and test-length values) are in dnb_reg_pkg.
package dnb_phy_pkg;

  import dnb_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Limits of the logical PHY
  // ---------------------------------------------------------------------------------------------

  localparam int PHY_MAX_MODULES = 4;
  localparam int PHY_MAX_LANES = 64;
  localparam int PHY_MAX_SPARES = 4;
  localparam int PHY_MAX_PHYS_LANES = PHY_MAX_LANES + PHY_MAX_SPARES;  // 68
  localparam int PHY_LANE_IDX_W = 7;  // physical lane index within a module
  localparam int PHY_MODULE_IDX_W = 2;
  localparam int PHY_WORD_W = 16;  // lane word of this release
  localparam int PHY_MAX_GEARBOX = 8;  // word strobes per RDI word at most

  // Physical lanes of one module: data lanes 0..lanes-1, spare lanes lanes..lanes+spares-1.
  function automatic int phys_lanes(cfg_t cfg);
    return cfg.lanes + cfg.spares;
  endfunction

  // Logical PHY legal-value check; 0 when the configuration is legal for the logical PHY.
  function automatic int phy_cfg_error(cfg_t cfg);
    int err;
    err = 0;
    if (cfg.word_w != PHY_WORD_W) err = 1;
    if (cfg.num_modules > PHY_MAX_MODULES) err = 2;
    if (phys_lanes(cfg) > PHY_MAX_PHYS_LANES) err = 3;
    if (cfg.deskew_depth < 4) err = 4;
    if (cfg.sb_word_w != 8) err = 5;
    return err;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // LTSM states. The value is also the substate order used by the sideband acceptance rule and the
  // high five bits of every TRAIN message code.
  // ---------------------------------------------------------------------------------------------

  localparam int LTSM_STATE_W = 5;

  typedef enum logic [LTSM_STATE_W-1:0] {
    LTSM_RESET = 5'd0,
    LTSM_SBINIT = 5'd1,
    LTSM_MBINIT_PARAM = 5'd2,
    LTSM_MBINIT_CAL = 5'd3,
    LTSM_MBINIT_REPAIRCLK = 5'd4,
    LTSM_MBINIT_REPAIRVAL = 5'd5,
    LTSM_MBINIT_REVERSAL = 5'd6,
    LTSM_MBINIT_REPAIRMB = 5'd7,
    LTSM_RETRAIN = 5'd8,
    LTSM_MBTRAIN_SPEEDCHANGE = 5'd9,
    LTSM_MBTRAIN_DATATRAIN = 5'd10,
    LTSM_MBTRAIN_REPAIR = 5'd11,
    LTSM_MBTRAIN_SPEEDDEGRADE = 5'd12,
    LTSM_LINKINIT = 5'd13,
    LTSM_ACTIVE = 5'd14,
    LTSM_L1 = 5'd15,
    LTSM_L2 = 5'd16,
    LTSM_TRAINERROR = 5'd17
  } ltsm_state_e;

  localparam int ATTEMPT_W = 8;  // training attempt number, modulo 256

  // Combined verdict of one module and direction after a lane compare (REPAIRMB, DATATRAIN).
  // The link verdict is the largest verdict of all records of both directions.
  typedef enum logic [1:0] {
    VERDICT_PASS   = 2'd0,  // every lane of the current map passed
    VERDICT_REPAIR = 2'd1,  // repairable with the spares at the current width
    VERDICT_WIDTH  = 2'd2,  // needs the next narrower width (eligible)
    VERDICT_SPEED  = 2'd3   // not usable at this rate
  } verdict_e;

  // ---------------------------------------------------------------------------------------------
  // Logical PHY control (LTSM to logical PHY)
  // ---------------------------------------------------------------------------------------------

  // Transmit pattern select. PAT_DATA is the mission mode: scrambled RDI data or idle on the data
  // lanes and valid-lane framing. The track lane carries TRACK_WORD in every pattern but PAT_QUIET.
  typedef enum logic [2:0] {
    PAT_QUIET  = 3'd0,  // data, valid and track lanes all 0
    PAT_CLOCK  = 3'd1,  // data and valid lanes 0, track lane TRACK_WORD (forwarded-clock check)
    PAT_ALIGN  = 3'd2,  // ALIGN sequence on every data, spare and valid lane
    PAT_LANEID = 3'd3,  // per-physical-lane ID word on data and spare lanes, valid lane 0
    PAT_PRBS   = 3'd4,  // per-physical-lane PRBS on data and spare lanes, valid lane 0
    PAT_DATA   = 3'd5   // mission mode
  } train_pattern_e;

  // Receive compare select.
  typedef enum logic [2:0] {
    CMP_NONE = 3'd0,
    CMP_TRACK = 3'd1,  // track-lane pattern and forwarded-clock lock per module
    CMP_ALIGN = 3'd2,  // bit alignment and deskew of data, spare and valid lanes
    CMP_LANEID = 3'd3,  // lane ID check: identity or mirror per lane
    CMP_PRBS = 3'd4,  // self-synchronizing PRBS check per data and spare lane
    CMP_ALIGN_PRBS = 3'd5  // CMP_ALIGN, then the end of ALIGN, then CMP_PRBS (DATATRAIN)
  } cmp_mode_e;

  // Mainband power state toward the front end.
  typedef enum logic [1:0] {
    MB_OFF = 2'd0,  // drivers, receivers and transmit PLL off (RESET, SBINIT, L2, TRAINERROR)
    MB_STANDBY = 2'd1,  // drivers and receivers off, PLL kept locked (L1)
    MB_ON = 2'd2,
    MB_RSVD = 2'd3
  } mb_power_e;

  // LTSM timers. The first group takes its value from ctrl_t.ltsm (dnb_reg_pkg TMR_*_RESET and
  // TMR_*_TEST give the reset and test-length values); the second group uses the fixed constants.
  typedef enum logic [3:0] {
    LTMR_SBINIT = 4'd0,  // TMR_SBINIT_TIMEOUT
    LTMR_MBINIT = 4'd1,  // TMR_MBINIT_TIMEOUT, per MBINIT substate
    LTMR_MBTRAIN = 4'd2,  // TMR_MBTRAIN_TIMEOUT, per MBTRAIN substate, RETRAIN, stall handshake
    LTMR_LINKINIT = 4'd3,  // TMR_LINKINIT_TIMEOUT
    LTMR_RESEND = 4'd4,  // TMR_RESEND_TIMEOUT (with TMR_RESEND_LIMIT resends)
    LTMR_RELOCK = 4'd5,  // TMR_PLL_RELOCK
    LTMR_COMPARE = 4'd6,  // TMR_COMPARE_LENGTH (logical PHY compare window)
    LTMR_MAP_SETTLE = 4'd7,  // MAP_SETTLE_CYCLES
    LTMR_CAL = 4'd8,  // CAL_WAIT_CYCLES
    LTMR_LOCK_BLANK = 4'd9,  // PLL_LOCK_BLANK_CYCLES
    LTMR_TRAINERROR = 4'd10,  // TRAINERROR_HOLD_CYCLES
    LTMR_SB_SETTLE = 4'd11  // SB_SETTLE_CYCLES
  } ltsm_timer_e;

  // Fixed LTSM times in lclk cycles (the programmable timers are registers, dnb_reg_pkg TMR_*).
  localparam int MAP_SETTLE_CYCLES = 8;  // a new lane map is quiet this long before use
  localparam int CAL_WAIT_CYCLES = 128;  // MBINIT.CAL: front end settles after power-on
  localparam int PLL_LOCK_BLANK_CYCLES = 32;  // afe_pll_lock ignored after a relock request
  localparam int TRAINERROR_HOLD_CYCLES = 256;  // TRAINERROR before RESET

  // ---------------------------------------------------------------------------------------------
  // Training patterns and valid-lane framing (16-bit lane words; bit 0 is the first bit in time)
  // ---------------------------------------------------------------------------------------------

  localparam int ALIGN_PERIOD = 64;  // words per ALIGN period
  localparam int ALIGN_POS_W = 6;
  localparam logic [PHY_WORD_W-1:0] ALIGN_MARK = 16'hFFFF;  // position 0
  localparam logic [PHY_WORD_W-1:0] ALIGN_SPACE = 16'h0000;  // position 1
  localparam logic [PHY_WORD_W-1:0] ALIGN_FILL = 16'h5555;  // positions 2..63
  localparam int ALIGN_LOCK_PERIODS = 2;  // marker at the same offset in 2 periods in a row
  localparam int ALIGN_TX_PERIODS = 4;  // ALIGN periods sent after START_RSP, at least
  localparam int DESKEW_PERIOD_LIMIT = 32;  // deskew limit is min(deskew_depth, 32) - 4 words
  localparam int PRBS_SETTLE_WORDS = 2;  // words skipped by the PRBS checker after a restart

  localparam logic [PHY_WORD_W-1:0] TRACK_WORD = 16'hAAAA;
  localparam logic [PHY_WORD_W-1:0] TRACK_WORD_ALT = 16'h5555;  // same pattern, odd bit offset

  localparam logic [PHY_WORD_W-1:0] VALID_IDLE = 16'h0000;  // strobe carries no data
  localparam logic [PHY_WORD_W-1:0] VALID_FIRST = 16'h00FF;  // first strobe of a block
  localparam logic [PHY_WORD_W-1:0] VALID_DATA = 16'hFFFF;  // other strobes of a block
  localparam int VALID_START_MIN_ONES = 4;  // per active module, decision threshold at a boundary

  // Lane ID word of physical transmit lane a: low byte a, high byte its complement.
  function automatic logic [PHY_WORD_W-1:0] laneid_word(logic [PHY_LANE_IDX_W-1:0] a);
    logic [7:0] id;
    id = {1'b0, a};
    return {~id, id};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scrambler and PRBS: one 23-bit LFSR per lane, x^23 + x^18 + 1, sequence u[n] = u[n-18] ^
  // u[n-23]. State S[k] = u[n-1-k] (S[0] the newest bit). One lane word uses 16 sequence bits.
  // ---------------------------------------------------------------------------------------------

  localparam int SCR_W = 23;
  localparam int SCR_TAP_HI = 23;
  localparam int SCR_TAP_LO = 18;
  localparam logic [SCR_W-1:0] SCR_SEED_MULT = 23'h2C_B5A7;  // odd: seeds are distinct
  localparam logic [SCR_W-1:0] SCR_SEED_ADD = 23'h1F_E341;
  localparam logic [SCR_W-1:0] SCR_SEED_ZERO = 23'h7F_FFFF;  // used where the formula gives 0

  // Seed of LFSR index k: the LFSR of data lane i of module m (scrambler, descrambler and the
  // PRBS pattern of that physical lane) uses k = 64*m + i; the PRBS LFSR of spare lane a of
  // module m uses k = 256 + 72*m + a.
  function automatic logic [SCR_W-1:0] scr_seed(int unsigned k);
    logic [SCR_W-1:0] s;
    // Modulo 2^23: the low 23 bits of the 32-bit result.
    s = SCR_W'(k * 32'(SCR_SEED_MULT) + 32'(SCR_SEED_ADD));
    return (s == '0) ? SCR_SEED_ZERO : s;
  endfunction

  function automatic int unsigned scr_index(int unsigned m, int unsigned i);
    return 64 * m + i;
  endfunction

  function automatic int unsigned prbs_index(int unsigned m, int unsigned a);
    return 256 + 72 * m + a;
  endfunction

  // LFSR index of lane a of module m in a lane LFSR bank, n data lanes per module.
  function automatic int unsigned lane_lfsr_index(int unsigned m, int unsigned a, int unsigned n);
    return (a < n) ? scr_index(m, a) : prbs_index(m, a);
  endfunction

  // The 16 sequence bits of the next word: bit j = S[17-j] ^ S[22-j].
  function automatic logic [PHY_WORD_W-1:0] scr_word(logic [SCR_W-1:0] s);
    logic [PHY_WORD_W-1:0] u;
    for (int j = 0; j < PHY_WORD_W; j++) begin
      u[j] = s[SCR_TAP_LO-1-j] ^ s[SCR_TAP_HI-1-j];
    end
    return u;
  endfunction

  // State after a word whose 16 sequence bits were b (generator: b = scr_word(s); PRBS checker and
  // nothing else: b = the received word): S'[k] = b[15-k] for k < 16, S'[k] = S[k-16] above.
  function automatic logic [SCR_W-1:0] scr_next(logic [SCR_W-1:0] s, logic [PHY_WORD_W-1:0] b);
    logic [SCR_W-1:0] n;
    for (int k = 0; k < PHY_WORD_W; k++) begin
      n[k] = b[PHY_WORD_W-1-k];
    end
    for (int k = PHY_WORD_W; k < SCR_W; k++) begin
      n[k] = s[k-PHY_WORD_W];
    end
    return n;
  endfunction

  // Error bits of a received PRBS word w against the history h of the 23 previous received bits.
  function automatic logic [PHY_WORD_W-1:0] prbs_check(logic [SCR_W-1:0] h,
                                                       logic [PHY_WORD_W-1:0] w);
    return w ^ scr_word(h);
  endfunction

  // Bit j of the word of an LFSR state (also of the PRBS prediction from a received history) is
  // the XOR of the state bits in lfsr_word_mask(j).
  function automatic logic [SCR_W-1:0] lfsr_word_mask(int j);
    logic [SCR_W-1:0] mask;
    logic [SCR_W-1:0] unit;
    logic [PHY_WORD_W-1:0] word;
    mask = '0;
    if (j >= 0 && j < PHY_WORD_W) begin
      for (int b = 0; b < SCR_W; b++) begin
        unit = SCR_W'(1'b1) << b;
        word = scr_word(unit);
        mask[b] = word[j];
      end
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Width configurations and the lane map, shared by the transmit and receive units
  // ---------------------------------------------------------------------------------------------

  localparam int NUM_WIDTHS = 3;  // WIDTH_FULL, WIDTH_HALF, WIDTH_QUARTER
  localparam int MAX_LOG2G = 3;  // at most 8 strobes per RDI word
  localparam int BLK_CNT_W = 6;  // strobe position in a block: Sb = G * blk_words <= 64
  localparam int THERMO_W = PHY_MAX_SPARES + 1;  // saturating failed-lane count 0..spares+1

  // Striping combinations: index k = width * (log2(NM) + 1) + log2(M), NM = num_modules.
  function automatic int num_combos(int num_modules);
    return NUM_WIDTHS * ($clog2(num_modules) + 1);
  endfunction

  function automatic int combo_width(int num_modules, int k);
    return k / ($clog2(num_modules) + 1);
  endfunction

  function automatic int combo_log2m(int num_modules, int k);
    return k % ($clog2(num_modules) + 1);
  endfunction

  // log2 of the gearbox ratio G = (NM / M) * (N / L) of a combination.
  function automatic int combo_log2g(int num_modules, int k);
    return ($clog2(num_modules) - combo_log2m(num_modules, k)) + combo_width(num_modules, k);
  endfunction

  // A combination is built only when its gearbox ratio is at most 8 (training refuses others).
  function automatic bit combo_valid(int num_modules, int k);
    return combo_log2g(num_modules, k) <= MAX_LOG2G;
  endfunction

  // Saturating addition of two counts in thermometer code (bit c set: count >= c + 1), limit
  // `width` bits: the result is at least n when a >= t and b >= n - t for some t.
  function automatic logic [THERMO_W-1:0] thermo_add(logic [THERMO_W-1:0] a, logic [THERMO_W-1:0] b,
                                                     int width);
    logic [  THERMO_W:0] ax;
    logic [  THERMO_W:0] bx;
    logic [THERMO_W-1:0] sum;
    ax  = {a, 1'b1};
    bx  = {b, 1'b1};
    sum = '0;
    for (int n = 1; n <= width; n++) begin
      for (int t = 0; t <= n; t++) begin
        sum[n-1] = sum[n-1] | (ax[t] & bx[n-t]);
      end
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sideband framing (byte stream per module, byte 0 in bits [7:0] of a deserializer word, bit 0
  // of a byte first in time)
  // ---------------------------------------------------------------------------------------------

  localparam logic [7:0] SB_IDLE = 8'h00;
  localparam logic [7:0] SB_SOP0 = 8'h5A;  // first byte of the start-of-packet pair
  localparam logic [7:0] SB_SOP1 = 8'hC3;
  localparam logic [7:0] SB_ALIGN0 = 8'hFF;  // SB_ALIGN pattern: SB_ALIGN0, SB_ALIGN1, repeated
  localparam logic [7:0] SB_ALIGN1 = 8'h00;
  localparam int SB_LOCK_BYTES = 16;  // alternating bytes at one offset for receive lock
  localparam int SB_ALIGN_TAIL_BYTES = 32;  // SB_ALIGN bytes sent after the local receive lock
  localparam int SB_RESYNC_BYTES = 16;  // complementary byte pairs that mean "partner in SBINIT"
  // Reset notice: SB_NOTICE0, SB_NOTICE1, repeated, SB_NOTICE_BYTES bytes after sb_rst_n. Each
  // byte is the complement of the previous one at every bit offset (a partner restart to the
  // receiver), and no bit offset shows SB_ALIGN0 or SB_ALIGN1 (a hunting receiver never locks).
  localparam logic [7:0] SB_NOTICE0 = 8'hAA;
  localparam logic [7:0] SB_NOTICE1 = 8'h55;
  localparam int SB_NOTICE_BYTES = 32;
  localparam int SB_IPG_BYTES = 2;  // idle bytes at least between two packets
  localparam int SB_HDR_BYTES = 8;
  localparam int SB_DATA_BYTES = 8;
  localparam int SB_CRC_BYTES = 2;
  localparam logic [15:0] SB_CRC_POLY = 16'h1021;  // MSB-first per byte, no final XOR
  localparam logic [15:0] SB_CRC_INIT = 16'hFFFF;
  localparam int SB_RXQ_DEPTH = 8;  // receive queue (async FIFO) per class
  localparam int SB_TXQ_DEPTH = 4;  // transmit queue (async FIFO) per class
  localparam int SB_SETTLE_CYCLES = 256;  // SBINIT: wait for further modules after the first

  // Sideband header, 64 bits; hdr[7:0] is the first byte on the wire.
  typedef struct packed {
    logic [39:0] info;  // [63:24] message fields, by code
    logic [1:0] rsvd22;  // [23:22] sent 0
    logic [PHY_MODULE_IDX_W-1:0] sb_module;  // [21:20] module whose sideband carries it
    logic [ATTEMPT_W-1:0] attempt;  // [19:12] training attempt (TRAIN, LINKMGMT); 0 otherwise
    logic [7:0] code;  // [11:4] message code within the class
    logic rsvd3;  // [3] sent 0
    logic has_data;  // [2] 64 data bits follow the header
    sb_class_e msg_class;  // [1:0]
  } sb_hdr_t;

  // Header bit positions of the message fields (hdr bits, not info bits).
  localparam int SBH_MASK_LSB = 24;  // 4-bit module mask fields
  localparam int SBH_MASK2_LSB = 28;  // second 4-bit module mask field
  localparam int SBH_MOD_LSB = 24;  // 2-bit module index of a record
  localparam int SBH_RATE_LSB = 24;  // 2-bit rate_e
  localparam int SBH_WIDTH_LSB = 26;  // 2-bit width_e
  localparam int SBH_PM_LSB = 24;  // PM_REQ: 0 L1, 1 L2
  localparam int SBH_REASON_LSB = 24;  // 8-bit reason or error code
  localparam int SBH_TAG_LSB = 24;  // REGREQ, REGCPL: 8-bit tag
  localparam int SBH_STRB_LSB = 32;  // REGREQ: 4 byte strobes
  localparam int SBH_STATUS_LSB = 32;  // REGCPL: 1 error
  localparam int SBH_ADDR_LSB = 40;  // REGREQ, REGCPL: 16-bit byte address

  // TRAIN message kinds: code = {state, kind}.
  localparam logic [2:0] TK_REQ = 3'd0;
  localparam logic [2:0] TK_RSP = 3'd1;
  localparam logic [2:0] TK_RESULT_REQ = 3'd2;
  localparam logic [2:0] TK_RESULT_RSP = 3'd3;
  localparam logic [2:0] TK_NOTIFY = 3'd7;

  function automatic logic [7:0] train_code(ltsm_state_e st, logic [2:0] kind);
    return {st, kind};
  endfunction

  function automatic ltsm_state_e train_code_state(logic [7:0] code);
    return ltsm_state_e'(LTSM_STATE_W'(code >> 3));
  endfunction

  // TRAIN class (SB_CLS_TRAIN)
  localparam logic [7:0] SB_SBINIT_DONE_REQ = 8'h08;
  localparam logic [7:0] SB_SBINIT_DONE_RSP = 8'h09;
  localparam logic [7:0] SB_PARAM_REQ = 8'h10;  // data: phy_param_t
  localparam logic [7:0] SB_PARAM_RSP = 8'h11;
  localparam logic [7:0] SB_CAL_DONE_REQ = 8'h18;
  localparam logic [7:0] SB_CAL_DONE_RSP = 8'h19;
  localparam logic [7:0] SB_REPAIRCLK_START_REQ = 8'h20;
  localparam logic [7:0] SB_REPAIRCLK_START_RSP = 8'h21;
  localparam logic [7:0] SB_REPAIRCLK_RESULT_REQ = 8'h22;
  localparam logic [7:0] SB_REPAIRCLK_RESULT_RSP = 8'h23;
  localparam logic [7:0] SB_REPAIRVAL_START_REQ = 8'h28;
  localparam logic [7:0] SB_REPAIRVAL_START_RSP = 8'h29;
  localparam logic [7:0] SB_REPAIRVAL_RESULT_REQ = 8'h2A;
  localparam logic [7:0] SB_REPAIRVAL_RESULT_RSP = 8'h2B;
  localparam logic [7:0] SB_REVERSAL_START_REQ = 8'h30;
  localparam logic [7:0] SB_REVERSAL_START_RSP = 8'h31;
  localparam logic [7:0] SB_REVERSAL_RESULT_REQ = 8'h32;
  localparam logic [7:0] SB_REVERSAL_RESULT_RSP = 8'h33;
  localparam logic [7:0] SB_REPAIRMB_START_REQ = 8'h38;
  localparam logic [7:0] SB_REPAIRMB_START_RSP = 8'h39;
  localparam logic [7:0] SB_REPAIRMB_RESULT_REQ = 8'h3A;  // data: repair_rec_t
  localparam logic [7:0] SB_REPAIRMB_RESULT_RSP = 8'h3B;
  localparam logic [7:0] SB_RETRAIN_REQ = 8'h40;
  localparam logic [7:0] SB_RETRAIN_RSP = 8'h41;
  localparam logic [7:0] SB_SPEEDCHANGE_DONE_REQ = 8'h48;
  localparam logic [7:0] SB_SPEEDCHANGE_DONE_RSP = 8'h49;
  localparam logic [7:0] SB_DATATRAIN_START_REQ = 8'h50;
  localparam logic [7:0] SB_DATATRAIN_START_RSP = 8'h51;
  localparam logic [7:0] SB_DATATRAIN_RESULT_REQ = 8'h52;  // data: repair_rec_t
  localparam logic [7:0] SB_DATATRAIN_RESULT_RSP = 8'h53;
  localparam logic [7:0] SB_REPAIR_DONE_REQ = 8'h58;
  localparam logic [7:0] SB_REPAIR_DONE_RSP = 8'h59;
  localparam logic [7:0] SB_SPEEDDEGRADE_DONE_REQ = 8'h60;
  localparam logic [7:0] SB_SPEEDDEGRADE_DONE_RSP = 8'h61;
  localparam logic [7:0] SB_LINKINIT_REQ = 8'h68;
  localparam logic [7:0] SB_LINKINIT_RSP = 8'h69;
  localparam logic [7:0] SB_PM_REQ = 8'h70;
  localparam logic [7:0] SB_PM_RSP = 8'h71;
  localparam logic [7:0] SB_TRAINERROR_NOTIFY = 8'h8F;

  // LINKMGMT class (SB_CLS_LINKMGMT); data layouts in chapter "Die-to-die adapter"
  localparam logic [7:0] LM_PARAM_REQ = 8'h01;
  localparam logic [7:0] LM_PARAM_RSP = 8'h02;
  localparam logic [7:0] LM_ACTIVE_REQ = 8'h03;
  localparam logic [7:0] LM_ACTIVE_RSP = 8'h04;
  localparam logic [7:0] LM_PM_REQ = 8'h05;
  localparam logic [7:0] LM_PM_ACK = 8'h06;
  localparam logic [7:0] LM_PM_NAK = 8'h07;
  localparam logic [7:0] LM_WAKE_REQ = 8'h08;
  localparam logic [7:0] LM_WAKE_RSP = 8'h09;
  localparam logic [7:0] LM_RETRAIN_REQ = 8'h0A;
  localparam logic [7:0] LM_LINKERROR = 8'h0B;

  // REGREQ and REGCPL classes
  localparam logic [7:0] REG_RD_REQ = 8'h01;  // REGREQ, no data
  localparam logic [7:0] REG_WR_REQ = 8'h02;  // REGREQ, data[31:0] write data
  localparam logic [7:0] REG_RD_CPL = 8'h01;  // REGCPL, data[31:0] read data (0 on error)
  localparam logic [7:0] REG_WR_CPL = 8'h02;  // REGCPL, no data

  // Whether a message of this class and code carries 64 data bits (any other combination of
  // has_data and code is malformed: discarded and counted as unknown).
  function automatic logic sb_code_has_data(sb_class_e cls, logic [7:0] code);
    logic d;
    d = 1'b0;
    case (cls)
      SB_CLS_TRAIN:
      d = (code == SB_PARAM_REQ) || (code == SB_REPAIRMB_RESULT_REQ) ||
          (code == SB_DATATRAIN_RESULT_REQ);
      SB_CLS_LINKMGMT:
      d = (code == LM_PARAM_REQ) || (code == LM_PARAM_RSP) || (code == LM_PM_REQ) ||
          (code == LM_PM_ACK) || (code == LM_PM_NAK) || (code == LM_RETRAIN_REQ) ||
          (code == LM_LINKERROR);
      SB_CLS_REGREQ: d = (code == REG_WR_REQ);
      SB_CLS_REGCPL: d = (code == REG_RD_CPL);
      default: d = 1'b0;
    endcase
    return d;
  endfunction

  // Whether a code is defined for its class (a received unknown code is discarded and counted).
  function automatic logic sb_code_known(sb_class_e cls, logic [7:0] code);
    logic k;
    logic [2:0] kind;
    kind = code[2:0];
    k = 1'b0;
    case (cls)
      SB_CLS_TRAIN: begin
        case (train_code_state(
            code
        ))
          LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_RETRAIN: k = (kind <= TK_RSP);
          LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE: begin
            k = (kind <= TK_RSP);
          end
          LTSM_LINKINIT, LTSM_ACTIVE: k = (kind <= TK_RSP);
          LTSM_MBINIT_REPAIRCLK, LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL: begin
            k = (kind <= TK_RESULT_RSP);
          end
          LTSM_MBINIT_REPAIRMB, LTSM_MBTRAIN_DATATRAIN: k = (kind <= TK_RESULT_RSP);
          LTSM_TRAINERROR: k = (kind == TK_NOTIFY);
          LTSM_RESET, LTSM_L1, LTSM_L2: k = 1'b0;  // these states own no message
          default: k = 1'b0;
        endcase
      end
      SB_CLS_LINKMGMT: k = (code >= LM_PARAM_REQ) && (code <= LM_LINKERROR);
      SB_CLS_REGREQ: k = (code == REG_RD_REQ) || (code == REG_WR_REQ);
      SB_CLS_REGCPL: k = (code == REG_RD_CPL) || (code == REG_WR_CPL);
      default: k = 1'b0;
    endcase
    return k;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Data layouts of TRAIN messages
  // ---------------------------------------------------------------------------------------------

  localparam logic [7:0] PHY_PARAM_VERSION = 8'h01;

  // SB_PARAM_REQ data: the sender's offer and capabilities.
  typedef struct packed {
    logic [7:0] rsvd56;  // [63:56] 0
    logic [7:0] version;  // [55:48] PHY_PARAM_VERSION
    logic [2:0] rsvd45;  // [47:45] 0
    logic [FMT_MASK_W-1:0] formats;  // [44:42] formats offered (informational)
    logic [6:0] phys_lanes_cfg;  // [41:35] cfg.lanes (data lanes built)
    logic [4:0] word_w;  // [34:30] cfg.word_w
    logic [2:0] rdi_code;  // [29:27] log2(rdi_bytes / 32)
    logic [10:0] axi_data_w;  // [26:16] cfg.axi_data_w
    pkg_style_e pkg_style;  // [15]
    logic [2:0] spares;  // [14:12] cfg.spares
    logic [6:0] lanes;  // [11:5] lanes offered per module: cfg.lanes >> max_width
    logic [2:0] modules;  // [4:2] modules offered: 1, 2 or 4
    rate_e max_rate;  // [1:0] highest rate offered
  } phy_param_t;

  localparam int REC_LANES = 8;  // lane indices a repair record can list

  // SB_REPAIRMB_RESULT_REQ and SB_DATATRAIN_RESULT_REQ data: one module of the sender's receive
  // direction; the module index is in header bits [25:24].
  typedef struct packed {
    logic [REC_LANES-1:0][PHY_LANE_IDX_W-1:0] lane;  // [63:8] failed receive lanes, ascending
    logic [3:0] count;  // [7:4] entries used, 0..8
    logic valid_fail;  // [3] valid lane failed (alignment)
    logic half_upper;  // [2] preferred half for a narrower width: 0 lower, 1 upper
    verdict_e verdict;  // [1:0]
  } repair_rec_t;

endpackage
