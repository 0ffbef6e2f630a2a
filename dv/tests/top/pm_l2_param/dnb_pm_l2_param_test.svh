// pm_l2_param: LM_PARAM_REQ arriving in L2.WAKE (chapter "Die-to-die adapter", transition table row
// "L2.WAKE, L2's ACTIVE handshake: receive LM_PARAM_REQ (the partner lost its state)", and the
// acceptance table, where L2.WAKE expects it), RF-control pair. Both dies enter L2 (asked by die
// A); die A leaves it (PM_REQ = 0), and while die A is in L2.WAKE with its mainband training, the
// sideband channel model delivers to die A a copy of the LM_PARAM_REQ die B sent at bring-up (as
// captured on the wire, with the attempt field of die B's latest sideband packet and the CRC-16
// computed by the test), as a partner that lost its state sends it. The rows say: die A takes the
// link down without LM_LINKERROR and reports no error, then runs the parameter exchange; its
// LM_PARAM_REQ reaches die B in L2.WAKE or L2's ACTIVE handshake, which takes die B through the
// same row. Checks: the injected packet went out; IRQ_STATUS.LINK_DOWN then LINK_UP on both dies;
// no LM_LINKERROR on the sideband in either direction; no error captured on either die but
// ERR_SB_STALE (see below); no TRAIN_ERROR interrupt; at least one more LM_PARAM_REQ from each die
// after the injection; both ACTIVE with LINK_PARAMS as at bring-up; writes before and after,
// checked by the scoreboard (nothing was outstanding when the link went down).
class dnb_pm_l2_param_test extends dnb_case_test_base;

  localparam int SB_PKT_BYTES = 20;  // a sideband packet with data (chapter "Sideband controller")
  longint pm_timeout = 60_000;

  virtual function string name();
    return "pm_l2_param";
  endfunction

  virtual task body();
    reg_data_t params_up[NUM_DIES];
    reg_data_t v;
    logic [7:0] pkt[SB_PKT_BYTES];
    logic [7:0] bytes[];
    logic [15:0] crc;
    longint lm_err0[NUM_DIES];
    longint param0[NUM_DIES];
    int lsm;
    int ltsm;
    bit up;
    longint deadline;
    afe_vif_t to_a;
    to_a = die[DIE_A].afe_rx;
    foreach (die[d]) die[d].apb.read(REG_LINK_PARAMS, params_up[d]);
    if (!to_a.sb_param_req_seen[0])
      fail("no LM_PARAM_REQ of die B seen on the sideband at bring-up");
    traffic(20, 20);
    set_pm_req(DIE_A, PM_L2);
    wait_pm_settled(PM_L2, pm_timeout, "L2 asked by A");
    foreach (die[d]) begin
      expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
      die[d].apb.write(REG_IRQ_STATUS, (32'(1'b1) << IRQ_CAUSES) - 1);
      clear_ferr(d);
      lm_err0[d] = die[d].afe_tx.sb_lm_code_pkts[0][LM_LINKERROR];
      param0[d]  = die[d].afe_tx.sb_lm_code_pkts[0][LM_PARAM_REQ];
    end
    // Nothing is outstanding; the link goes down and comes back.
    model.set_link_view(dnb_ref_model::LINK_CHANGING);
    model.link_lost();
    set_pm_req(DIE_A, PM_NONE);
    // Die A in L2.WAKE: LSM still L2, the LTSM training the mainband (left L2).
    deadline = die[DIE_A].cycles() + 20_000;
    forever begin
      read_lsm(DIE_A, lsm, ltsm, up);
      if (lsm == LSM_L2 && ltsm != LTSM_L2 && up) break;
      if (die[DIE_A].cycles() > deadline || lsm != LSM_L2) begin
        dump_status(die[DIE_A]);
        fail($sformatf("die A: not seen in L2.WAKE (LSM %0d, LTSM %0d)", lsm, ltsm));
      end
      die[DIE_A].wait_lclk(10);
    end
    info($sformatf("die A in L2.WAKE, LTSM %0d, at cycle %0d", ltsm, die[DIE_A].cycles()), 0);
    // Die B's LM_PARAM_REQ of bring-up, with the attempt of die B's latest packet (header bits
    // 19:12: bytes 3 and 4 of the packet) and the CRC over header and data (bytes 2 to 17).
    pkt = to_a.sb_param_req_bytes[0];
    pkt[3][7:4] = to_a.sb_last_attempt[0][3:0];
    pkt[4][3:0] = to_a.sb_last_attempt[0][7:4];
    bytes = new[SB_PKT_BYTES];
    foreach (bytes[i]) bytes[i] = pkt[i];
    crc = sb_crc16(bytes, 2, 16);
    pkt[18] = crc[15:8];
    pkt[19] = crc[7:0];
    to_a.inject_sb_bytes(0, pkt, SB_PKT_BYTES);
    deadline = die[DIE_A].cycles() + 2_000;
    while (to_a.sb_injected == 0) begin
      if (die[DIE_A].cycles() > deadline) fail("the LM_PARAM_REQ was not injected");
      die[DIE_A].wait_lclk(10);
    end
    info($sformatf(
         "LM_PARAM_REQ injected toward die A at cycle %0d (attempt %0d)",
         die[DIE_A].cycles(),
         to_a.sb_last_attempt[0]
         ), 0);
    // Both dies go down (LINK_DOWN) and up again.
    foreach (die[d]) begin
      deadline = die[DIE_A].cycles() + 40_000;
      forever begin
        die[d].apb.read(REG_IRQ_STATUS, v);
        if (v[IRQ_LINK_DOWN] && v[IRQ_LINK_UP]) break;
        if (die[DIE_A].cycles() > deadline) begin
          dump_status(die[d]);
          fail($sformatf(
               "die %s: IRQ_STATUS 0x%03h: link not down and up again after the LM_PARAM_REQ",
               die[d].name,
               v
               ));
        end
        die[DIE_A].wait_lclk(50);
      end
    end
    foreach (die[d]) wait_link_status(die[d], 1'b1, cfg.link_up_timeout);
    wait_both_lsm(LSM_ACTIVE, 20_000, "after the parameter exchange");
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
    foreach (die[d]) begin
      reg_data_t p;
      if (die[d].afe_tx.sb_lm_code_pkts[0][LM_LINKERROR] != lm_err0[d]) begin
        fail($sformatf("die %s sent LM_LINKERROR", die[d].name));
      end
      if (die[d].afe_tx.sb_lm_code_pkts[0][LM_PARAM_REQ] == param0[d]) begin
        fail($sformatf("die %s sent no LM_PARAM_REQ after the injected one", die[d].name));
      end
      // No error is reported for the partner's restart. Stale messages are allowed (counted in
      // CNT_SB_STALE, ERR_SB_STALE): a link-management message of the L2 exit still on its way
      // (LM_WAKE_RSP, LM_ACTIVE_REQ) reaches a die already in RESET, and die B, whose state was
      // not lost, also sends LM_PARAM_REQ, so die A answers twice.
      die[d].apb.read(REG_FERR_STATUS, v);
      if (v[FERR_STATUS_VALID]) begin
        reg_data_t code;
        die[d].apb.read(REG_FERR_CODE, code);
        if (int'(code[ERR_CODE_BITS-1:0]) != ERR_SB_STALE_CODE) begin
          fail($sformatf(
               "die %s: error 0x%02h captured after the partner's LM_PARAM_REQ",
               die[d].name,
               code[ERR_CODE_BITS-1:0]
               ));
        end
        info($sformatf("die %s: ERR_SB_STALE captured", die[d].name), 0);
      end
      expect_irq(d, IRQ_TRAIN_ERROR, 1'b0, "TRAIN_ERROR");
      die[d].apb.read(REG_LINK_PARAMS, p);
      if (p != params_up[d]) begin
        fail($sformatf(
             "die %s: LINK_PARAMS 0x%08h after the exchange, 0x%08h at bring-up",
             die[d].name,
             p,
             params_up[d]
             ));
      end
    end
    traffic(30, 30);
  endtask

endclass
