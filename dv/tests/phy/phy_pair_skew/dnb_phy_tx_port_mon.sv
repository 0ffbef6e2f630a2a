// dnb_phy_tx_port_mon: checks the transmit AFE ports of dnb_phy_tx against the chapter "Logical
// PHY" (transmit path, training patterns, scrambler, lane map, valid-lane framing).
//
// Function: at every transmit strobe, in the mode the test sets:
//   MON_ALIGN:      once the module 0 valid lane shows ALIGN_MARK, every data, spare and valid
//                   lane of every module follows MARK, SPACE, FILL x 62; track TRACK_WORD; every
//                   lane enabled. The period end is followed by PAT_LANEID or PAT_PRBS (no check).
//   MON_ALIGN_PRBS: as MON_ALIGN, then from the strobe after the last ALIGN period, PRBS_STROBES
//                   strobes of PAT_PRBS: lane a of module m = the sequence of the lane's LFSR
//                   seeded with seed(lane_index(m, a)) (64*m + a, spare lanes 256 + 72*m + a);
//                   valid lanes 0.
//   MON_PRBS:       PAT_PRBS while scr_init holds the scramblers (MBINIT.REPAIRMB): from the
//                   first strobe that tx_pattern_cur reports as PAT_PRBS, the same sequences
//                   from their seeds, for as long as it stays PAT_PRBS.
//   MON_LANEID:     data and spare lane a = {~a, a}; valid lanes 0.
//   MON_DATA:       PAT_DATA: the strobe's word is the RDI word accepted one strobe earlier (or
//                   idle), striped over the logical lanes, scrambled with the LFSR of (m, i)
//                   when scr_en is 1, placed by the lane map (failed lanes, region, reversal
//                   mirror); unused lanes 0 with their enable 0; valid lane VALID_FIRST for a data
//                   strobe (one-strobe blocks), VALID_IDLE for an idle strobe. Also pl_trdy equals
//                   the strobe while tx_data_en is 1 (gearbox ratio 1) and is 0 otherwise.
//   The scrambler model reloads every LFSR with its seed at the strobe after each ALIGN period
//   (position 0 of the next period) and advances it at every strobe; scr_init holds the seeds.
// Latency: checks at the rising edge of each strobe cycle, on the values sampled just before it
//   (clocking block, #1step). Handshakes: none.
module dnb_phy_tx_port_mon #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int N = CFG.lanes,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = CFG.word_w,
    localparam int DATA_W = dnb_pkg::rdi_bytes(CFG) * 8
) (
    // Clock and reset
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Transmit AFE ports and RDI transmit handshake of the unit under test
    input  logic                        [NM*P*W-1:0]        afe_tx_data,
    input  logic                        [  NM*W-1:0]        afe_tx_valid,
    input  logic                        [  NM*W-1:0]        afe_tx_track,
    input  logic                                            afe_tx_strobe,
    input  logic                        [  NM*P-1:0]        afe_tx_lane_en,
    input  logic                                            lp_valid,
    input  logic                        [DATA_W-1:0]        lp_data,
    input  logic                                            pl_trdy,
    // Test control: mode and the map and scrambler settings in force
    input  logic                        [       2:0]        mode,
    input  logic                                            scr_en,
    input  logic                                            scr_init,
    input  logic                                            tx_data_en,
    input  dnb_phy_pkg::train_pattern_e                     tx_pattern_cur,
    input  logic                        [    NM-1:0]        tx_reversed,
    input  logic                        [    NM-1:0][P-1:0] tx_fail,
    // Results
    output int unsigned                                     errors,
    output int unsigned                                     data_checked,
    output int unsigned                                     idle_checked,
    output int unsigned                                     align_periods,
    output int unsigned                                     prbs_checked,
    output int unsigned                                     laneid_checked,
    output int unsigned                                     reloads
);
  import dnb_phy_ref_pkg::*;

  // Strobes from the RDI accept to the lanes (chapter "Logical PHY", transmit path: one stage)
  localparam int TX_STROBES = 1;
  localparam logic [2:0] MON_OFF = 3'd0;
  localparam logic [2:0] MON_ALIGN = 3'd1;
  localparam logic [2:0] MON_ALIGN_PRBS = 3'd2;
  localparam logic [2:0] MON_LANEID = 3'd3;
  localparam logic [2:0] MON_DATA = 3'd4;
  localparam logic [2:0] MON_PRBS = 3'd5;
  localparam int PRBS_STROBES = 96;
  localparam int unsigned MAX_REPORTS = 20;

  lfsr_t                           scr           [NM] [N];
  lfsr_t                           prbs          [NM] [P];
  int                              log_of_phys   [NM] [P];
  logic                            dec_v         [ 3];
  logic        [DATA_W-1:0]        dec_d         [ 3];
  int                              pos;
  logic                            synced;
  int                              prbs_left;
  logic        [       2:0]        mode_q;
  int unsigned                     reports;
  int                              sabotage;
  int                              sabotage_seed;
  logic        [    NM-1:0]        map_rev_q;
  logic        [    NM-1:0][P-1:0] map_fail_q;

  // Sampling: every input is read through the clocking block cb, the value of the time step
  // before the rising edge (#1step), and copied into s_* at the start of the edge process, so
  // the checks do not depend on the order of the processes that run at the edge (the unit's
  // registers update there).
  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input afe_tx_data;
    input afe_tx_valid;
    input afe_tx_track;
    input afe_tx_strobe;
    input afe_tx_lane_en;
    input lp_valid;
    input lp_data;
    input pl_trdy;
    input mode;
    input scr_en;
    input scr_init;
    input tx_data_en;
    input tx_pattern_cur;
    input tx_reversed;
    input tx_fail;
  endclocking

  logic                                            s_rst_n;
  logic                        [NM*P*W-1:0]        s_afe_tx_data;
  logic                        [  NM*W-1:0]        s_afe_tx_valid;
  logic                        [  NM*W-1:0]        s_afe_tx_track;
  logic                                            s_afe_tx_strobe;
  logic                        [  NM*P-1:0]        s_afe_tx_lane_en;
  logic                                            s_lp_valid;
  logic                        [DATA_W-1:0]        s_lp_data;
  logic                                            s_pl_trdy;
  logic                        [       2:0]        s_mode;
  logic                                            s_scr_en;
  logic                                            s_scr_init;
  logic                                            s_tx_data_en;
  dnb_phy_pkg::train_pattern_e                     s_tx_pattern_cur;
  logic                        [    NM-1:0]        s_tx_reversed;
  logic                        [    NM-1:0][P-1:0] s_tx_fail;

  task automatic report(input string msg);
    errors++;
    if (reports < MAX_REPORTS) $display("TEST FAILED: tx port: %s (time %0t)", msg, $time);
    reports++;
  endtask

  // Logical lane carried by each physical lane (full width, region base 0): physical a carries
  // logical i when x(i) = r, r = a mirrored when the partner sees reversed wiring; -1: none.
  // Recomputed when the map inputs change.
  task automatic update_map();
    logic [MAXP-1:0] f;
    for (int m = 0; m < NM; m++) begin
      f = '0;
      f[P-1:0] = s_tx_fail[m];
      for (int a = 0; a < P; a++) begin
        int r;
        r = s_tx_reversed[m] ? P - 1 - a : a;
        log_of_phys[m][a] = -1;
        for (int i = 0; i < N; i++) begin
          if (lane_pos(f, 0, i, P) == r) log_of_phys[m][a] = i;
        end
      end
    end
    map_rev_q  = s_tx_reversed;
    map_fail_q = s_tx_fail;
  endtask

  // +SABOTAGE=2 (check of the test): the model uses the neighbouring lane's seed; must fail.
  initial begin
    if (!$value$plusargs("SABOTAGE=%d", sabotage)) sabotage = 0;
    sabotage_seed = (sabotage == 2) ? 1 : 0;
  end

  // Every scrambler LFSR to its seed: logical lane (m, i) uses index 64*m + i.
  task automatic reseed();
    for (int m = 0; m < NM; m++) begin
      for (int i = 0; i < N; i++) scr[m][i] = seed(unsigned'(64 * m + i + sabotage_seed));
    end
  endtask

  // Every PRBS model to the seed of its lane's LFSR.
  task automatic prbs_reseed();
    for (int m = 0; m < NM; m++) begin
      for (int a = 0; a < P; a++) prbs[m][a] = seed(lane_index(m, a, N));
    end
  endtask

  function automatic logic [15:0] lane(input int m, input int a);
    return s_afe_tx_data[(m*P+a)*W+:W];
  endfunction

  function automatic logic [15:0] vlane(input int m);
    return s_afe_tx_valid[m*W+:W];
  endfunction

  function automatic logic [15:0] tlane(input int m);
    return s_afe_tx_track[m*W+:W];
  endfunction

  task automatic check_common_training();
    for (int m = 0; m < NM; m++) begin
      if (tlane(m) !== W_TRACK)
        report($sformatf("track lane %0d = %h in a training pattern", m, tlane(m)));
    end
    if (s_afe_tx_lane_en !== '1) report("lane enables not all 1 in a training pattern");
  endtask

  always @(cb) begin
    logic [15:0] exp;
    logic [15:0] v0;
    logic        en_exp;
    s_rst_n = cb.rst_n;
    s_afe_tx_data = cb.afe_tx_data;
    s_afe_tx_valid = cb.afe_tx_valid;
    s_afe_tx_track = cb.afe_tx_track;
    s_afe_tx_strobe = cb.afe_tx_strobe;
    s_afe_tx_lane_en = cb.afe_tx_lane_en;
    s_lp_valid = cb.lp_valid;
    s_lp_data = cb.lp_data;
    s_pl_trdy = cb.pl_trdy;
    s_mode = cb.mode;
    s_scr_en = cb.scr_en;
    s_scr_init = cb.scr_init;
    s_tx_data_en = cb.tx_data_en;
    s_tx_pattern_cur = cb.tx_pattern_cur;
    s_tx_reversed = cb.tx_reversed;
    s_tx_fail = cb.tx_fail;
    if (!s_rst_n) begin
      errors = 0;
      reports = 0;
      data_checked = 0;
      idle_checked = 0;
      align_periods = 0;
      prbs_checked = 0;
      laneid_checked = 0;
      reloads = 0;
      synced = 1'b0;
      prbs_left = 0;
      mode_q = MON_OFF;
      for (int k = 0; k < 3; k++) dec_v[k] = 1'b0;
      reseed();
      update_map();
    end else begin
      if (s_tx_reversed !== map_rev_q || s_tx_fail !== map_fail_q) update_map();
      if (s_mode != mode_q) begin
        synced = 1'b0;
        prbs_left = 0;
      end
      mode_q = s_mode;
      // RDI transmit handshake.
      if (s_mode == MON_DATA) begin
        if (s_tx_data_en && s_pl_trdy !== s_afe_tx_strobe)
          report("pl_trdy differs from the strobe");
        if (!s_tx_data_en && s_pl_trdy !== 1'b0) report("pl_trdy high with tx_data_en 0");
      end
      if (s_afe_tx_strobe) begin
        dec_v[0] = s_lp_valid && s_pl_trdy;
        dec_d[0] = s_lp_data;
        v0 = vlane(0);
        // ALIGN tracking on the valid lane of module 0.
        if ((s_mode == MON_ALIGN || s_mode == MON_ALIGN_PRBS) && prbs_left == 0) begin
          if (!synced && v0 == W_ALIGN_MARK) begin
            synced = 1'b1;
            pos = 0;
          end else if (synced) begin
            pos = (pos + 1) % 64;
          end
          if (synced && pos == 0) begin
            if (v0 != W_ALIGN_MARK) begin
              // The period ended: this strobe is position 0 after the last ALIGN period.
              synced = 1'b0;
              if (s_mode == MON_ALIGN_PRBS) begin
                prbs_left = PRBS_STROBES;
                prbs_reseed();
              end
            end else begin
              align_periods++;
            end
            reseed();
            reloads++;
          end
          if (synced) begin
            exp = align_word(pos);
            for (int m = 0; m < NM; m++) begin
              if (vlane(m) !== exp) begin
                report($sformatf("ALIGN pos %0d: valid lane %0d = %h", pos, m, vlane(m)));
              end
              for (int a = 0; a < P; a++) begin
                if (lane(m, a) !== exp) begin
                  report($sformatf("ALIGN pos %0d: lane %0d.%0d = %h", pos, m, a, lane(m, a)));
                end
              end
            end
            check_common_training();
          end
        end
        // PRBS of MBINIT.REPAIRMB: the models start at the first PRBS strobe on the lanes.
        if (s_mode == MON_PRBS) begin
          if (s_tx_pattern_cur == dnb_phy_pkg::PAT_PRBS) begin
            if (!synced) prbs_reseed();
            synced = 1'b1;
            prbs_left = 1;
          end else begin
            synced = 1'b0;
            prbs_left = 0;
          end
        end
        // PRBS after the end of ALIGN.
        if ((s_mode == MON_ALIGN_PRBS || s_mode == MON_PRBS) && prbs_left > 0) begin
          for (int m = 0; m < NM; m++) begin
            if (vlane(m) !== 16'h0) report($sformatf("PRBS: valid lane %0d = %h", m, vlane(m)));
            for (int a = 0; a < P; a++) begin
              exp = word_of(prbs[m][a]);
              if (lane(m, a) !== exp) begin
                report($sformatf(
                       "PRBS strobe %0d: lane %0d.%0d = %h, expected %h",
                       prbs_checked,
                       m,
                       a,
                       lane(
                           m, a
                       ),
                       exp
                       ));
              end
              prbs[m][a] = advance(prbs[m][a]);
            end
          end
          check_common_training();
          prbs_checked++;
          prbs_left--;
        end
        if (s_mode == MON_LANEID) begin
          for (int m = 0; m < NM; m++) begin
            if (vlane(m) !== 16'h0) report($sformatf("LANEID: valid lane %0d = %h", m, vlane(m)));
            for (int a = 0; a < P; a++) begin
              if (lane(m, a) !== laneid(a)) begin
                report($sformatf("LANEID: lane %0d.%0d = %h", m, a, lane(m, a)));
              end
            end
          end
          check_common_training();
          laneid_checked++;
        end
        if (s_mode == MON_DATA) begin
          for (int m = 0; m < NM; m++) begin
            exp = dec_v[TX_STROBES] ? W_VALID_FIRST : W_VALID_IDLE;
            if (vlane(m) !== exp) begin
              report($sformatf("PAT_DATA: valid lane %0d = %h, expected %h", m, vlane(m), exp));
            end
            if (tlane(m) !== W_TRACK) report($sformatf("PAT_DATA: track lane %0d", m));
            for (int a = 0; a < P; a++) begin
              int i;
              i = log_of_phys[m][a];
              if (i < 0) begin
                exp = 16'h0;
                en_exp = 1'b0;
              end else begin
                exp = dec_v[TX_STROBES] ? stripe_word(rdi_t'(dec_d[TX_STROBES]), 0, m, i, NM, N) :
                    16'h0;
                if (s_scr_en) exp ^= word_of(scr[m][i]);
                en_exp = 1'b1;
              end
              if (lane(m, a) !== exp) begin
                report($sformatf(
                       "PAT_DATA %s: lane %0d.%0d = %h, expected %h (logical %0d)",
                       dec_v[TX_STROBES] ? "data" : "idle",
                       m,
                       a,
                       lane(
                           m, a
                       ),
                       exp,
                       i
                       ));
              end
              if (s_afe_tx_lane_en[m*P+a] !== en_exp) begin
                report($sformatf("PAT_DATA: lane enable %0d.%0d = %b", m, a, s_afe_tx_lane_en[m*P+a]
                       ));
              end
            end
          end
          if (dec_v[TX_STROBES]) data_checked++;
          else idle_checked++;
        end
        // Every LFSR advances at every strobe unless scr_init holds it at its seed.
        for (int m = 0; m < NM; m++) begin
          for (int i = 0; i < N; i++) begin
            scr[m][i] = s_scr_init ? seed(unsigned'(64 * m + i)) : advance(scr[m][i]);
          end
        end
        dec_v[2] = dec_v[1];
        dec_d[2] = dec_d[1];
        dec_v[1] = dec_v[0];
        dec_d[1] = dec_d[0];
      end
    end
  end

endmodule
