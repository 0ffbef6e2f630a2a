// dnb_lost_rsp_test_base: common part of the tests of a lost final response of an LTSM handshake
// (train_lost_rsp_rfctl, train_lost_rsp_retrain_rfctl, pm_lost_rsp). Chapter "Sideband
// controller", "Receive checks, queues and acceptance": a packet with a bad CRC is dropped and
// counted (CNT_SB_CRC_DROP, ERR_SB_CRC with the received header bits 15:0), and a dropped
// response is recovered by the resend of its request, answered again. Chapter "Link training
// state machine", rules H1 and H2: the die whose response was lost has completed the handshake
// and entered the next state; its partner resends the request after TMR_RESEND_TIMEOUT, and the
// die answers it there with the response again. The sideband channel model gives a bad CRC to
// the next packet of one TRAIN code sent by one die (add_sb_code_error) and counts the TRAIN
// packets per code. Codes and header bits are typed in from chapter "Sideband controller".
// check_lost() then expects, against the counts taken by snapshot() before the handshake: one
// packet dropped at the receiving die and none at the other, the request sent twice by the
// receiving die (first send and one resend) and the response twice by the other (the lost one and
// the answer to the resend), the other direction of the handshake once each way, the receiving
// die's first error ERR_SB_CRC with the response's header, at the other die no error or only the
// one the test names, no message counted stale (where the test asks: the LTSM discards none; the
// adapter may, see train_lost_rsp_rfctl), no TRAIN_ERROR or LINK_DOWN interrupt and no SLVERR for
// link loss.
virtual class dnb_lost_rsp_test_base extends dnb_case_test_base;

  // TRAIN codes (chapter "Sideband controller", message set)
  localparam logic [7:0] SB_LINKINIT_REQ = 8'h68;
  localparam logic [7:0] SB_LINKINIT_RSP = 8'h69;
  localparam logic [7:0] SB_PM_REQ = 8'h70;
  localparam logic [7:0] SB_PM_RSP = 8'h71;
  localparam int CNT_SB_STALE_IDX = 9;
  localparam int CNT_RETRAIN_IDX = 13;

  // Counts at snapshot(), per die (0 before the first training)
  longint crc_drop0[NUM_DIES] = '{default: 0};
  longint stale0[NUM_DIES] = '{default: 0};
  longint slverr0[NUM_DIES] = '{default: 0};
  longint retrain0[NUM_DIES] = '{default: 0};
  longint req0[NUM_DIES] = '{default: 0};
  longint rsp0[NUM_DIES] = '{default: 0};
  int applied0[NUM_DIES] = '{default: 0};
  logic [7:0] req_code = SB_LINKINIT_REQ;
  logic [7:0] rsp_code = SB_LINKINIT_RSP;

  // Received header bits 11:0 of a TRAIN message without data: {code, has_data 0, class 0}.
  function logic [11:0] train_hdr(logic [7:0] code);
    return {code, 4'h0};
  endfunction

  // Fail unless both dies have the configuration the test was written for (RF-control; a
  // Baseband-DFE variant overrides pair_cfg and pair_name).
  virtual function dnb_pkg::cfg_t pair_cfg();
    return dnb_pkg::CFG_RF_CONTROL;
  endfunction

  virtual function string pair_name();
    return "RF-control";
  endfunction

  function void need_pair();
    if (die[DIE_A].cfg != pair_cfg() || die[DIE_B].cfg != pair_cfg()) begin
      fail({"this test needs two ", pair_name(), " dies; build it with that configuration"});
    end
  endfunction

  // The next response of code rsp sent by die d gets a bad CRC on the wire.
  function void arm_lost(int d, logic [7:0] rsp);
    if (!die[d].afe_tx.add_sb_code_error(0, SB_TRAIN, rsp, 0)) fail("sideband error table full");
    info($sformatf("die %s: its next TRAIN message 0x%02h gets a bad CRC", die[d].name, rsp), 0);
  endfunction

  // Counts before the handshake of request code req and response code rsp.
  task snapshot(logic [7:0] req, logic [7:0] rsp);
    req_code = req;
    rsp_code = rsp;
    foreach (die[d]) begin
      read_counter(d, CNT_SB_CRC_DROP, crc_drop0[d]);
      read_counter(d, CNT_SB_STALE_IDX, stale0[d]);
      read_counter(d, CNT_LINKDOWN_SLVERR, slverr0[d]);
      read_counter(d, CNT_RETRAIN_IDX, retrain0[d]);
      req0[d] = die[d].afe_tx.sb_train_code_pkts[0][req];
      rsp0[d] = die[d].afe_tx.sb_train_code_pkts[0][rsp];
      applied0[d] = die[d].afe_tx.sb_pkt_errors[die[d].afe_tx.SB_PKT_CRC];
    end
  endtask

  // A count of die d against its expected increase.
  function void expect_rise(int d, string count_name, longint was, longint now, longint rise,
                            string what);
    if (now - was != rise) begin
      fail(
          $sformatf(
          "die %s: %s: %s rose by %0d, expected %0d", die[d].name, what, count_name, now - was, rise
          ));
    end
  endfunction

  // The checks of the header, with sender the die whose response was lost. check_stale: no
  // message counted stale on either die; sender_ferr: the one error code the sender may have
  // captured first (-1: none).
  task check_lost(int sender, string what, bit check_stale = 1'b1, int sender_ferr = -1);
    int rx;
    longint v;
    reg_data_t ctx;
    rx = (sender == DIE_A) ? DIE_B : DIE_A;
    foreach (die[d]) begin
      expect_irq(d, IRQ_TRAIN_ERROR, 1'b0, {what, ": TRAIN_ERROR"});
      read_counter(d, CNT_SB_CRC_DROP, v);
      expect_rise(d, "CNT_SB_CRC_DROP", crc_drop0[d], v, (d == rx) ? 1 : 0, what);
      read_counter(d, CNT_SB_STALE_IDX, v);
      if (check_stale) expect_rise(d, "CNT_SB_STALE", stale0[d], v, 0, what);
      read_counter(d, CNT_LINKDOWN_SLVERR, v);
      expect_rise(d, "CNT_LINKDOWN_SLVERR", slverr0[d], v, 0, what);
      expect_rise(d, "bad-CRC packets sent", longint'(applied0[d]),
                  longint'(die[d].afe_tx.sb_pkt_errors[die[d].afe_tx.SB_PKT_CRC]),
                  (d == sender) ? 1 : 0, what);
      expect_rise(d, $sformatf("TRAIN 0x%02h sent", req_code), req0[d],
                  die[d].afe_tx.sb_train_code_pkts[0][req_code], (d == rx) ? 2 : 1, what);
      expect_rise(d, $sformatf("TRAIN 0x%02h sent", rsp_code), rsp0[d],
                  die[d].afe_tx.sb_train_code_pkts[0][rsp_code], (d == sender) ? 2 : 1, what);
    end
    expect_ferr(rx, ERR_SB_CRC_CODE, what, ctx);
    if (ctx[11:0] != train_hdr(rsp_code)) begin
      fail($sformatf(
           "die %s: %s: ERR_SB_CRC header 0x%03h, expected 0x%03h",
           die[rx].name,
           what,
           ctx[11:0],
           train_hdr(
               rsp_code
           )
           ));
    end
    if (sender_ferr < 0) begin
      expect_no_ferr(sender, what);
    end else begin
      reg_data_t st;
      die[sender].apb.read(REG_FERR_STATUS, st);
      if (st[FERR_STATUS_VALID]) expect_ferr(sender, sender_ferr, what, ctx);
    end
    expect_no_link_down(what);
    info($sformatf(
         "%s: die %s sent 0x%02h twice, die %s answered with 0x%02h twice",
         what,
         die[rx].name,
         req_code,
         die[sender].name,
         rsp_code
         ), 0);
  endtask

endclass
