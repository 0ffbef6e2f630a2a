// dnb_phy_sva: bound checker of the logical PHY (one dnb_phy_tx and one dnb_phy_rx).
//
// Checks (chapter "Logical PHY"): the lane map of each direction is the one the chapter defines
//   from the receiver's failed lanes, region and width (logical lane i on the i-th non-failed
//   lane from the region base): the transmit selects while tx_pattern_cur is PAT_DATA, the
//   receive selects while rx_frame_en is 1; independently of that reference, the lanes the
//   selects use are a permutation of the usable lanes (every logical lane 0..L-1 on exactly one
//   receive lane, no lane twice, none failed, all within the region base H .. H + L + spares);
//   in PAT_DATA the transmit drivers enabled are the lanes the map uses, or every lane of the
//   active modules while the lanes without data send PRBS for margining (tx_idle_prbs); in
//   mission mode the receivers enabled are the used lanes, or every lane of the active modules
//   while the margin engine or link-health monitor uses the idle ones (rx_monitor_idle); no lane
//   of an inactive module enabled in any pattern; the select of each lane one-hot or zero. Legal
//   controls from the LTSM: width never WIDTH_RSVD, module_active 0 or M modules with M in
//   {1, 2, 4}, a gearbox ratio of at most 8 in PAT_DATA, a legal tx_pattern and a legal cmp_mode
//   at cmp_start; the map of a direction changes only while it carries no data (tx_pattern_cur
//   not PAT_DATA, rx_frame_en 0) and is left alone MAP_SETTLE_CYCLES before data or a compare
//   use it. Transmit handshake: pl_trdy only in a strobe cycle with tx_data_en and PAT_DATA on
//   the lanes; tx_align_wrap only in a strobe cycle of PAT_ALIGN; the AFE outputs change only
//   after a strobe cycle; in PAT_DATA every active module's valid lane carries the same framing
//   code. Receive: pl_valid only after a cycle with rx_frame_en; cmp_done a one-cycle pulse, only
//   for a started compare, results changed only at cmp_done or after cmp_start.
// Connected by the binds in dv/assertions/dnb_tb_bind.sv (two-die testbench) and in the logical
//   PHY pair test; the select ports take the units' internal lane-map selects.
module dnb_phy_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int N = CFG.lanes,
    localparam int S = CFG.spares,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = CFG.word_w
) (
    // Clock and reset
    input logic                                                 clk,
    input logic                                                 rst_n,
    // Transmit unit: control, RDI handshake, AFE outputs, lane-map selects (placed numbering)
    input logic                                                 tx_strobe,
    input dnb_phy_pkg::train_pattern_e                          tx_pattern,
    input logic                                                 tx_data_en,
    input dnb_phy_pkg::train_pattern_e                          tx_pattern_cur,
    input logic                                                 tx_align_wrap,
    input dnb_pkg::width_e                                      tx_width,
    input logic                        [    NM-1:0]             tx_module_active,
    input logic                        [    NM-1:0]             tx_reversed,
    input logic                        [    NM-1:0]             tx_half_upper,
    input logic                        [    NM-1:0][P-1:0]      tx_fail,
    input logic                                                 pl_trdy,
    input logic                        [NM*P*W-1:0]             afe_tx_data,
    input logic                        [  NM*W-1:0]             afe_tx_valid,
    input logic                        [  NM*W-1:0]             afe_tx_track,
    input logic                        [  NM*P-1:0]             afe_tx_lane_en,
    input logic                        [    NM-1:0][P-1:0][S:0] tx_sel,
    input logic                        [    NM-1:0][  2:0]      tx_hsel,
    input logic                                                 tx_idle_prbs,
    // Receive unit: control, status, RDI receive, receiver enables, unmap selects (per logical
    // lane)
    input dnb_pkg::width_e                                      rx_width,
    input logic                        [    NM-1:0]             rx_module_active,
    input logic                        [    NM-1:0]             rx_half_upper,
    input logic                        [    NM-1:0][P-1:0]      rx_fail,
    input logic                                                 rx_frame_en,
    input dnb_phy_pkg::cmp_mode_e                               cmp_mode,
    input logic                                                 cmp_start,
    input logic                                                 cmp_done,
    input logic                        [    NM-1:0][P-1:0]      cmp_lane_fail,
    input logic                        [    NM-1:0][P-1:0]      cmp_lane_skew,
    input logic                        [    NM-1:0]             cmp_valid_fail,
    input logic                        [    NM-1:0]             cmp_track_fail,
    input logic                                                 pl_valid,
    input logic                        [  NM*P-1:0]             afe_rx_lane_en,
    input logic                        [    NM-1:0][N-1:0][S:0] rx_sel,
    input logic                        [    NM-1:0][  2:0]      rx_hsel,
    input logic                                                 rx_monitor_idle
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;

  // Lane map of the chapter: the receive lane of logical lane i of a module, -1 when the failed
  // lanes leave it no place within the spares.
  typedef int lane_pos_t[N];

  function automatic int region_base(input width_e w, input logic upper);
    if (!upper) return 0;
    if (w == WIDTH_HALF) return N / 2;
    if (w == WIDTH_QUARTER) return N / 4;
    return 0;
  endfunction

  // First receive lane of the region a one-hot half select names (bit 2: upper half, bit 1:
  // upper quarter, bit 0: the region at lane 0).
  function automatic int hsel_base(input logic [2:0] hsel);
    return hsel[2] ? N / 2 : (hsel[1] ? N / 4 : 0);
  endfunction

  function automatic int width_lanes(input width_e w);
    if (w == WIDTH_HALF) return N / 2;
    if (w == WIDTH_QUARTER) return N / 4;
    return N;
  endfunction

  function automatic lane_pos_t map_positions(input logic [P-1:0] f, input int h, input int l);
    lane_pos_t pos;
    int i;
    for (int k = 0; k < N; k++) pos[k] = -1;
    i = 0;
    for (int x = h; x < P; x++) begin
      if (i < l && !f[x]) begin
        if (x - h - i <= S) pos[i] = x;
        i++;
      end
    end
    return pos;
  endfunction

  // Expected receive lane of each logical lane, per module and direction
  int tx_pos[NM][N];
  int rx_pos[NM][N];
  int tx_l;
  int rx_l;

  always_comb begin
    lane_pos_t p;
    tx_l = width_lanes(tx_width);
    rx_l = width_lanes(rx_width);
    for (int m = 0; m < NM; m++) begin
      p = map_positions(tx_fail[m], region_base(tx_width, tx_half_upper[m]), tx_l);
      for (int i = 0; i < N; i++) tx_pos[m][i] = tx_module_active[m] ? p[i] : -1;
      p = map_positions(rx_fail[m], region_base(rx_width, rx_half_upper[m]), rx_l);
      for (int i = 0; i < N; i++) rx_pos[m][i] = rx_module_active[m] ? p[i] : -1;
    end
  end

  // Idle-lane PRBS as the transmit output registers took it (at a strobe), and the receivers'
  // monitor enable as their enable registers took it (every cycle).
  logic tx_prbs_q;
  logic rx_monitor_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_prbs_q    <= 1'b0;
      rx_monitor_q <= 1'b0;
    end else begin
      if (tx_strobe) tx_prbs_q <= tx_idle_prbs;
      rx_monitor_q <= rx_monitor_idle;
    end
  end

  // Transmit: the logical lane the selects put on each receive lane x (-1: none), and the
  // expected one; the mirror makes transmit lane a carry receive lane x = P - 1 - a.
  logic [NM-1:0][P-1:0] tx_map_ok;
  logic [NM-1:0][P-1:0] tx_en_ok;
  logic [NM-1:0][P-1:0] tx_sel_ok;

  always_comb begin
    int h;
    int got;
    int exp;
    for (int m = 0; m < NM; m++) begin
      h = hsel_base(tx_hsel[m]);
      for (int x = 0; x < P; x++) begin
        got = -1;
        if (x >= h) begin
          for (int k = 0; k <= S; k++) begin
            if (tx_sel[m][x-h][k]) got = x - h - k;
          end
        end
        exp = -1;
        for (int i = 0; i < N; i++) begin
          if (tx_pos[m][i] == x) exp = i;
        end
        tx_map_ok[m][x] = (got == exp);
        tx_en_ok[m][tx_reversed[m]?P-1-x : x] = (afe_tx_lane_en[m*P+(tx_reversed[m]?P-1-x : x)] == (
                                                 (exp >= 0) || (tx_prbs_q && tx_module_active[m])));
        tx_sel_ok[m][x] = $onehot0(tx_sel[m][x]);
      end
    end
  end

  // Receive: the lane each logical lane is taken from, against the expected one; receivers
  // enabled exactly on the used lanes in mission mode.
  logic [NM-1:0][N-1:0] rx_map_ok;
  logic [NM-1:0][P-1:0] rx_en_ok;
  logic [NM-1:0][N-1:0] rx_sel_ok;

  always_comb begin
    int   h;
    int   got;
    logic used;
    for (int m = 0; m < NM; m++) begin
      h = hsel_base(rx_hsel[m]);
      for (int i = 0; i < N; i++) begin
        got = -1;
        for (int k = 0; k <= S; k++) begin
          if (rx_sel[m][i][k]) got = i + h + k;
        end
        rx_map_ok[m][i] = (got == rx_pos[m][i]);
        rx_sel_ok[m][i] = $onehot0(rx_sel[m][i]);
      end
      for (int x = 0; x < P; x++) begin
        used = 1'b0;
        for (int i = 0; i < N; i++) begin
          if (rx_pos[m][i] == x) used = 1'b1;
        end
        rx_en_ok[m][x] = (afe_rx_lane_en[m*P+x] == (used || (rx_monitor_q && rx_module_active[m])));
      end
    end
  end

  // Permutation of the usable lanes, from the selects alone: every logical lane 0..L-1 of an
  // active module on exactly one receive lane, no receive lane with two, none failed, all in
  // [H, H + L + S). Inactive modules carry none.
  logic [NM-1:0] tx_perm_ok;
  logic [NM-1:0] rx_perm_ok;

  always_comb begin
    int h;
    int l;
    int got;
    int uses[N];
    logic [P-1:0] taken;
    for (int m = 0; m < NM; m++) begin
      // Transmit: the logical lane each receive lane x carries.
      h = hsel_base(tx_hsel[m]);
      l = tx_module_active[m] ? tx_l : 0;
      tx_perm_ok[m] = 1'b1;
      for (int i = 0; i < N; i++) uses[i] = 0;
      for (int x = 0; x < P; x++) begin
        got = -1;
        if (x >= h) begin
          for (int k = 0; k <= S; k++) begin
            if (tx_sel[m][x-h][k]) got = x - h - k;
          end
        end
        if (got >= 0) begin
          if (got >= l || tx_fail[m][x] || x >= h + l + S) tx_perm_ok[m] = 1'b0;
          else uses[got]++;
        end
      end
      for (int i = 0; i < N; i++) begin
        if (uses[i] != ((i < l) ? 1 : 0)) tx_perm_ok[m] = 1'b0;
      end
      // Receive: the receive lane each logical lane i is taken from.
      h = hsel_base(rx_hsel[m]);
      l = rx_module_active[m] ? rx_l : 0;
      rx_perm_ok[m] = 1'b1;
      taken = '0;
      for (int i = 0; i < N; i++) begin
        got = -1;
        for (int k = 0; k <= S; k++) begin
          if (rx_sel[m][i][k]) got = i + h + k;
        end
        if ((got >= 0) != (i < l)) begin
          rx_perm_ok[m] = 1'b0;
        end else if (got >= 0) begin
          if (got >= P || got >= h + l + S || taken[got] || rx_fail[m][got]) rx_perm_ok[m] = 1'b0;
          else taken[got] = 1'b1;
        end
      end
    end
  end

  // Lane enables of the inactive modules (registered from module_active: the transmit enables at
  // a strobe, the receive enables every cycle).
  logic [NM*P-1:0] tx_inactive_lanes;
  logic [NM*P-1:0] rx_inactive_lanes;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        tx_inactive_lanes[m*P+x] = !tx_module_active[m];
        rx_inactive_lanes[m*P+x] = !rx_module_active[m];
      end
    end
  end

  // Legal controls: module_active 0 or M modules with M in {1, 2, 4} (within NM): modules
  // 0..M-1 after training, any such subset after a module failover (chapter "Link training state
  // machine", "Module failover"); the gearbox ratio G = (NM / M) * (N / L) at most 8.
  function automatic bit active_legal(input logic [NM-1:0] act);
    int cnt;
    cnt = $countones(act);
    return (cnt == 0) || (cnt == 1) || (cnt == 2) || (cnt == 4);
  endfunction

  function automatic int log2_ratio(input logic [NM-1:0] act, input width_e w);
    int cnt;
    int l2m;
    int l2w;
    cnt = $countones(act);
    l2m = (cnt >= 4) ? 2 : ((cnt >= 2) ? 1 : 0);
    l2w = (w == WIDTH_HALF) ? 1 : ((w == WIDTH_QUARTER) ? 2 : 0);
    return $clog2(NM) - l2m + l2w;
  endfunction

  // Valid-lane codes of the active modules in PAT_DATA
  logic valid_code_ok;

  always_comb begin
    logic [W-1:0] first;
    logic         found;
    valid_code_ok = 1'b1;
    found = 1'b0;
    first = '0;
    for (int m = 0; m < NM; m++) begin
      if (tx_module_active[m]) begin
        if (!found) first = afe_tx_valid[m*W+:W];
        found = 1'b1;
        if (afe_tx_valid[m*W+:W] != first) valid_code_ok = 1'b0;
        if (!(afe_tx_valid[m*W+:W] inside {VALID_IDLE, VALID_FIRST, VALID_DATA})) begin
          valid_code_ok = 1'b0;
        end
      end
    end
  end

  // A compare is outstanding from cmp_start to cmp_done
  logic cmp_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_busy_q <= 1'b0;
    end else if (cmp_start) begin
      cmp_busy_q <= 1'b1;
    end else if (cmp_done) begin
      cmp_busy_q <= 1'b0;
    end
  end

  logic tx_data_on;
  assign tx_data_on = (tx_pattern_cur == PAT_DATA);

  // ---- Transmit lane map and enables ------------------------------------------------------
  a_tx_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) tx_data_on |-> (&tx_sel_ok))
  else $error("dnb_phy_sva: a transmit lane select is not one-hot");

  a_tx_map :
  assert property (@(posedge clk) disable iff (!rst_n) tx_data_on |-> (&tx_map_ok))
  else $error("dnb_phy_sva: transmit lane map differs from the chapter's map (%b)", tx_map_ok);

  a_tx_lane_en :
  assert property (@(posedge clk) disable iff (!rst_n) tx_data_on |-> (&tx_en_ok))
  else
    $error("dnb_phy_sva: transmit lane enables differ from the lanes the map uses (%b)", tx_en_ok);

  a_tx_map_perm :
  assert property (@(posedge clk) disable iff (!rst_n) tx_data_on |-> (&tx_perm_ok))
  else
    $error(
        "dnb_phy_sva: transmit lanes used are not a permutation of the usable lanes (%b)",
        tx_perm_ok
    );

  a_tx_inactive_off :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      tx_strobe
  ) && $past(
      rst_n
  ) |-> (afe_tx_lane_en & $past(
      tx_inactive_lanes
  )) == '0)
  else $error("dnb_phy_sva: a transmit lane of an inactive module is enabled");

  // ---- Legal controls from the LTSM -------------------------------------------------------
  a_width_legal :
  assert property (
      @(posedge clk) disable iff (!rst_n) tx_width != WIDTH_RSVD && rx_width != WIDTH_RSVD)
  else $error("dnb_phy_sva: width WIDTH_RSVD");

  a_active_legal :
  assert property (@(posedge clk) disable iff (!rst_n) active_legal(
      tx_module_active
  ) && active_legal(
      rx_module_active
  ))
  else $error("dnb_phy_sva: module_active is not 1, 2 or 4 modules");

  a_ratio_legal :
  assert property (@(posedge clk) disable iff (!rst_n) tx_data_on |-> log2_ratio(
      tx_module_active, tx_width
  ) <= 3)
  else $error("dnb_phy_sva: PAT_DATA with a gearbox ratio above 8");

  a_pattern_legal :
  assert property (@(posedge clk) disable iff (!rst_n) tx_pattern
                   inside {PAT_QUIET, PAT_CLOCK, PAT_ALIGN, PAT_LANEID, PAT_PRBS, PAT_DATA})
  else $error("dnb_phy_sva: reserved tx_pattern %0d", tx_pattern);

  a_cmp_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_start |-> cmp_mode
                   inside {CMP_NONE, CMP_TRACK, CMP_ALIGN, CMP_LANEID, CMP_PRBS, CMP_ALIGN_PRBS})
  else $error("dnb_phy_sva: cmp_start with a reserved cmp_mode %0d", cmp_mode);

  // The map of a direction changes only while it carries no data, and data or a compare use it
  // only MAP_SETTLE_CYCLES after the change (the selects take 4 cycles).
  a_tx_map_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (!$stable(
      tx_fail
  ) || !$stable(
      tx_reversed
  ) || !$stable(
      tx_half_upper
  ) || !$stable(
      tx_width
  ) || !$stable(
      tx_module_active
  )) |-> !tx_data_on ##1 !tx_data_on [* MAP_SETTLE_CYCLES])
  else $error("dnb_phy_sva: transmit lane map changed within MAP_SETTLE_CYCLES of PAT_DATA");

  a_rx_map_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (!$stable(
      rx_fail
  ) || !$stable(
      rx_half_upper
  ) || !$stable(
      rx_width
  ) || !$stable(
      rx_module_active
  )) |-> !rx_frame_en ##1 (!rx_frame_en && !cmp_start) [* MAP_SETTLE_CYCLES])
  else
    $error(
        "dnb_phy_sva: receive lane map changed within MAP_SETTLE_CYCLES of framing or a compare"
    );

  // ---- Transmit handshake and strobe ------------------------------------------------------
  a_trdy_strobe :
  assert property (
      @(posedge clk) disable iff (!rst_n) pl_trdy |-> tx_strobe && tx_data_en && tx_data_on)
  else $error("dnb_phy_sva: pl_trdy outside a strobe cycle with tx_data_en in PAT_DATA");

  a_align_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_align_wrap |-> tx_strobe && (tx_pattern_cur == PAT_ALIGN))
  else $error("dnb_phy_sva: tx_align_wrap outside a PAT_ALIGN strobe");

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      tx_strobe
  ) |-> $stable(
      afe_tx_data
  ) && $stable(
      afe_tx_valid
  ) && $stable(
      afe_tx_track
  ) && $stable(
      afe_tx_lane_en
  ))
  else $error("dnb_phy_sva: transmit AFE outputs changed after a cycle without a strobe");

  a_valid_code :
  assert property (@(posedge clk) disable iff (!rst_n) tx_data_on |-> valid_code_ok)
  else $error("dnb_phy_sva: valid lanes of the active modules carry different or illegal codes");

  // ---- Receive lane map and enables -------------------------------------------------------
  a_rx_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) rx_frame_en |-> (&rx_sel_ok))
  else $error("dnb_phy_sva: a receive unmap select is not one-hot");

  a_rx_map :
  assert property (@(posedge clk) disable iff (!rst_n) rx_frame_en |-> (&rx_map_ok))
  else $error("dnb_phy_sva: receive lane map differs from the chapter's map (%b)", rx_map_ok);

  a_rx_map_perm :
  assert property (@(posedge clk) disable iff (!rst_n) rx_frame_en |-> (&rx_perm_ok))
  else
    $error(
        "dnb_phy_sva: receive lanes used are not a permutation of the usable lanes (%b)", rx_perm_ok
    );

  a_rx_inactive_off :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (afe_rx_lane_en & $past(
      rx_inactive_lanes
  )) == '0)
  else $error("dnb_phy_sva: a receiver of an inactive module is enabled");

  // The enables are registered from rx_frame_en: checked once it has been 1 for a cycle.
  a_rx_lane_en :
  assert property (@(posedge clk) disable iff (!rst_n) rx_frame_en && $past(
      rx_frame_en
  ) |-> (&rx_en_ok))
  else $error("dnb_phy_sva: receiver enables differ from the lanes the map uses (%b)", rx_en_ok);

  // ---- Receive handshake and compare ------------------------------------------------------
  a_pl_valid_frame :
  assert property (@(posedge clk) disable iff (!rst_n) pl_valid |-> $past(rx_frame_en))
  else $error("dnb_phy_sva: pl_valid without rx_frame_en");

  a_cmp_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_done |=> !cmp_done)
  else $error("dnb_phy_sva: cmp_done longer than one cycle");

  a_cmp_done_started :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_done |-> cmp_busy_q)
  else $error("dnb_phy_sva: cmp_done without a started compare");

  a_cmp_results_held :
  assert property (@(posedge clk) disable iff (!rst_n) !cmp_done && !$past(
      cmp_start
  ) |-> $stable(
      cmp_lane_fail
  ) && $stable(
      cmp_lane_skew
  ) && $stable(
      cmp_valid_fail
  ) && $stable(
      cmp_track_fail
  ))
  else $error("dnb_phy_sva: compare results changed between cmp_done and the next cmp_start");

endmodule
