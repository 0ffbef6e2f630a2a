// dnb_tb_afe_if: knobs and observations of the front-end and channel model of one direction
// (dnb_afe_channel: the transmitting die's PLL, its mainband lanes and its sideband to the
// receiving die). Test classes reach it through a virtual interface; the model reads the knobs
// every cycle, so a change takes effect at the next word. Every knob has a default here; the test
// environment overrides them from plusargs at time zero (dnb_tb_cfg).
//
// Lane numbering: all per-lane knobs use the receive physical numbering of the receiving die,
// after the wiring (reversal, crossing). Index m*P + a is data or spare lane a of module m
// (P = lanes + spares of the receiving die), NM*P + m the valid lane and NM*P + NM + m the track
// lane of module m (data_lane(), valid_lane(), track_lane()). The model writes num_modules and
// phys_lanes at time zero. The per-module arrays hold the largest legal configuration (4 modules);
// the per-lane arrays hold the lanes of the larger die of the pair the testbench is compiled for
// (the defines of dnb_tb_pkg: the RF-control pair, else a pair with a Baseband-DFE die), since
// the simulator compares every array the test classes write through the virtual interface after
// every evaluation step; the channel model stops at elaboration when its receiving die has more.
// The interface has no parameters, so one virtual interface type serves every configuration.
// clk is the transmitting die's link clock; wait_cycles() counts it.
interface dnb_tb_afe_if (
    input logic clk
);

  localparam int MAX_MODULES = 4;
`ifdef DNB_TB_RFCTL
  localparam dnb_pkg::cfg_t LANE_CFG = dnb_pkg::CFG_RF_CONTROL;
`else
  localparam dnb_pkg::cfg_t LANE_CFG = dnb_pkg::CFG_BASEBAND_DFE;
`endif
  localparam int MAX_PHYS = LANE_CFG.lanes + LANE_CFG.spares;
  // data, spare, valid and track lanes of the larger die
  localparam int MAX_LANES = LANE_CFG.num_modules * MAX_PHYS + 2 * LANE_CFG.num_modules;
  localparam int MAX_WORD_ERRORS = 16;  // directed mainband word errors pending at once
  localparam int MAX_SB_ERRORS = 8;  // directed sideband word errors pending at once
  localparam int MAX_CROSSED = 4;  // crossed lane pairs
  localparam int MAX_SKEW_WORDS = 60;  // largest whole-word part of a lane's skew
  localparam int STUCK_NONE = 0;
  localparam int STUCK_LOW = 1;
  localparam int STUCK_HIGH = 2;

  // ---------------------------------------------------------------------------------------------
  // Dimensions of the receiving die, written by the model at time zero
  // ---------------------------------------------------------------------------------------------
  int num_modules = 0;
  int phys_lanes = 0;

  // ---------------------------------------------------------------------------------------------
  // Mainband knobs
  // ---------------------------------------------------------------------------------------------
  // Channel latency in link-clock cycles from the transmit strobe that takes a word to the cycle
  // in which the receiving die samples it (1..48). The specification's budget uses 6.
  int latency_cycles = 6;
  // Extra delay of module m in link-clock cycles (0..8): its receive strobes and words arrive this
  // much later than those of module 0 (modules strobe in different cycles of the period).
  int module_delay_cycles[MAX_MODULES] = '{default: 0};
  // Skew of each receive lane in unit intervals (bits): the lane's bit stream is delayed by this
  // many bits, so a value that is not a multiple of 16 moves the word boundary. At most
  // 16 * MAX_SKEW_WORDS + 15.
  int skew_ui[MAX_LANES] = '{default: 0};
  // Reversed wiring of module m: transmit data or spare lane a reaches receive lane P - 1 - a.
  // Valid and track lanes are never reversed. Only between modules of equal lanes and spares.
  bit reversed[MAX_MODULES] = '{default: 1'b0};
  // Crossed lanes: receive lanes cross_a[k] and cross_b[k] (global data-lane indices) swap their
  // sources when cross_en[k] is 1. Applied after the reversal.
  bit cross_en[MAX_CROSSED] = '{default: 1'b0};
  int cross_a[MAX_CROSSED] = '{default: 0};
  int cross_b[MAX_CROSSED] = '{default: 0};
  // Stuck receive lanes: STUCK_NONE, STUCK_LOW (all words 0) or STUCK_HIGH (all words 16'hFFFF).
  int stuck[MAX_LANES] = '{default: STUCK_NONE};
  // Random bit errors: probability per word, in parts per million, that one random bit of the
  // lane's word is flipped.
  int err_ppm[MAX_LANES] = '{default: 0};
  // err_keep_marker[x] = 1: the random errors (err_ppm and the rate, speed and equalization
  // errors below) skip the words of receive lane x that leave the transmitter as ALIGN_MARK or
  // ALIGN_SPACE, so that the lane still bit-locks and deskews and only the compares that count
  // error words judge it.
  bit err_keep_marker[MAX_LANES] = '{default: 1'b0};
  // err_after_align[x] = n >= 0: bit 0 of the n-th word of receive lane x after the end of every
  // ALIGN pattern (n = 0: the first word after position 63 of the last period) is flipped (bit 1
  // if a random error of that word hit bit 0), so that the PRBS compare that follows the ALIGN
  // part of MBTRAIN.DATATRAIN sees at least one bit error whatever the random errors do. Counted
  // in bit_errors and lane_bit_errors.
  int err_after_align[MAX_LANES] = '{default: -1};
  // Directed errors: word_err_mask[k] is XORed into the word of receive lane word_err_lane[k]
  // that the transmitter took at strobe number word_err_index[k] (see tx_words), then the entry
  // disarms itself. Use add_word_error().
  bit word_err_armed[MAX_WORD_ERRORS] = '{default: 1'b0};
  int word_err_lane[MAX_WORD_ERRORS] = '{default: 0};
  longint word_err_index[MAX_WORD_ERRORS] = '{default: 0};
  logic [15:0] word_err_mask[MAX_WORD_ERRORS] = '{default: 16'h0000};
  // Equalization check: when eq_check is 1, module m of this direction gets eq_bad_ppm random
  // errors on every lane while the transmitter's preset differs from eq_tx_required[m][r] or the
  // receiver's preset differs from eq_rx_required[m][r], r the rate the transmit PLL runs at
  // (dnb_pkg::rate_e). Each preset change is counted in eq_tx_changes[m] and eq_rx_changes[m].
  bit eq_check = 1'b0;
  logic [3:0] eq_tx_required[MAX_MODULES][4] = '{default: '{default: 4'h0}};
  logic [3:0] eq_rx_required[MAX_MODULES][4] = '{default: '{default: 4'h0}};
  int eq_bad_ppm = 100000;
  // Rate-dependent errors: while the transmit PLL runs at rate r, every data and spare lane of
  // this direction gets at least rate_err_ppm[r] random errors per million words (a channel that
  // is good at low rates only).
  int rate_err_ppm[4] = '{default: 0};
  // Rate-dependent errors of single lanes: while the transmit PLL runs at fast_err_rate or above,
  // receive lane x gets at least fast_err_ppm[x] random errors per million words (a lane that
  // fails only at speed).
  int fast_err_ppm[MAX_LANES] = '{default: 0};
  int fast_err_rate = 1;
  // Receive eye of each receive data and spare lane in the plane of the receiver margin offsets
  // (afe_rx_phase_ofs, afe_rx_vref_ofs; steps): error-free within [-eye_left, eye_right] and
  // [-eye_down, eye_up]; outside, each bit flips with probability min(1, e * eye_slope_permille
  // / 1000), e the steps beyond the edge; for eye_settle_cycles cycles after an offset change
  // the lane's bits flip with probability 1/2. The default eye is wider than every offset.
  int eye_left[MAX_LANES] = '{default: 1000};
  int eye_right[MAX_LANES] = '{default: 1000};
  int eye_down[MAX_LANES] = '{default: 1000};
  int eye_up[MAX_LANES] = '{default: 1000};
  int eye_slope_permille = 60;
  int eye_settle_cycles = 6;
  int eye_flipped_words[MAX_LANES] = '{default: 0};  // words with a flip from the eye, per lane
  int eye_ofs_changes[MAX_LANES] = '{default: 0};  // changes of a lane's receiver offsets

  // ---------------------------------------------------------------------------------------------
  // Transmit PLL of the transmitting die
  // ---------------------------------------------------------------------------------------------
  // Power-up: the PLL locks at 2 GT/s this many cycles after time zero, unless pll_start_unlocked
  // is 1 (then it stays unlocked until the first relock request). A link reset after power-on
  // resets the PLL: unlocked at 2 GT/s, then the same power-up, counted from the release.
  int pll_powerup_cycles = 64;
  bit pll_start_unlocked = 1'b0;
  // After afe_pll_relock_req: afe_pll_lock falls pll_drop_cycles later (the specification allows
  // at most PLL_LOCK_BLANK_CYCLES - 4), stays low for pll_relock_cycles, then rises at the new
  // rate. The transmit strobe runs at the old rate until the lock falls and stops while unlocked.
  int pll_drop_cycles = 4;
  int pll_relock_cycles = 100;
  // The PLL never locks again after the next relock request (or at power-up).
  bit pll_fail = 1'b0;

  // ---------------------------------------------------------------------------------------------
  // Forwarded clock of each module (transmit die to receive die)
  // ---------------------------------------------------------------------------------------------
  // afe_rx_clk_lock[m] rises fwd_lock_cycles after the forwarded clock arrives (transmit PLL
  // locked and the transmitting module powered on), and falls when it stops. fwd_lock_fail[m]
  // keeps it low; fwd_lock_drop[m] forces it low while set.
  int fwd_lock_cycles = 16;
  bit fwd_lock_fail[MAX_MODULES] = '{default: 1'b0};
  bit fwd_lock_drop[MAX_MODULES] = '{default: 1'b0};
  // Receive strobe loss: the next rx_strobe_drop[m] receive strobes of module m are not
  // presented (the words are lost), while the forwarded clock stays locked; the model counts
  // the knob down and the dropped strobes in rx_strobes_dropped[m].
  int rx_strobe_drop[MAX_MODULES] = '{default: 0};

  // ---------------------------------------------------------------------------------------------
  // Sideband serializer, channel and deserializer, per module
  // ---------------------------------------------------------------------------------------------
  // Delay in sideband words (at least 1) plus a bit offset 0..7 of the receive word boundary.
  int sb_delay_words[MAX_MODULES] = '{default: 2};
  int sb_bit_offset[MAX_MODULES] = '{default: 0};
  // Random errors: probability per received sideband word, in parts per million, of one flipped
  // bit.
  int sb_err_ppm[MAX_MODULES] = '{default: 0};
  // Cut: the receiver sees idle bytes (8'h00) while set.
  bit sb_cut[MAX_MODULES] = '{default: 1'b0};
  // Directed errors: XOR sb_err_mask[k] into received word number sb_err_index[k] (see sb_words)
  // of module sb_err_module[k]. Use add_sb_error().
  bit sb_err_armed[MAX_SB_ERRORS] = '{default: 1'b0};
  int sb_err_module[MAX_SB_ERRORS] = '{default: 0};
  longint sb_err_index[MAX_SB_ERRORS] = '{default: 0};
  logic [7:0] sb_err_mask[MAX_SB_ERRORS] = '{default: 8'h00};
  // Packet errors. The model follows the packets in each module's transmitted bytes (chapter
  // "Sideband controller": SB_SOP0, SB_SOP1, header, data when has_data, CRC) and applies an
  // error to a chosen packet: SB_PKT_CRC flips bit 0 of its last CRC byte (the receiver drops it
  // for a bad CRC); SB_PKT_UNKNOWN replaces its code by SB_UNKNOWN_CODE, unknown in every class,
  // and sends the CRC of the changed bytes (the receiver drops it as unknown). A directed error
  // hits packet number sb_pkt_err_index[k] (see sb_class_pkts) of class sb_pkt_err_class[k] on
  // module sb_pkt_err_module[k], then disarms (add_sb_pkt_error()); sb_class_err_kind[c] hits
  // every packet of class c while it is not SB_PKT_NONE. Classes: 0 TRAIN, 1 LINKMGMT, 2 REGREQ,
  // 3 REGCPL.
  localparam int SB_PKT_NONE = 0;
  localparam int SB_PKT_CRC = 1;
  localparam int SB_PKT_UNKNOWN = 2;
  localparam logic [7:0] SB_UNKNOWN_CODE = 8'hEE;
  localparam int SB_CLASSES = 4;
  localparam int MAX_SB_PKT_ERRORS = 16;
  bit sb_pkt_err_armed[MAX_SB_PKT_ERRORS] = '{default: 1'b0};
  int sb_pkt_err_module[MAX_SB_PKT_ERRORS] = '{default: 0};
  int sb_pkt_err_class[MAX_SB_PKT_ERRORS] = '{default: 0};
  longint sb_pkt_err_index[MAX_SB_PKT_ERRORS] = '{default: 0};
  int sb_pkt_err_kind[MAX_SB_PKT_ERRORS] = '{default: 0};
  int sb_class_err_kind[SB_CLASSES] = '{default: 0};
  // Packet errors by code: entry k gives a bad CRC (SB_PKT_CRC) to the packet of class
  // sb_code_err_class[k] with code sb_code_err_code[k] on module sb_code_err_module[k] that
  // follows sb_code_err_skip[k] such packets (0: the next one), then disarms
  // (add_sb_code_error()). A packet that an indexed error already hits is left to it.
  bit sb_code_err_armed[MAX_SB_PKT_ERRORS] = '{default: 1'b0};
  int sb_code_err_module[MAX_SB_PKT_ERRORS] = '{default: 0};
  int sb_code_err_class[MAX_SB_PKT_ERRORS] = '{default: 0};
  logic [7:0] sb_code_err_code[MAX_SB_PKT_ERRORS] = '{default: 8'h00};
  int sb_code_err_skip[MAX_SB_PKT_ERRORS] = '{default: 0};
  // Injection: the model inserts the sb_inject_len bytes of sb_inject_bytes into the transmitted
  // bytes of module sb_inject_module at the next gap between packets when sb_inject_req is set
  // (and clears it); the die's own bytes are held back meanwhile and follow unchanged, the delay
  // being given back in a later run of idle bytes. Use inject_sb_bytes().
  localparam int MAX_SB_INJECT = 20;
  logic [7:0] sb_inject_bytes[MAX_SB_INJECT] = '{default: 8'h00};
  int sb_inject_len = 0;
  int sb_inject_module = 0;
  bit sb_inject_req = 1'b0;
  // Burst injection: the same with up to MAX_SB_BURST bytes (several packets back to back), set by
  // inject_sb_burst(); sb_injected counts the burst once.
  localparam int MAX_SB_BURST = 2048;
  logic [7:0] sb_inject_burst[MAX_SB_BURST] = '{default: 8'h00};
  int sb_inject_burst_len = 0;
  bit sb_inject_burst_req = 1'b0;

  // ---------------------------------------------------------------------------------------------
  // Checks of the transmitting die's AFE control outputs
  // ---------------------------------------------------------------------------------------------
  // afe_rate changes only in a cycle with afe_pll_relock_req, which is a one-cycle pulse and never
  // selects the reserved rate. A violation is counted in protocol_errors and printed.
  bit checks_en = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // Observations, written by the model
  // ---------------------------------------------------------------------------------------------
  longint cycle = 0;  // transmitting die's link-clock cycles since time zero
  longint tx_words = 0;  // transmit strobes taken (index of the next word)
  longint sb_words[MAX_MODULES] = '{default: 0};  // sideband words delivered
  int bit_errors = 0;  // random mainband bit errors injected
  // Per receive lane: bit errors injected (random and err_after_align), and their number at the
  // end of the lane's last ALIGN pattern (the first word after position 63 of its last period).
  int lane_bit_errors[MAX_LANES] = '{default: 0};
  int lane_errors_at_align_end[MAX_LANES] = '{default: 0};
  int align_ends[MAX_LANES] = '{default: 0};  // ALIGN patterns ended per receive lane
  int word_errors = 0;  // directed mainband word errors applied
  // Valid-lane word of module 0 sent with the strobe the last directed word error was applied to
  // (VALID_IDLE 16'h0000: the strobe carried no data).
  logic [15:0] last_word_err_valid = 16'h0000;
  int sb_errors = 0;  // sideband errors injected (random and directed)
  int sb_slips = 0;  // sideband elastic buffer under- or overflows
  // Sideband packets transmitted per module and class (the index of directed packet errors),
  // LINKMGMT packets per code (low 4 bits), TRAIN packets per code (counted at their end),
  // packet errors applied per kind, the header of the first packet error applied per kind
  // (received header bits 15:0 as the receiver sees them), the attempt field of the last TRAIN or
  // LINKMGMT packet, the last LM_PARAM_REQ packet whole (SB_SOP0 to the last CRC byte, 20 bytes)
  // and the packets injected.
  longint sb_class_pkts[MAX_MODULES][SB_CLASSES] = '{default: '{default: 0}};
  longint sb_lm_code_pkts[MAX_MODULES][16] = '{default: '{default: 0}};
  longint sb_train_code_pkts[MAX_MODULES][256] = '{default: '{default: 0}};  // TRAIN, per code
  int sb_pkt_errors[3] = '{default: 0};
  logic [15:0] sb_first_err_hdr[3] = '{default: 16'h0000};
  logic [7:0] sb_last_attempt[MAX_MODULES] = '{default: 8'h00};
  logic [7:0] sb_param_req_bytes[MAX_MODULES][MAX_SB_INJECT] = '{default: '{default: 8'h00}};
  bit sb_param_req_seen[MAX_MODULES] = '{default: 1'b0};
  int sb_injected = 0;
  int relock_requests = 0;
  int pll_resets = 0;  // link resets after power-on taken by the PLL (back to 2 GT/s)
  // Cycles outside the link reset with the PLL locked at a rate other than afe_rate, not counting
  // those between a relock request and the fall of the lock.
  longint pll_rate_mismatch_cycles = 0;
  longint last_relock_req_cycle = 0;
  longint last_lock_rise_cycle = 0;
  logic pll_locked = 1'b0;
  logic [1:0] pll_rate = 2'd0;  // rate the PLL runs at (dnb_pkg::rate_e)
  logic [MAX_MODULES-1:0] rx_clk_locked = '0;
  longint rx_strobes_dropped[MAX_MODULES] = '{default: 0};
  logic [1:0] mb_power[MAX_MODULES] = '{default: 2'd0};  // transmitting die's afe_mb_power
  logic [3:0] tx_eq_preset[MAX_MODULES] = '{default: 4'h0};
  logic [3:0] rx_eq_preset[MAX_MODULES] = '{default: 4'h0};
  int eq_tx_changes[MAX_MODULES] = '{default: 0};
  int eq_rx_changes[MAX_MODULES] = '{default: 0};
  // Equalization presets wrong for the rate while the transmit strobe ran (eq_check or not):
  // words sent with a mismatch, per module.
  longint eq_bad_words[MAX_MODULES] = '{default: 0};
  int protocol_errors = 0;
  string last_protocol_error = "";

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic int data_lane(int m, int a);
    return m * phys_lanes + a;
  endfunction

  function automatic int valid_lane(int m);
    return num_modules * phys_lanes + m;
  endfunction

  function automatic int track_lane(int m);
    return num_modules * phys_lanes + num_modules + m;
  endfunction

  function automatic int lane_count();
    return num_modules * phys_lanes + 2 * num_modules;
  endfunction

  // Arm a directed word error; returns 0 when the table is full.
  function automatic bit add_word_error(int lane, longint index, logic [15:0] mask);
    for (int k = 0; k < MAX_WORD_ERRORS; k++) begin
      if (!word_err_armed[k]) begin
        word_err_lane[k]  = lane;
        word_err_index[k] = index;
        word_err_mask[k]  = mask;
        word_err_armed[k] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Arm a directed sideband word error; returns 0 when the table is full.
  function automatic bit add_sb_error(int module_idx, longint index, logic [7:0] mask);
    for (int k = 0; k < MAX_SB_ERRORS; k++) begin
      if (!sb_err_armed[k]) begin
        sb_err_module[k] = module_idx;
        sb_err_index[k]  = index;
        sb_err_mask[k]   = mask;
        sb_err_armed[k]  = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Arm a directed sideband packet error; returns 0 when the table is full.
  function automatic bit add_sb_pkt_error(int module_idx, int cls, longint index, int kind);
    for (int k = 0; k < MAX_SB_PKT_ERRORS; k++) begin
      if (!sb_pkt_err_armed[k]) begin
        sb_pkt_err_module[k] = module_idx;
        sb_pkt_err_class[k]  = cls;
        sb_pkt_err_index[k]  = index;
        sb_pkt_err_kind[k]   = kind;
        sb_pkt_err_armed[k]  = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Arm a sideband packet error (bad CRC) by code; returns 0 when the table is full.
  function automatic bit add_sb_code_error(int module_idx, int cls, logic [7:0] code, int skip);
    for (int k = 0; k < MAX_SB_PKT_ERRORS; k++) begin
      if (!sb_code_err_armed[k]) begin
        sb_code_err_module[k] = module_idx;
        sb_code_err_class[k]  = cls;
        sb_code_err_code[k]   = code;
        sb_code_err_skip[k]   = skip;
        sb_code_err_armed[k]  = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Ask for the injection of n bytes (at most MAX_SB_INJECT) on module module_idx.
  function automatic void inject_sb_bytes(int module_idx, logic [7:0] bytes[MAX_SB_INJECT], int n);
    sb_inject_bytes  = bytes;
    sb_inject_len    = n;
    sb_inject_module = module_idx;
    sb_inject_req    = 1'b1;
  endfunction

  function automatic bit inject_sb_burst(int module_idx, logic [7:0] bytes[$]);
    if (bytes.size() > MAX_SB_BURST) return 1'b0;
    foreach (bytes[i]) sb_inject_burst[i] = bytes[i];
    sb_inject_burst_len = bytes.size();
    sb_inject_module = module_idx;
    sb_inject_burst_req = 1'b1;
    return 1'b1;
  endfunction

  // Record a violation of the AFE port rules by the transmitting die.
  function automatic void protocol_error(string msg);
    protocol_errors++;
    last_protocol_error = msg;
    $display("AFE CHECK: %s (cycle %0d)", msg, cycle);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // FEC symbol errors (F256 with FEC)
  // ---------------------------------------------------------------------------------------------
  // In each transmit strobe whose module-0 valid-lane word is not VALID_IDLE (a strobe that
  // carries an RDI word), with probability fec_err_ppm per million, flit bytes are corrupted by a
  // random nonzero value each, placed on the lanes by the striping of the chapter "Logical PHY"
  // (byte b on lane b mod L of module (b div L) mod M, byte position b div (L * M) of the lane
  // word; M * L * 2 must be 256: one flit per strobe, no repair, no reversal). The codeword of a
  // byte and its symbol follow the chapter "Flit and message formats", section "F256 with FEC".
  // FEC_ERR_SINGLE: one byte in each codeword of a random nonempty subset (the code corrects
  // them). FEC_ERR_DOUBLE: two different bytes of one random codeword (beyond the code).
  localparam int FEC_ERR_SINGLE = 0;
  localparam int FEC_ERR_DOUBLE = 1;
  int fec_err_ppm = 0;
  int fec_err_mode = FEC_ERR_SINGLE;
  // Observations: strobes corrupted, bytes corrupted, strobes with a double error.
  longint fec_err_words = 0;
  longint fec_err_syms = 0;
  longint fec_err_doubles = 0;

endinterface
