// fec_errors_bbdfe: symbol errors on the wire of a Baseband-DFE pair running F256 with FEC
// (FEC_CTRL.FEC_REQ on both dies), under random writes both ways (as wr_random_both).
//   1. Correctable: the channel model corrupts random data strobes toward both dies (knob
//      fec_err_ppm, FEC_ERR_SINGLE): one byte with a random nonzero value in each codeword of a
//      random nonempty subset, placed by the specification's striping and interleave. Every such
//      flit is corrected, so per receiving die p, over the phase: CNT_FEC_CORR_SYM rises by the
//      bytes the model corrupted toward p, CNT_FEC_CORR_FLIT by the strobes it corrupted,
//      CNT_FEC_UNCORR, CNT_CRC_ERR and CNT_NAK_TX of p and CNT_REPLAY of the partner stay.
//      FEC_THRESHOLD is set to 1: IRQ_STATUS.FEC_THRESHOLD (bit 12) must be set on both dies.
//   2. Beyond the code: two different bytes of one codeword in random data strobes
//      (FEC_ERR_DOUBLE), fewer of them, in rounds of writes until each direction has met at
//      least MIN_DOUBLES of them (at most MAX_DOUBLE_ROUNDS rounds; at least one is required).
//      Each such flit is flagged uncorrectable or miscorrected
//      and caught by the CRC: per p, CNT_CRC_ERR rises by the strobes corrupted toward p, and
//      CNT_FEC_UNCORR plus CNT_FEC_CORR_FLIT by the same number; the partner replays
//      (CNT_REPLAY rises when any was corrupted).
// In both phases the scoreboard checks that every write arrives once, whole and in order (nothing
// lost across the replays), and the FEC wire checker checks every transmitted flit.
class dnb_fec_errors_bbdfe_test extends dnb_wr_random_both_test;

  localparam reg_addr_t REG_FEC_CTRL = 16'h0800;
  localparam reg_addr_t REG_FEC_STATUS = 16'h0804;
  localparam reg_addr_t REG_FEC_THRESHOLD = 16'h0808;
  localparam int IRQ_FEC_THRESHOLD = 12;
  localparam int C_CRC_ERR = 2;
  localparam int C_NAK_TX = 3;
  localparam int C_REPLAY = 5;
  localparam int C_FEC_CORR_SYM = 21;
  localparam int C_FEC_CORR_FLIT = 22;
  localparam int C_FEC_UNCORR = 23;
  localparam int NUM_C = 24;
  localparam int MIN_DOUBLES = 2;  // double errors per direction that end phase 2 early
  localparam int MAX_DOUBLE_ROUNDS = 6;  // rounds of writes in phase 2 at most

  int single_ppm = 100000;  // plusarg +SINGLE_PPM
  int double_ppm = 2000;  // plusarg +DOUBLE_PPM
  int phase = 0;
  reg_data_t cnt0[NUM_DIES][NUM_C];
  reg_data_t cnt1[NUM_DIES][NUM_C];
  longint syms0[NUM_DIES];
  longint words0[NUM_DIES];
  longint doubles0[NUM_DIES];

  function new();
    super.new();
    void'($value$plusargs("SINGLE_PPM=%d", single_ppm));
    void'($value$plusargs("DOUBLE_PPM=%d", double_ppm));
  endfunction

  virtual function string name();
    return "fec_errors_bbdfe";
  endfunction

  virtual task program_die(dnb_die d);
    super.program_die(d);
    d.apb.write(REG_FEC_CTRL, 32'd1);
    d.apb.write(REG_FEC_THRESHOLD, 32'd1);
  endtask

  task snapshot(ref reg_data_t c[NUM_DIES][NUM_C]);
    foreach (die[d]) begin
      for (int i = 0; i < NUM_C; i++) read_counter(die[d], i, c[d][i]);
    end
  endtask

  function longint delta(int d, int i);
    return longint'(cnt1[d][i]) - longint'(cnt0[d][i]);
  endfunction

  function void expect_eq(int d, string what, longint got, longint exp);
    if (got != exp) begin
      fail($sformatf("phase %0d, die %s: %s %0d, expected %0d", phase, die[d].name, what, got, exp
           ));
    end else begin
      info($sformatf("phase %0d, die %s: %s %0d as expected", phase, die[d].name, what, got), 0);
    end
  endfunction

  // Double errors the channel model injected toward die p since phase 2 started.
  function longint doubles_since(int p);
    return die[p].afe_rx.fec_err_doubles - doubles0[p];
  endfunction

  // Start injection toward both dies (mode, rate) after taking the counters and the model's
  // observations.
  task start_phase(int mode, int ppm);
    snapshot(cnt0);
    foreach (die[d]) begin
      syms0[d] = die[d].afe_rx.fec_err_syms;
      words0[d] = die[d].afe_rx.fec_err_words;
      doubles0[d] = die[d].afe_rx.fec_err_doubles;
      die[d].afe_rx.fec_err_mode = mode;
      die[d].afe_rx.fec_err_ppm = ppm;
    end
  endtask

  // Stop injection, let every corrupted flit and its recovery pass, take the counters.
  task stop_phase();
    foreach (die[d]) die[d].afe_rx.fec_err_ppm = 0;
    die[DIE_A].wait_lclk(2000);
    snapshot(cnt1);
  endtask

  virtual task body();
    reg_data_t v;
    foreach (die[d]) begin
      die[d].apb.read(REG_FEC_STATUS, v);
      if (!v[0]) fail($sformatf("die %s: FEC not in use (FEC_STATUS 0x%08h)", die[d].name, v));
    end
    // Phase 1: correctable errors
    phase = 1;
    start_phase(die[DIE_A].afe_rx.FEC_ERR_SINGLE, single_ppm);
    super.body();
    stop_phase();
    foreach (die[p]) begin
      int o;
      longint words;
      o = (p == DIE_A) ? DIE_B : DIE_A;
      words = die[p].afe_rx.fec_err_words - words0[p];
      if (words < 20) fail($sformatf("only %0d corrupted flits toward die %s", words, die[p].name));
      expect_eq(p, "CNT_FEC_CORR_SYM", delta(p, C_FEC_CORR_SYM),
                die[p].afe_rx.fec_err_syms - syms0[p]);
      expect_eq(p, "CNT_FEC_CORR_FLIT", delta(p, C_FEC_CORR_FLIT), words);
      expect_eq(p, "CNT_FEC_UNCORR", delta(p, C_FEC_UNCORR), 0);
      expect_eq(p, "CNT_CRC_ERR", delta(p, C_CRC_ERR), 0);
      expect_eq(p, "CNT_NAK_TX", delta(p, C_NAK_TX), 0);
      expect_eq(o, "CNT_REPLAY", delta(o, C_REPLAY), 0);
      die[p].apb.read(REG_IRQ_STATUS, v);
      if (!v[IRQ_FEC_THRESHOLD]) begin
        fail($sformatf("die %s: IRQ_STATUS 0x%08h without FEC_THRESHOLD", die[p].name, v));
      end
    end
    // Phase 2: double errors in one codeword
    phase = 2;
    start_phase(die[DIE_A].afe_rx.FEC_ERR_DOUBLE, double_ppm);
    // The count of double errors per round of writes is random (a few at DOUBLE_PPM): rounds
    // continue until each direction has met MIN_DOUBLES, so every seed replays in both.
    for (int r = 0; r < MAX_DOUBLE_ROUNDS; r++) begin
      super.body();
      if (doubles_since(DIE_A) >= MIN_DOUBLES && doubles_since(DIE_B) >= MIN_DOUBLES) break;
    end
    stop_phase();
    foreach (die[p]) begin
      int o;
      longint doubles;
      o = (p == DIE_A) ? DIE_B : DIE_A;
      doubles = doubles_since(p);
      if (doubles < 1) fail($sformatf("no double error toward die %s", die[p].name));
      expect_eq(p, "CNT_CRC_ERR", delta(p, C_CRC_ERR), doubles);
      expect_eq(p, "CNT_FEC_UNCORR + CNT_FEC_CORR_FLIT", delta(p, C_FEC_UNCORR) + delta(
                p, C_FEC_CORR_FLIT), doubles);
      if (delta(o, C_REPLAY) < 1) begin
        fail($sformatf("die %s: no replay for %0d double errors", die[o].name, doubles));
      end
      info($sformatf(
           "die %s: %0d double errors: %0d flagged, %0d miscorrected, %0d replays",
           die[p].name,
           doubles,
           delta(
               p, C_FEC_UNCORR
           ),
           delta(
               p, C_FEC_CORR_FLIT
           ),
           delta(
               o, C_REPLAY
           )
           ), 0);
    end
    if (dnb_adapter_fec_sva_pkg::wire_errors != 0) begin
      fail($sformatf(
           "%0d flits with a wrong CRC or FEC parity", dnb_adapter_fec_sva_pkg::wire_errors));
    end
  endtask

endclass
