// dnb_phy_rx_pkg: constants, states and elaboration-time tables of the logical PHY receive unit.
// Holds the deskew FIFO pointer widths and skew limit, the states of the deskew and compare
// controllers, the layout of the valid-lane FIFO entry and the de-striping table (which logical
// lane byte and slice feeds each RDI byte in each width configuration). The striping
// combinations, the LFSR masks and the lane-map arithmetic shared with the transmit unit are in
// dnb_phy_pkg. Everything follows chapter "Logical PHY"; all divisions are by powers of two.
package dnb_phy_rx_pkg;

  import dnb_phy_pkg::*;

  localparam int STB_CNT_W = ALIGN_POS_W;  // receive strobe counter modulo ALIGN_PERIOD
  localparam int PERIOD_CNT_W = 9;  // read strobes since an alignment start, up to 8 periods
  // The deskew is armed once every expected lane is bit-locked, or this many read strobes after
  // the start beyond ALIGN_LOCK_PERIODS periods (every lane that can lock has locked by then: it
  // sees a marker instance every period, whatever its skew), so a lane that never locks cannot
  // hold the alignment past the ALIGN periods the transmitter sends in MBTRAIN.DATATRAIN.
  localparam int ALIGN_LOCK_MARGIN = 8;
  localparam int ALIGN_HUNT_STROBES = ALIGN_LOCK_PERIODS * ALIGN_PERIOD + ALIGN_LOCK_MARGIN;  // 136
  // Armed at the end of the hunt inside one marker instance, the window opens at the next
  // instance after a quiet run: up to two periods more.
  localparam int ALIGN_GIVEUP_STROBES = ALIGN_HUNT_STROBES + 2 * ALIGN_PERIOD;  // 264
  // Bit lock: marker words (ALIGN_MARK at the candidate's phase, ALIGN_SPACE one strobe later)
  // received at one offset and phase before the lane locks; an ALIGN period in which the
  // candidate shows neither word drops it (chapter "Logical PHY", "Bit alignment").
  localparam int ALIGN_LOCK_WORDS = 3;
  localparam int POPCNT16_W = 5;  // ones in one valid word, 0..16

  // Valid-lane FIFO entry: the classification of the aligned valid word (the deskewed valid
  // words are only ever used for framing, so the FIFO keeps these 8 bits instead of 16).
  typedef struct packed {
    logic [POPCNT16_W-1:0] ones;  // popcount of the word
    logic is_data;  // VALID_DATA
    logic is_idle;  // VALID_IDLE
    logic is_first;  // VALID_FIRST
  } vinfo_t;

  localparam int VINFO_W = $bits(vinfo_t);

  // Deskew FIFO read and write pointers carry one wrap bit: occupancy 0..D is wp - rp.
  function automatic int ptr_w(int depth);
    return $clog2(depth) + 1;
  endfunction

  // Skew limit in word strobes between the earliest and the latest lane of the link.
  function automatic int deskew_limit(int depth);
    return ((depth < DESKEW_PERIOD_LIMIT) ? depth : DESKEW_PERIOD_LIMIT) - 4;
  endfunction

  // Deskew controller: hunt for bit lock, wait for the first position-1 word, record during the
  // window, measure the common wait, set the read pointers, aligned; or no window (fail).
  typedef enum logic [2:0] {
    DS_IDLE = 3'd0,  // not aligned (after reset or a FIFO over- or underflow)
    DS_HUNT = 3'd1,
    DS_ARMED = 3'd2,
    DS_WINDOW = 3'd3,
    DS_MEASURE = 3'd4,
    DS_SET = 3'd5,
    DS_DONE = 3'd6,  // align_done
    DS_FAIL = 3'd7  // alignment gave up: no position-1 word in any bit-locked lane
  } deskew_state_e;

  // Compare controller.
  typedef enum logic [2:0] {
    CS_IDLE  = 3'd0,
    CS_ALIGN = 3'd1,  // bit lock and deskew (CMP_ALIGN, CMP_ALIGN_PRBS)
    CS_SYNC  = 3'd2,  // CMP_ALIGN_PRBS: wait for the end of ALIGN (rx_scr_sync)
    CS_GAP   = 3'd3,  // CMP_ALIGN_PRBS: two read strobes after the end of ALIGN
    CS_RUN   = 3'd4,  // checking window of cmp_length cycles
    CS_DRAIN = 3'd5   // error flags, counters and pass flags settle, then cmp_done
  } cmp_state_e;

  localparam int CMP_DRAIN_CYCLES = 4;  // check register, counter, limit compare, margin

  // De-striping of RDI byte b in combination k (N data lanes per module): slice g = b / Bs,
  // s = b mod Bs, lane i = s mod L, module m = (s / L) mod M, lane byte j = s / (L * M).
  // destripe_lane returns m * N + i; destripe_byte j; destripe_slice g.
  function automatic int destripe_lane(int num_modules, int n, int k, int b);
    int lanes;
    int mods;
    int s;
    lanes = n / (1 << combo_width(num_modules, k));
    mods = 1 << combo_log2m(num_modules, k);
    s = b % (2 * lanes * mods);
    return ((s / lanes) % mods) * n + (s % lanes);
  endfunction

  function automatic int destripe_byte(int num_modules, int n, int k, int b);
    int lanes;
    int mods;
    lanes = n / (1 << combo_width(num_modules, k));
    mods  = 1 << combo_log2m(num_modules, k);
    return (b % (2 * lanes * mods)) / (lanes * mods);
  endfunction

  function automatic int destripe_slice(int num_modules, int n, int k, int b);
    int lanes;
    int mods;
    lanes = n / (1 << combo_width(num_modules, k));
    mods  = 1 << combo_log2m(num_modules, k);
    return b / (2 * lanes * mods);
  endfunction

endpackage
