// dnb_afe_lane_channel: behavioural model of the mainband of one direction (testbench only): the
// transmitting die's drivers, the package channel and the receiving die's front end, for every
// data, spare, valid and track lane of every module.
// Per transmit strobe (afe_tx_strobe) the words are taken; a lane whose driver is disabled
// (afe_tx_lane_en 0, or its module not powered on) sends 0. Wiring (per module reversal, then
// crossed pairs) gives each receive lane its source; then, per receive lane: random bit errors
// (err_ppm, rate_err_ppm at the transmit PLL's rate, fast_err_ppm per lane at fast_err_rate and
// above, eq_bad_ppm while an equalization preset is wrong for the rate; none on the ALIGN marker
// words of a lane with err_keep_marker), directed bit errors, FEC symbol errors (fec_err_*),
// bit-level skew (the lane's bit stream delayed by skew_ui bits, through a 64-word history),
// stuck-at. The result enters a delay line of latency_cycles link-clock cycles (plus
// module_delay_cycles per module) and is presented in the receiving die's link clock with the
// strobe afe_rx_strobe[m], while the forwarded clock of module m is locked (less the strobes
// rx_strobe_drop asks to lose). afe_rx_clk_lock[m] rises fwd_lock_cycles after the forwarded clock
// arrives (transmit PLL locked and the module powered on). Receivers with afe_rx_lane_en 0 present
// 0. Per receive data and spare lane, the receive eye of the margin offsets (afe_rx_phase_ofs,
// afe_rx_vref_ofs; knobs eye_*): outside the eye each bit of a presented word flips with
// probability min(1, e * eye_slope_permille / 1000), e the steps beyond the edge (larger axis);
// for eye_settle_cycles cycles after an offset change the lane's bits flip with probability 1/2.
// Dies of different configurations connect lane a of module m to lane a of module m where both
// exist.
// Both dies' link clocks must have equal periods and different phases (the delay line is written
// in the transmit clock and read in the receive clock). Knobs: dnb_tb_afe_if.
module dnb_afe_lane_channel #(
    parameter dnb_pkg::cfg_t TX_CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter dnb_pkg::cfg_t RX_CFG = TX_CFG
) (
    // Transmitting die: link clock, lane words and controls
    input  logic                                                                  tx_clk,
    input  logic         [TX_CFG.num_modules*(TX_CFG.lanes+TX_CFG.spares)*16-1:0] afe_tx_data,
    input  logic         [                             TX_CFG.num_modules*16-1:0] afe_tx_valid,
    input  logic         [                             TX_CFG.num_modules*16-1:0] afe_tx_track,
    input  logic         [   TX_CFG.num_modules*(TX_CFG.lanes+TX_CFG.spares)-1:0] afe_tx_lane_en,
    input  logic         [                              TX_CFG.num_modules*2-1:0] afe_mb_power,
    input  logic         [                              TX_CFG.num_modules*4-1:0] afe_tx_eq_preset,
    // Transmitting die's PLL model
    input  logic                                                                  afe_tx_strobe,
    input  logic                                                                  afe_pll_lock,
    // Receiving die: link clock, controls, lane words and strobes
    input  logic                                                                  rx_clk,
    input  logic         [   RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)-1:0] afe_rx_lane_en,
    input  logic         [                              RX_CFG.num_modules*4-1:0] afe_rx_eq_preset,
    input  logic         [ RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)*5-1:0] afe_rx_phase_ofs,
    input  logic         [ RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)*5-1:0] afe_rx_vref_ofs,
    output logic         [RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)*16-1:0] afe_rx_data,
    output logic         [                             RX_CFG.num_modules*16-1:0] afe_rx_valid,
    output logic         [                             RX_CFG.num_modules*16-1:0] afe_rx_track,
    output logic         [                                RX_CFG.num_modules-1:0] afe_rx_strobe,
    output logic         [                                RX_CFG.num_modules-1:0] afe_rx_clk_lock,
    // Knobs and observations
           dnb_tb_afe_if                                                          knobs
);

  localparam int W = 16;
  localparam int TX_NM = TX_CFG.num_modules;
  localparam int TX_P = TX_CFG.lanes + TX_CFG.spares;
  localparam int RX_NM = RX_CFG.num_modules;
  localparam int RX_P = RX_CFG.lanes + RX_CFG.spares;
  localparam int RX_NL = RX_NM * RX_P;  // receive data and spare lanes
  localparam int RX_LT = RX_NL + 2 * RX_NM;  // plus valid and track lanes
  localparam int HIST = 64;  // words of skew history per lane
  localparam int LINE = 64;  // cycles of the delay line
  localparam int MAX_LATENCY = 48;
  localparam int MAX_MODULE_DELAY = 8;
  localparam logic [1:0] MB_ON = 2'd2;

  if (TX_CFG.word_w != W || RX_CFG.word_w != W) begin : g_bad_word
    $error("dnb_afe_lane_channel: the model supports 16-bit lane words only");
  end
  if (RX_LT > knobs.MAX_LANES) begin : g_bad_lanes
    $error("dnb_afe_lane_channel: more lanes than dnb_tb_afe_if holds for the compiled pair");
  end

  // Skew history per receive lane, advanced per transmit strobe.
  logic   [    W-1:0] hist                   [RX_LT] [ HIST];
  int                 hist_wp = 0;
  // Delay line, written every transmit-clock cycle at line_wp, read in the receive clock.
  logic   [    W-1:0] line_word              [ LINE] [RX_LT];
  bit                 line_strobe            [ LINE];
  bit     [RX_NM-1:0] line_fwd               [ LINE];
  longint             tx_count = 0;
  // Receive side
  int                 lock_count             [RX_NM];
  bit                 reversal_warned = 1'b0;
  // ALIGN pattern tracking per receive lane on the transmitted words: position of the last word
  // in the pattern (-1: not in an ALIGN pattern), the previous word, the pending err_after_align
  // word (strobe index, -1 none).
  int                 align_pos              [RX_LT];
  logic   [    W-1:0] align_prev             [RX_LT];
  longint             align_err_at           [RX_LT];

  initial begin
    knobs.num_modules = RX_NM;
    knobs.phys_lanes  = RX_P;
    for (int i = 0; i < LINE; i++) begin
      line_strobe[i] = 1'b0;
      line_fwd[i] = '0;
      for (int x = 0; x < RX_LT; x++) line_word[i][x] = '0;
    end
    for (int x = 0; x < RX_LT; x++) begin
      for (int i = 0; i < HIST; i++) hist[x][i] = '0;
    end
    for (int m = 0; m < RX_NM; m++) lock_count[m] = 0;
    for (int x = 0; x < RX_LT; x++) begin
      align_pos[x] = -1;
      align_prev[x] = '0;
      align_err_at[x] = -1;
    end
    afe_rx_data = '0;
    afe_rx_valid = '0;
    afe_rx_track = '0;
    afe_rx_strobe = '0;
    afe_rx_clk_lock = '0;
  end

  // Source of receive data lane x (global index): a transmit lane index, or -1 for none.
  function automatic int source_lane(int x);
    int xs;
    int m;
    int a;
    xs = x;
    for (int k = 0; k < knobs.MAX_CROSSED; k++) begin
      if (knobs.cross_en[k]) begin
        if (xs == knobs.cross_a[k]) xs = knobs.cross_b[k];
        else if (xs == knobs.cross_b[k]) xs = knobs.cross_a[k];
      end
    end
    if (xs < 0 || xs >= RX_NL) return -1;
    m = xs / RX_P;
    a = xs % RX_P;
    if (knobs.reversed[m] && TX_P == RX_P) a = RX_P - 1 - a;
    if (m >= TX_NM || a >= TX_P) return -1;
    return m * TX_P + a;
  endfunction

  function automatic bit module_on(int m);
    return m < TX_NM && afe_mb_power[m*2+:2] == MB_ON;
  endfunction

  // Per-module equalization mismatch: extra random errors on every lane of the module.
  function automatic bit eq_mismatch(int m);
    int r;
    if (m >= TX_NM) return 1'b0;
    r = int'(knobs.pll_rate);
    return afe_tx_eq_preset[m*4+:4] != knobs.eq_tx_required[m][r] ||
        afe_rx_eq_preset[m*4+:4] != knobs.eq_rx_required[m][r];
  endfunction

  function automatic bit eq_bad(int m);
    return knobs.eq_check && eq_mismatch(m);
  endfunction

  function automatic int lane_module(int x);
    if (x < RX_NL) return x / RX_P;
    if (x < RX_NL + RX_NM) return x - RX_NL;
    return x - RX_NL - RX_NM;
  endfunction

  // FEC symbol errors: flit byte b of symbol n of codeword k (section "F256 with FEC"), and the
  // lane word byte that carries it (chapter "Logical PHY", "Byte-to-lane striping").
  function automatic int fec_byte(int k, int n);
    return 8 * (n / 2) + 2 * ((k - n / 16 + 4) % 4) + n % 2;
  endfunction

  function automatic void fec_flip(ref logic [W-1:0] pre[RX_LT], input int b, input logic [7:0] v);
    int l;
    int m;
    int j;
    l = RX_CFG.lanes;
    m = (b / l) % RX_NM;
    j = b / (l * RX_NM);
    pre[m*RX_P+(b%l)][8*j+:8] ^= v;
  endfunction

  function automatic logic [7:0] fec_value();
    return 8'($urandom_range(255, 1));
  endfunction

  function automatic void fec_corrupt(ref logic [W-1:0] pre[RX_LT]);
    int k;
    int n0;
    int n1;
    bit any;
    if (RX_CFG.lanes * RX_NM * 2 != 256) begin
      $fatal(1, "AFE MODEL: FEC symbol errors need one 256-byte flit per strobe");
    end
    knobs.fec_err_words++;
    if (knobs.fec_err_mode == knobs.FEC_ERR_DOUBLE) begin
      k  = int'($urandom_range(3, 0));
      n0 = int'($urandom_range(63, 0));
      n1 = (n0 + int'($urandom_range(63, 1))) % 64;
      fec_flip(pre, fec_byte(k, n0), fec_value());
      fec_flip(pre, fec_byte(k, n1), fec_value());
      knobs.fec_err_syms += 2;
      knobs.fec_err_doubles++;
    end else begin
      any = 1'b0;
      for (int c = 0; c < 4; c++) begin
        if ($urandom_range(1, 0) == 1 || (c == 3 && !any)) begin
          fec_flip(pre, fec_byte(c, int'($urandom_range(63, 0))), fec_value());
          knobs.fec_err_syms++;
          any = 1'b1;
        end
      end
    end
  endfunction

  // Transmit side: take the words, apply wiring, errors, skew and stuck lanes, fill the line.
  always @(posedge tx_clk) begin
    logic [W-1:0] pre[RX_LT];
    logic [2*W-1:0] pair;
    int slot;
    longint index;
    bit module_eq_bad[RX_NM];

    knobs.cycle = knobs.cycle + 1;
    for (int m = 0; m < knobs.MAX_MODULES; m++) begin
      if (m < TX_NM) begin
        knobs.mb_power[m] = afe_mb_power[m*2+:2];
        if (knobs.tx_eq_preset[m] != afe_tx_eq_preset[m*4+:4]) knobs.eq_tx_changes[m]++;
        knobs.tx_eq_preset[m] = afe_tx_eq_preset[m*4+:4];
      end
      if (m < RX_NM) begin
        if (knobs.rx_eq_preset[m] != afe_rx_eq_preset[m*4+:4]) knobs.eq_rx_changes[m]++;
        knobs.rx_eq_preset[m] = afe_rx_eq_preset[m*4+:4];
      end
    end
    if (!reversal_warned && TX_P != RX_P) begin
      for (int m = 0; m < RX_NM; m++) begin
        if (knobs.reversed[m]) begin
          $display("AFE MODEL: reversed wiring ignored between modules of different lane counts");
          reversal_warned = 1'b1;
        end
      end
    end
    slot = int'(tx_count % LINE);
    for (int m = 0; m < RX_NM; m++) begin
      line_fwd[slot][m] = module_on(m) && afe_pll_lock;
    end
    line_strobe[slot] = afe_tx_strobe;
    if (afe_tx_strobe) begin
      index = knobs.tx_words;
      knobs.tx_words = index + 1;
      for (int m = 0; m < RX_NM; m++) begin
        module_eq_bad[m] = eq_bad(m);
        if (module_on(m) && eq_mismatch(m)) knobs.eq_bad_words[m]++;
      end
      // Wiring and drivers
      for (int x = 0; x < RX_NL; x++) begin
        int src;
        src = source_lane(x);
        if (src >= 0 && module_on(src / TX_P) && afe_tx_lane_en[src])
          pre[x] = afe_tx_data[src*W+:W];
        else pre[x] = '0;
      end
      for (int m = 0; m < RX_NM; m++) begin
        pre[RX_NL+m] = module_on(m) ? afe_tx_valid[m*W+:W] : '0;
        pre[RX_NL+RX_NM+m] = module_on(m) ? afe_tx_track[m*W+:W] : '0;
      end
      // ALIGN pattern ends (MARK, SPACE, 62 FILL words per period) on the transmitted words
      for (int x = 0; x < RX_LT; x++) begin
        if (align_prev[x] == dnb_phy_pkg::ALIGN_MARK && pre[x] == dnb_phy_pkg::ALIGN_SPACE) begin
          align_pos[x] = 1;
        end else if (align_pos[x] >= 1 && align_pos[x] < dnb_phy_pkg::ALIGN_PERIOD - 1 &&
                     pre[x] == dnb_phy_pkg::ALIGN_FILL) begin
          align_pos[x]++;
        end else if (align_pos[x] == dnb_phy_pkg::ALIGN_PERIOD - 1 &&
                     pre[x] == dnb_phy_pkg::ALIGN_MARK) begin
          align_pos[x] = 0;
        end else begin
          if (align_pos[x] == dnb_phy_pkg::ALIGN_PERIOD - 1) begin
            knobs.align_ends[x]++;
            knobs.lane_errors_at_align_end[x] = knobs.lane_bit_errors[x];
            if (knobs.err_after_align[x] >= 0) begin
              align_err_at[x] = index + longint'(knobs.err_after_align[x]);
            end
          end
          align_pos[x] = -1;
        end
        align_prev[x] = pre[x];
      end
      // Random errors
      for (int x = 0; x < RX_LT; x++) begin
        int ppm;
        int rand_bit;
        int dir_bit;
        rand_bit = -1;
        ppm = knobs.err_ppm[x];
        if (x < RX_NL && knobs.rate_err_ppm[knobs.pll_rate] > ppm) begin
          ppm = knobs.rate_err_ppm[knobs.pll_rate];
        end
        if (int'(knobs.pll_rate) >= knobs.fast_err_rate && knobs.fast_err_ppm[x] > ppm) begin
          ppm = knobs.fast_err_ppm[x];
        end
        if (module_eq_bad[lane_module(x)] && knobs.eq_bad_ppm > ppm) ppm = knobs.eq_bad_ppm;
        if (knobs.err_keep_marker[x] &&
            (pre[x] == dnb_phy_pkg::ALIGN_MARK || pre[x] == dnb_phy_pkg::ALIGN_SPACE)) begin
          ppm = 0;
        end
        if (ppm != 0 && int'($urandom % 1000000) < ppm) begin
          int bit_idx;
          bit_idx = int'($urandom % unsigned'(W));
          pre[x][bit_idx] = ~pre[x][bit_idx];
          rand_bit = bit_idx;
          knobs.bit_errors++;
          knobs.lane_bit_errors[x]++;
        end
        // The directed bit is never the random one (two flips of one bit would cancel).
        if (align_err_at[x] == index) begin
          dir_bit = (rand_bit == 0) ? 1 : 0;
          pre[x][dir_bit] = ~pre[x][dir_bit];
          knobs.bit_errors++;
          knobs.lane_bit_errors[x]++;
          align_err_at[x] = -1;
        end
      end
      // Directed errors
      for (int k = 0; k < knobs.MAX_WORD_ERRORS; k++) begin
        if (knobs.word_err_armed[k] && knobs.word_err_index[k] <= index) begin
          if (knobs.word_err_index[k] == index && knobs.word_err_lane[k] >= 0 &&
              knobs.word_err_lane[k] < RX_LT) begin
            pre[knobs.word_err_lane[k]] ^= knobs.word_err_mask[k];
            knobs.word_errors++;
            knobs.last_word_err_valid = pre[RX_NL];
          end
          knobs.word_err_armed[k] = 1'b0;
        end
      end
      // FEC symbol errors (knobs fec_err_*). Nothing is drawn from the random stream while they
      // are off, so tests without them see the stream they saw before the knob existed.
      if (knobs.fec_err_ppm > 0) begin
        if (pre[RX_NL] != dnb_phy_pkg::VALID_IDLE &&
            int'($urandom % 1000000) < knobs.fec_err_ppm) begin
          fec_corrupt(pre);
        end
      end
      // Skew and stuck lanes
      hist_wp = (hist_wp + 1) % HIST;
      for (int x = 0; x < RX_LT; x++) begin
        int skew;
        int whole;
        int bits;
        hist[x][hist_wp] = pre[x];
        skew = knobs.skew_ui[x];
        whole = skew / W;
        bits = skew % W;
        if (whole > knobs.MAX_SKEW_WORDS) whole = knobs.MAX_SKEW_WORDS;
        pair = {hist[x][(hist_wp+HIST-whole)%HIST], hist[x][(hist_wp+HIST-whole-1)%HIST]};
        line_word[slot][x] = W'(pair >> (W - bits));
        case (knobs.stuck[x])
          knobs.STUCK_LOW: line_word[slot][x] = '0;
          knobs.STUCK_HIGH: line_word[slot][x] = '1;
          default: ;
        endcase
      end
    end
    tx_count = tx_count + 1;
  end

  // Receive eye per receive lane: offsets of the last cycle, settle count. Random numbers are
  // drawn only for a lane outside its eye or settling, so other tests see the same sequence.
  logic [RX_NL*5-1:0] eye_phase_prev = '0;
  logic [RX_NL*5-1:0] eye_vref_prev = '0;  // offsets at the previous receive-clock edge
  int                 eye_settle_left                                                   [RX_NL];

  initial begin
    for (int x = 0; x < RX_NL; x++) eye_settle_left[x] = 0;
  end

  function automatic int eye_excess(int x, int ph, int vr);
    int e_ph;
    int e_vr;
    e_ph = 0;
    e_vr = 0;
    if (ph < -knobs.eye_left[x]) e_ph = -knobs.eye_left[x] - ph;
    if (ph > knobs.eye_right[x]) e_ph = ph - knobs.eye_right[x];
    if (vr < -knobs.eye_down[x]) e_vr = -knobs.eye_down[x] - vr;
    if (vr > knobs.eye_up[x]) e_vr = vr - knobs.eye_up[x];
    return (e_ph > e_vr) ? e_ph : e_vr;
  endfunction

  // Bit flips of the word presented on lane x in this cycle.
  function automatic logic [W-1:0] eye_flips(int x);
    int p_milli;
    logic [W-1:0] flips;
    flips = '0;
    if (eye_settle_left[x] > 0) begin
      p_milli = 500;
    end else begin
      p_milli = eye_excess(x, int'($signed(afe_rx_phase_ofs[x*5+:5])),
                           int'($signed(afe_rx_vref_ofs[x*5+:5]))) * knobs.eye_slope_permille;
      if (p_milli > 1000) p_milli = 1000;
    end
    if (p_milli > 0) begin
      for (int b = 0; b < W; b++) flips[b] = (int'($urandom_range(999)) < p_milli);
      if (flips != '0) knobs.eye_flipped_words[x]++;
    end
    return flips;
  endfunction

  // Receive side: read the line per module, forwarded-clock lock, strobes and words.
  always @(posedge rx_clk) begin
    int latency;
    int delay;
    int slot;
    bit lock;
    bit present;
    // Receive eye: an offset change (seen at this edge) starts the lane's settle time.
    for (int x = 0; x < RX_NL; x++) begin
      if (afe_rx_phase_ofs[x*5+:5] != eye_phase_prev[x*5+:5] ||
          afe_rx_vref_ofs[x*5+:5] != eye_vref_prev[x*5+:5]) begin
        eye_settle_left[x] = knobs.eye_settle_cycles;
        knobs.eye_ofs_changes[x]++;
      end else if (eye_settle_left[x] > 0) begin
        eye_settle_left[x]--;
      end
    end
    eye_phase_prev = afe_rx_phase_ofs;
    eye_vref_prev = afe_rx_vref_ofs;
    latency = knobs.latency_cycles;
    if (latency < 1) latency = 1;
    if (latency > MAX_LATENCY) latency = MAX_LATENCY;
    for (int m = 0; m < RX_NM; m++) begin
      delay = latency + ((knobs.module_delay_cycles[m] > MAX_MODULE_DELAY) ? MAX_MODULE_DELAY :
                         knobs.module_delay_cycles[m]);
      slot = int'((tx_count + longint'(LINE * 2 - delay)) % LINE);
      if (line_fwd[slot][m]) begin
        if (lock_count[m] < knobs.fwd_lock_cycles) lock_count[m]++;
      end else begin
        lock_count[m] = 0;
      end
      lock = line_fwd[slot][m] && lock_count[m] >= knobs.fwd_lock_cycles &&
          !knobs.fwd_lock_fail[m] && !knobs.fwd_lock_drop[m];
      afe_rx_clk_lock[m] <= lock;
      knobs.rx_clk_locked[m] = lock;
      present = line_strobe[slot] && lock;
      if (present && knobs.rx_strobe_drop[m] > 0) begin
        knobs.rx_strobe_drop[m]--;
        knobs.rx_strobes_dropped[m]++;
        present = 1'b0;
      end
      afe_rx_strobe[m] <= present;
      if (present) begin
        for (int a = 0; a < RX_P; a++) begin
          int x;
          x = m * RX_P + a;
          afe_rx_data[x*W+:W] <= afe_rx_lane_en[x] ? (line_word[slot][x] ^ eye_flips(x)) : '0;
        end
        afe_rx_valid[m*W+:W] <= line_word[slot][RX_NL+m];
        afe_rx_track[m*W+:W] <= line_word[slot][RX_NL+RX_NM+m];
      end
    end
  end

endmodule
