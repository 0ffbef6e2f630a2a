// train_lane_ber_rfctl: training of an RF-control pair with a 4 % word error rate on one data lane
// toward die A (lane 6 of module 0: one random bit flipped in 4 % of its words, ALIGN markers
// included), TRAIN_CFG.LANE_ERR_LIMIT of die A at LANE_ERR_LIMIT. The limit is under the 32 words
// of a lane ID compare at 2 GT/s (so no lane passes as mirrored) and far over the PRBS error words
// of the lane in a compare (64 words at 4 GT/s; each bit error makes at most 3 error words, and
// 10 bit errors in 64 words have a probability under 1e-4). Expected (chapter "Logical PHY", "Bit
// alignment", lock rule): the lane bit-locks and deskews in every alignment whatever its markers'
// errors, passes every compare and is never repaired: full width, 4 GT/s, F68, no repair on
// either die. After link-up: the channel injected errors on the lane during training, and die A's
// error counter of that lane (the last compare, MBTRAIN.DATATRAIN) is at most the limit; then the
// errors stop and random AXI4 writes pass the scoreboard in both directions.
// With an earlier lock rule (two whole MARK, SPACE pairs at one offset, and a position-1 word
// only where the pair arrived) seeds 5, 6 and 9 of the twelve failed: the lane missed its record
// in an alignment and die A repaired it (LANE_REPAIR.M0 = 1, REPAIR_MAP_M0 entry 0 = lane 6).
// Without the runs of neighbouring offsets and the words one bit away from a marker, seed 5
// still failed: in die A's second MBTRAIN.DATATRAIN alignment the lane's first ALIGN_MARK had its
// last bit flipped (ALIGN_SPACE at offsets 9 and 10, true offset 10) and the next two ALIGN_MARK
// words were corrupted too, so the lane counted two words when the window closed. CI runs seeds
// 1 and 5 (test.cfg), seed 5 for that case.
class dnb_train_lane_ber_rfctl_test extends dnb_train_test_base;

  localparam int BER_LANE = 6;
  localparam int WORD_ERR_PPM = 40_000;  // 4 % of the lane's words
  localparam int LANE_ERR_LIMIT = 28;
  localparam reg_addr_t R_LANE_SEL = 16'h0480;
  localparam reg_addr_t R_LANE_ERR = 16'h0484;

  protected int lane;
  protected int errs0;

  virtual function string name();
    return "train_lane_ber_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    lane = die[DIE_A].afe_rx.data_lane(0, BER_LANE);
    errs0 = die[DIE_A].afe_rx.bit_errors;
    die[DIE_A].afe_rx.err_ppm[lane] = WORD_ERR_PPM;
    num_writes = 30;
  endtask

  virtual task program_die(dnb_die d);
    super.program_die(d);
    if (d.idx == DIE_A) d.apb.write(REG_TRAIN_CFG, reg_data_t'(LANE_ERR_LIMIT));
  endtask

  virtual task body();
    reg_data_t v;
    int injected;
    injected = die[DIE_A].afe_rx.bit_errors - errs0;
    info($sformatf("%0d bit errors injected toward die A during training", injected), 0);
    if (injected == 0) fail("no bit error injected on the lane during training");
    die[DIE_A].apb.write(R_LANE_SEL, 32'(unsigned'(BER_LANE)));
    die[DIE_A].apb.read(R_LANE_ERR, v);
    info($sformatf("die A: lane %0d error counter %0d (limit %0d)", BER_LANE, v, LANE_ERR_LIMIT),
         0);
    if (int'(v) > LANE_ERR_LIMIT) begin
      fail($sformatf(
           "die A: lane %0d error counter %0d over the limit %0d: the test's premise does not hold",
           BER_LANE,
           v,
           LANE_ERR_LIMIT
           ));
    end
    // The lane carries data from here on: stop its errors before the traffic.
    die[DIE_A].afe_rx.err_ppm[lane] = 0;
    super.body();
  endtask

endclass
