// train_eq_presets_rfctl: equalization presets from the registers reach the front end per rate.
// Each die's EQ_PRESET_M0 is written with random presets for 2 and 4 GT/s (transmit and receive),
// and the channel model is told the presets each direction needs at each rate (the transmitting
// die's TX_GT<r> and the receiving die's RX_GT<r>); while a preset is wrong for the rate the PLL
// runs at, every lane of the direction gets 10 % bit errors. The LTSM drives the 2 GT/s presets
// from MBINIT.CAL and those of 4 GT/s from the entry of MBTRAIN.DATATRAIN after the speed change,
// so the pair trains without repair or degrade to 4 GT/s, full width; in ACTIVE both presets of
// each direction equal the 4 GT/s register fields, no word of ACTIVE is sent with a wrong preset,
// and random AXI4 writes pass the scoreboard.
class dnb_train_eq_presets_rfctl_test extends dnb_train_test_base;

  logic [3:0] tx_preset[NUM_DIES][3];
  logic [3:0] rx_preset[NUM_DIES][3];

  virtual function string name();
    return "train_eq_presets_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    foreach (die[i]) begin
      for (int r = 0; r < 3; r++) begin
        tx_preset[i][r] = 4'($urandom_range(15, 1));
        rx_preset[i][r] = 4'($urandom_range(15, 1));
      end
    end
    // Direction i to its partner: the transmitter's TX preset and the receiver's RX preset.
    foreach (die[i]) begin
      int p;
      p = 1 - i;
      die[i].afe_tx.eq_check = 1'b1;
      for (int r = 0; r < 3; r++) begin
        die[i].afe_tx.eq_tx_required[0][r] = tx_preset[i][r];
        die[i].afe_tx.eq_rx_required[0][r] = rx_preset[p][r];
      end
    end
  endtask

  virtual task program_die(dnb_die d);
    super.program_die(d);
    d.apb.write(REG_EQ_PRESET_M0, {
                4'h0,
                rx_preset[d.idx][2],
                rx_preset[d.idx][1],
                rx_preset[d.idx][0],
                4'h0,
                tx_preset[d.idx][2],
                tx_preset[d.idx][1],
                tx_preset[d.idx][0]
                });
  endtask

  virtual task body();
    longint bad[NUM_DIES];
    foreach (die[i]) begin
      int p;
      p = 1 - i;
      if (die[i].afe_tx.tx_eq_preset[0] != tx_preset[i][exp_rate] ||
          die[i].afe_tx.rx_eq_preset[0] != rx_preset[p][exp_rate]) begin
        fail($sformatf(
             "direction %s to partner: presets TX %0h RX %0h in ACTIVE, expected %0h and %0h",
             die[i].name,
             die[i].afe_tx.tx_eq_preset[0],
             die[i].afe_tx.rx_eq_preset[0],
             tx_preset[i][exp_rate],
             rx_preset[p][exp_rate]
             ));
      end
      if (die[i].afe_tx.eq_tx_changes[0] < 2 || die[i].afe_tx.eq_rx_changes[0] < 2) begin
        fail($sformatf(
             "direction %s: presets changed %0d and %0d times, expected at least 2",
             die[i].name,
             die[i].afe_tx.eq_tx_changes[0],
             die[i].afe_tx.eq_rx_changes[0]
             ));
      end
      bad[i] = die[i].afe_tx.eq_bad_words[0];
    end
    super.body();
    foreach (die[i]) begin
      if (die[i].afe_tx.eq_bad_words[0] != bad[i]) begin
        fail($sformatf("direction %s: words with a wrong preset in ACTIVE", die[i].name));
      end
    end
  endtask

endclass
