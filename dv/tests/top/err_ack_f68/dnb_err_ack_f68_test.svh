// err_ack_f68: two more directed corruptions under random writes in both directions, RF-control
// pair, F68 (err_ack_f256 runs them in F256 on Baseband-DFE), with the helpers of
// err_directed_f68. Rules of the chapter "Die-to-die adapter" (TF3, TF4, TR3 to TR7, TR9):
//   1. A flit that carries an ack is lost (TMR_NAK 100,000, TMR_REPLAY 3,000): one data word
//      toward A is corrupted while B's flits toward A carry B's acks of A's flits (under traffic
//      toward B every F256 flit and nearly every F68 flit does). A naks it and B replays; acks are
//      cumulative, so the next good flit from B acknowledges what the lost ack did. Expected: A 1
//      CRC error and 1 nak sent, no nak received and no replay (its replay timer never fires); B
//      1 nak received and at most 1 replay; no escalation.
//   2. A nak arrives during a replay (TMR_NAK 20, TMR_REPLAY 100,000, TMR_ESCALATION_LIMIT 32):
//      one data word toward B is corrupted; B naks it, and its nak timer, shorter than the round
//      trip of nak and replay, sends the nak again while A replays. Each valid nak with flits
//      outstanding restarts the replay from una (TR5). Expected: B 1 CRC error and at least 2 naks
//      sent; A receives every one of them and starts one replay per nak; at least one of A's
//      replays started while a replay was running (counted by the retry engine's bound checker);
//      no escalation.
// The scoreboard checks that every write arrives once and in order across the replays.
class dnb_err_ack_f68_test extends dnb_err_directed_f68_test;

  localparam reg_addr_t REG_TMR_ESCALATION_LIMIT = 16'h014C;
  localparam int CAUSE_NAK = 0;
  localparam int DEFAULT_ESCALATION_LIMIT = 4;

  function new();
    super.new();
    test_name = "err_ack_f68";
  endfunction

  task case_ack_lost();
    string c;
    bit on_data;
    int attempts;
    c = "flit carrying an ack lost";
    attempts = 0;
    set_timers(100_000, 3000);
    die[DIE_A].wait_lclk(500);
    do begin
      snapshot_before();
      corrupt_word(DIE_A, on_data);
      attempts++;
      if (!on_data && attempts >= MAX_ATTEMPTS) begin
        fail($sformatf("%s: %0d word errors toward A met no data strobe", c, attempts));
      end
      snapshot_after(c);
    end while (!on_data);
    expect_chg(c, DIE_A, C_CRC_ERR, 1, 1, "CNT_CRC_ERR");
    expect_chg(c, DIE_A, C_NAK_TX, 1, 1, "CNT_NAK_TX");
    expect_chg(c, DIE_A, C_NAK_RX, 0, 0, "CNT_NAK_RX");
    expect_chg(c, DIE_A, C_REPLAY, 0, 0, "CNT_REPLAY");
    expect_chg(c, DIE_B, C_NAK_RX, 1, 1, "CNT_NAK_RX");
    expect_chg(c, DIE_B, C_REPLAY, 0, 1, "CNT_REPLAY");
    expect_chg(c, DIE_B, C_CRC_ERR, 0, 0, "CNT_CRC_ERR");
  endtask

  task case_nak_in_replay();
    string c;
    bit on_data;
    longint running0;
    longint running;
    int attempts;
    c = "nak during a replay";
    attempts = 0;
    foreach (die[d]) die[d].apb.write(REG_TMR_ESCALATION_LIMIT, reg_data_t'(32));
    set_timers(20, 100_000);
    die[DIE_A].wait_lclk(500);
    do begin
      snapshot_before();
      running0 = dnb_adapter_sva_pkg::replays_running[DIE_A][CAUSE_NAK];
      corrupt_word(DIE_B, on_data);
      attempts++;
      if (!on_data && attempts >= MAX_ATTEMPTS) begin
        fail($sformatf("%s: %0d word errors toward B met no data strobe", c, attempts));
      end
      snapshot_after(c);
    end while (!on_data);
    running = dnb_adapter_sva_pkg::replays_running[DIE_A][CAUSE_NAK] - running0;
    info($sformatf("%s: %0d of die A's replays restarted a running one", c, running), 0);
    expect_chg(c, DIE_B, C_CRC_ERR, 1, 1, "CNT_CRC_ERR");
    expect_chg(c, DIE_B, C_NAK_TX, 2, 1000, "CNT_NAK_TX");
    expect_chg(c, DIE_A, C_NAK_RX, chg(DIE_B, C_NAK_TX), chg(DIE_B, C_NAK_TX), "CNT_NAK_RX");
    expect_chg(c, DIE_A, C_REPLAY, chg(DIE_A, C_NAK_RX), chg(DIE_A, C_NAK_RX), "CNT_REPLAY");
    expect_chg(c, DIE_A, C_CRC_ERR, 0, 0, "CNT_CRC_ERR");
    if (running < 1) fail($sformatf("%s: no nak reached die A during a replay", c));
    set_timers(256, 1024);
    foreach (die[d]) begin
      die[d].apb.write(REG_TMR_ESCALATION_LIMIT, reg_data_t'(DEFAULT_ESCALATION_LIMIT));
    end
  endtask

  virtual task during_traffic();
    die[DIE_A].wait_lclk(1000);
    case_ack_lost();
    case_nak_in_replay();
    if (mst[DIE_A].pending() == 0 || mst[DIE_B].pending() == 0) begin
      fail("the traffic ended before the cases did");
    end
  endtask

endclass
