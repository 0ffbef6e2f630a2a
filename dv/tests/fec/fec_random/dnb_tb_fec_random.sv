// dnb_tb_fec_random: unit test of dnb_fec_enc and dnb_fec_dec against dnb_fec_ref_pkg.
//
// Phases: reset; every single-symbol error at every symbol of every codeword (random values),
// back to back; random flits at one per cycle (clean, one error per codeword, a double error in
// one codeword, random multi-codeword patterns of up to three errors per codeword, random
// bytes); random gaps; a reset in the middle of traffic; the encoder stalled (advance low) and
// flushed at random; a drain. A cycle model of the two pipelines (encoder out two advancing
// cycles after in, flush empties it, decoder five cycles, reset clears the valid bits) predicts
// every output; expected flits and flags come from the reference model. The test also requires
// that every single error was corrected back to the codeword, that double errors were never taken
// for clean flits and were flagged in the proportion the specification works out, and that the
// full-rate phase moved one flit per cycle through each unit.
module dnb_tb_fec_random;
  import dnb_fec_ref_pkg::*;

  localparam int ENC_LAT = 2;
  localparam int DEC_LAT = 5;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 20;

  // Stimulus kinds of decoder flits.
  typedef enum int {
    K_CLEAN = 0,
    K_SINGLE = 1,
    K_ONE_PER_CW = 2,
    K_DOUBLE = 3,
    K_MULTI = 4,
    K_NOISE = 5
  } kind_e;

  typedef struct {
    logic    v;
    flit_b_t flit;
  } enc_exp_t;

  typedef struct {
    logic    v;
    dec_t    d;
    kind_e   kind;
    int      cw;
    flit_b_t clean;
  } dec_exp_t;

  logic                 clk;
  logic                 rst_n;
  logic                 e_iv;
  logic                 e_adv;
  logic                 e_flush;
  logic        [2047:0] e_if;
  logic                 e_ov;
  logic        [2047:0] e_of;
  logic                 d_iv;
  logic        [2047:0] d_if;
  logic                 d_ov;
  logic        [2047:0] d_of;
  logic        [   3:0] d_corr;
  logic        [   3:0] d_uncw;
  logic                 d_unc;
  logic        [   2:0] d_cnt;

  enc_exp_t             enc_pipe         [ENC_LAT];
  dec_exp_t             dec_pipe         [DEC_LAT];
  enc_exp_t             e_next;
  dec_exp_t             d_next;
  int unsigned          valid_pct;
  int unsigned          adv_pct;
  int unsigned          flush_permille;
  int unsigned          enc_stalls;
  int unsigned          enc_flushes;
  bit                   directed;
  int                   dir_idx;
  int unsigned          cycle;
  int unsigned          errors;
  int unsigned          enc_checked;
  int unsigned          dec_checked;
  int unsigned          singles_fixed;
  int unsigned          doubles;
  int unsigned          doubles_flagged;
  int unsigned          doubles_miscorr;
  int unsigned          multi_seen;
  int unsigned          full_rate_cycles;
  bit                   count_full;
  // Set by the first rising edge in reset: before it the DUT's flops hold no defined value.
  bit                   reset_seen;

  dnb_fec_enc u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (e_adv),
      .flush    (e_flush),
      .in_valid (e_iv),
      .in_flit  (e_if),
      .out_valid(e_ov),
      .out_flit (e_of)
  );

  dnb_fec_dec u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (d_iv),
      .in_flit          (d_if),
      .out_valid        (d_ov),
      .out_flit         (d_of),
      .out_corrected    (d_corr),
      .out_uncorr_cw    (d_uncw),
      .out_uncorrectable(d_unc),
      .out_corr_count   (d_cnt)
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "dnb_tb_fec_random failed");
  endtask

  function automatic void report(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("TEST FAILED: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic flit_b_t rand_flit();
    flit_b_t f;
    for (int b = 0; b < 256; b++) f[b] = 8'($urandom);
    return f;
  endfunction

  function automatic logic [7:0] rand_err();
    return 8'($urandom_range(255, 1));
  endfunction

  // Adds nerr errors at distinct random symbols of codeword k.
  function automatic flit_b_t add_errors(input flit_b_t f, input int k, input int nerr);
    int used[$];
    int n;
    for (int e = 0; e < nerr; e++) begin
      do n = int'($urandom_range(63)); while (n inside {used});
      used.push_back(n);
      f[dnb_fec_ref::byte_of(k, n)] ^= rand_err();
    end
    return f;
  endfunction

  // Next decoder stimulus: directed single errors in order, else a random kind.
  function automatic dec_exp_t make_dec();
    dec_exp_t x;
    flit_b_t  f;
    x.v     = 1'b1;
    x.clean = dnb_fec_ref::encode(rand_flit());
    x.cw    = -1;
    f       = x.clean;
    if (directed) begin
      x.kind = K_SINGLE;
      x.cw   = dir_idx / 64;
      f[dnb_fec_ref::byte_of(x.cw, dir_idx%64)] ^= rand_err();
    end else begin
      x.kind = kind_e'($urandom_range(5));
      case (x.kind)
        K_SINGLE: begin
          x.cw = int'($urandom_range(3));
          f = add_errors(f, x.cw, 1);
        end
        K_ONE_PER_CW: for (int k = 0; k < 4; k++) f = add_errors(f, k, 1);
        K_DOUBLE: begin
          x.cw = int'($urandom_range(3));
          f = add_errors(f, x.cw, 2);
        end
        K_MULTI: for (int k = 0; k < 4; k++) f = add_errors(f, k, int'($urandom_range(3)));
        K_NOISE: f = rand_flit();
        K_CLEAN: ;
        default: ;
      endcase
    end
    x.d  = dnb_fec_ref::decode(f);
    d_if = f;
    return x;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

  // Stimulus, changed after each rising edge.
  always @(negedge clk) begin
    e_adv   = ($urandom_range(99) < adv_pct);
    e_flush = ($urandom_range(999) < flush_permille);
    if ($urandom_range(99) < valid_pct && rst_n) begin
      e_iv   = 1'b1;
      e_if   = rand_flit();
      e_next = '{v: 1'b1, flit: dnb_fec_ref::encode(e_if)};
      d_iv   = 1'b1;
      d_next = make_dec();
      if (directed) dir_idx++;
    end else begin
      e_iv     = 1'b0;
      e_next.v = 1'b0;
      d_iv     = 1'b0;
      d_next.v = 1'b0;
    end
  end

  // Cycle model of the two pipelines.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
    if (!rst_n) begin
      reset_seen = 1'b1;
      for (int i = 0; i < ENC_LAT; i++) enc_pipe[i].v = 1'b0;
      for (int i = 0; i < DEC_LAT; i++) dec_pipe[i].v = 1'b0;
    end else begin
      if (e_flush) begin
        for (int i = 0; i < ENC_LAT; i++) enc_pipe[i].v = 1'b0;
        enc_flushes++;
      end else if (e_adv) begin
        for (int i = ENC_LAT - 1; i > 0; i--) enc_pipe[i] = enc_pipe[i-1];
        enc_pipe[0] = e_next;
      end else begin
        enc_stalls++;
      end
      for (int i = DEC_LAT - 1; i > 0; i--) dec_pipe[i] = dec_pipe[i-1];
      dec_pipe[0] = d_next;
    end
  end

  // Checks, at the falling edge full_before new stimulus.
  always @(negedge clk) begin
    enc_exp_t ee;
    dec_exp_t de;
    ee = enc_pipe[ENC_LAT-1];
    de = dec_pipe[DEC_LAT-1];
    if (count_full && e_ov && d_ov) full_rate_cycles++;
    if (reset_seen && e_ov !== ee.v)
      report($sformatf("encoder out_valid %b, model %b", e_ov, ee.v));
    if (reset_seen && ee.v && e_ov === 1'b1) begin
      enc_checked++;
      if (e_of !== 2048'(ee.flit)) report("encoder flit differs from the model");
      if (!dnb_fec_ref::is_codeword(e_of)) report("encoder output is not a codeword");
    end
    if (reset_seen && d_ov !== de.v)
      report($sformatf("decoder out_valid %b, model %b", d_ov, de.v));
    if (reset_seen && de.v && d_ov === 1'b1) begin
      dec_checked++;
      if (d_of !== 2048'(de.d.flit)) report($sformatf("decoder flit differs, kind %0d", de.kind));
      if (d_corr !== de.d.corrected)
        report($sformatf("corrected %b, model %b", d_corr, de.d.corrected));
      if (d_uncw !== de.d.uncorr) report($sformatf("uncorr_cw %b, model %b", d_uncw, de.d.uncorr));
      if (d_unc !== (de.d.uncorr != 0)) report("uncorrectable flag differs");
      if (d_cnt !== 3'(unsigned'($countones(de.d.corrected))))
        report($sformatf("count %0d", d_cnt));
      case (de.kind)
        K_SINGLE, K_ONE_PER_CW: begin
          if (d_of === 2048'(de.clean) && d_unc === 1'b0) singles_fixed++;
          else report($sformatf("single errors not corrected, kind %0d", de.kind));
        end
        K_DOUBLE: begin
          doubles++;
          if (d_uncw[de.cw]) doubles_flagged++;
          else if (d_corr[de.cw]) doubles_miscorr++;
          else report("double error taken for a clean codeword");
        end
        K_MULTI: multi_seen++;
        K_NOISE: ;
        K_CLEAN:
        if (d_of !== 2048'(de.clean) || d_corr !== 0 || d_unc !== 0) report("clean flit altered");
        default: ;
      endcase
    end
  end

  task automatic run_phase(input int unsigned v, input int unsigned n);
    valid_pct = v;
    repeat (n) @(negedge clk);
  endtask

  initial begin
    int unsigned full_before;
    real miscorr;
    rst_n          = 1'b0;
    reset_seen     = 1'b0;
    cycle          = 0;
    errors         = 0;
    directed       = 1'b0;
    dir_idx        = 0;
    valid_pct      = 0;
    adv_pct        = 100;
    flush_permille = 0;
    enc_stalls     = 0;
    enc_flushes    = 0;
    count_full     = 1'b0;
    e_next.v       = 1'b0;
    d_next.v       = 1'b0;
    e_iv           = 1'b0;
    d_iv           = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // Every single-symbol error, one flit per cycle.
    directed = 1'b1;
    valid_pct = 100;
    wait (dir_idx == 256);
    directed = 1'b0;
    run_phase(0, 10);
    if (singles_fixed != 256)
      fail($sformatf("%0d of 256 directed single errors fixed", singles_fixed));
    // Random flits at one per cycle.
    full_before = full_rate_cycles;
    count_full  = 1'b1;
    run_phase(100, 3000);
    count_full = 1'b0;
    if (full_rate_cycles - full_before < unsigned'(3000 - DEC_LAT))
      fail($sformatf(
           "%0d of 3000 full-rate cycles had both outputs valid", full_rate_cycles - full_before));
    // Random gaps.
    run_phase(55, 3000);
    // Reset in the middle of traffic.
    run_phase(100, 3);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    run_phase(80, 3000);
    // Encoder stalled at random (the transmit gearbox's backpressure) and flushed (link stop).
    adv_pct        = 60;
    flush_permille = 10;
    run_phase(90, 3000);
    adv_pct        = 100;
    flush_permille = 0;
    if (enc_stalls < 500 || enc_flushes < 5)
      fail($sformatf("only %0d stalled and %0d flushed cycles", enc_stalls, enc_flushes));
    run_phase(10, 1000);
    run_phase(0, 10);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (enc_checked < 5000) fail($sformatf("%0d encoder flits", enc_checked));
    if (dec_checked < 5000) fail($sformatf("%0d decoder flits", dec_checked));
    if (doubles < 800) fail($sformatf("only %0d double errors", doubles));
    if (multi_seen < 800) fail($sformatf("only %0d multi-codeword patterns", multi_seen));
    // Specification: 62/255 = 24.3 % of random double errors are miscorrected.
    miscorr = real'(doubles_miscorr) / real'(doubles);
    if (miscorr < 0.18 || miscorr > 0.31)
      fail($sformatf("double errors miscorrected %0.3f, specified 0.243", miscorr));
    $display("enc %0d dec %0d single fixed %0d doubles %0d flagged %0d miscorrected %0d (%0.3f)",
             enc_checked, dec_checked, singles_fixed, doubles, doubles_flagged, doubles_miscorr,
             miscorr);
    $display("TEST PASSED: dnb_tb_fec_random");
    $finish;
  end

endmodule
