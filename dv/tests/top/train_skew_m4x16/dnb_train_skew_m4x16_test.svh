// train_skew_m4x16: multi-module alignment with a different skew per module, up to the deskew
// limit, on a pair of four 16-lane modules (test configuration dnb_tb_cfgs_pkg::cfg_m4x16,
// 16-word deskew FIFOs: Dlim = 12 words, chapter "Logical PHY"). Toward each die every module
// has its own delay in link-clock cycles (a whole word each at 8 GT/s; toward die A 3, 0, 6, 1,
// toward die B 0, 4, 1, 7) and every data, spare, valid and track lane of module m a random bit
// skew on top, so that every lane arrives within the limit of the pair test of the logical PHY:
// 16 * (Dlim - 1) + 15 = 191 bits between the earliest and the latest lane of the link, one lane
// of the earliest module at 0 and one of the latest module at 191. Expected: training at 8 GT/s,
// full width on all four modules, F256, nothing repaired, no reversal; then random AXI4 writes in
// both directions pass the scoreboard (byte-to-lane striping and de-striping across the four
// modules after the alignment).
class dnb_train_skew_m4x16_test extends dnb_train_test_base;

  int delay_to[NUM_DIES][4] = '{'{3, 0, 6, 1}, '{0, 4, 1, 7}};

  function new();
    inject_skew = 1'b0;
  endfunction

  virtual function string name();
    return "train_skew_m4x16";
  endfunction

  virtual task inject();
    need_pair(dnb_tb_cfgs_pkg::cfg_m4x16(), dnb_tb_cfgs_pkg::cfg_m4x16(),
              "two dies of four 16-lane modules (dv/tb/tb_m4x16.f)");
    foreach (die[i]) begin
      afe_vif_t rx;
      int limit_ui;
      int first;
      int last;
      int p;
      rx = die[i].afe_rx;
      p = rx.phys_lanes;
      limit_ui = 16 * (deskew_limit_words(die[i].cfg) - 1) + 15;
      first = 0;
      last = 0;
      for (int m = 0; m < rx.num_modules; m++) begin
        int room;
        rx.module_delay_cycles[m] = delay_to[i][m];
        if (delay_to[i][m] < delay_to[i][first]) first = m;
        if (delay_to[i][m] > delay_to[i][last]) last = m;
        room = limit_ui - 16 * delay_to[i][m];
        for (int a = 0; a < p; a++) begin
          rx.skew_ui[rx.data_lane(m, a)] = int'($urandom_range(unsigned'(room), 0));
        end
        rx.skew_ui[rx.valid_lane(m)] = int'($urandom_range(unsigned'(room), 0));
        rx.skew_ui[rx.track_lane(m)] = int'($urandom_range(unsigned'(room), 0));
      end
      // The two ends of the range: a lane of the earliest module without skew, a lane of the
      // latest module at the limit.
      rx.skew_ui[rx.data_lane(first, int'($urandom_range(unsigned'(p-1), 0)))] = 0;
      rx.skew_ui[rx.data_lane(last, int'($urandom_range(unsigned'(p-1), 0)))] = limit_ui -
          16 * delay_to[i][last];
      info($sformatf(
           "toward die %s: module delays %0d %0d %0d %0d cycles, lane skew up to %0d bits in all",
           die[i].name,
           delay_to[i][0],
           delay_to[i][1],
           delay_to[i][2],
           delay_to[i][3],
           limit_ui
           ), 0);
    end
  endtask

endclass
