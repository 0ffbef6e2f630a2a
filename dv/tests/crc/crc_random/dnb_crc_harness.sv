// dnb_crc_harness: one configuration's dnb_crc_gen and dnb_crc_chk with stimulus and checks.
//
// Function: drives random or directed flits of the configuration's formats into the generator
//   (with random advance and flush) and into the checker (flits carrying a correct CRC, or
//   corrupted: 1..5 random bit errors in header, payload or the whole codeword, bursts in the
//   serial bit order, random check bytes, noise beyond the end of an F68 flit). A cycle model of
//   the two-stage pipeline of the unit's document ("CRC unit": out two advancing cycles after
//   in, outputs hold while advance is low, flush empties both stages and wins over advance,
//   reset clears the valid bits) predicts every output; expected CRCs and ok bits come from
//   dnb_crc_ref_pkg. Mismatches print "TEST FAILED" and count in errors.
// Latency: the DUT's two cycles; stimulus changes after each rising edge, checks at the falling
//   edge.
// Handshakes: none; the top sets the rates and the mode.
module dnb_crc_harness #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter string NAME = "bbdfe"
) (
    // Clock and reset
    input  logic        clk,
    input  logic        rst_n,
    // Stimulus control from the top
    input  int unsigned valid_pct,
    input  int unsigned adv_pct,
    input  int unsigned flush_pct,
    input  int unsigned err_pct,
    input  logic        directed,
    // Status to the top
    output logic        directed_done,
    output int unsigned gen_checked,
    output int unsigned chk_checked,
    output int unsigned chk_fail_seen,
    output int unsigned inj_detected,
    output int unsigned full_rate_cycles,
    output int unsigned errors
);
  import dnb_pkg::*;
  import dnb_crc_ref_pkg::*;

  localparam int TAG_W = 8;
  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != 0;
  localparam bit HAS_F68 = (CFG.formats & FMT_MASK_F68) != 0;
  localparam bit HAS_RAW = (CFG.formats & FMT_MASK_RAW) != 0;
  // Bytes the unit carries through: the widest format of the configuration.
  localparam int PIPE_BYTES = HAS_F256 ? F256_FLIT_BYTES :
      ((HAS_F68 && F68_FLIT_BYTES > CFG.fdi_bytes) ? F68_FLIT_BYTES : CFG.fdi_bytes);
  localparam int unsigned MAX_REPORTS = 20;
  localparam int NUM_KINDS = 8;

  // Corruption kinds of checker flits.
  typedef enum int {
    K_GOOD      = 0,
    K_BITS_HDR  = 1,
    K_BITS_PAY  = 2,
    K_BITS_ANY  = 3,
    K_BURST_ANY = 4,
    K_BURST_HDR = 5,
    K_BAD_CHECK = 6,
    K_NOISE_OUT = 7
  } kind_e;

  typedef struct {
    logic             v;
    flit_fmt_e        fmt;
    flit_t            flit;
    logic [TAG_W-1:0] tag;
    logic [31:0]      crc;
    logic             ok;
  } stage_t;

  typedef struct {
    flit_fmt_e fmt;
    flit_t     flit;
  } item_t;

  // DUT signals
  logic                    g_flush;
  logic                    g_adv;
  logic                    g_in_valid;
  flit_fmt_e               g_in_fmt;
  flit_t                   g_in_flit;
  logic        [TAG_W-1:0] g_in_tag;
  logic                    g_out_valid;
  flit_fmt_e               g_out_fmt;
  logic        [     31:0] g_out_crc;
  flit_t                   g_out_flit;
  logic        [TAG_W-1:0] g_out_tag;
  logic                    unused_g_out_fec;  // F256 with FEC is not exercised here
  logic                    c_in_valid;
  flit_fmt_e               c_in_fmt;
  flit_t                   c_in_flit;
  logic        [TAG_W-1:0] c_in_tag;
  logic                    c_out_valid;
  flit_fmt_e               c_out_fmt;
  logic                    c_out_ok;
  flit_t                   c_out_flit;
  logic        [TAG_W-1:0] c_out_tag;

  // Models and bookkeeping
  stage_t                  gm1;
  stage_t                  gm2;
  stage_t                  cm1;
  stage_t                  cm2;
  logic                    c_in_expect_bad;
  logic                    cm1_expect_bad;
  logic                    cm2_expect_bad;
  kind_e                   c_in_kind;
  kind_e                   cm1_kind;
  kind_e                   cm2_kind;
  logic                    seen_reset;
  int unsigned             reports;
  int unsigned             kind_count                                               [NUM_KINDS];
  item_t                   gen_dir                                                  [        $];
  item_t                   chk_dir                                                  [        $];
  flit_t                   pipe_mask;

  dnb_crc_gen #(
      .CFG  (CFG),
      .TAG_W(TAG_W)
  ) u_gen (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (g_flush),
      .advance  (g_adv),
      .in_valid (g_in_valid),
      .in_fmt   (g_in_fmt),
      .in_fec   (1'b0),
      .in_flit  (g_in_flit),
      .in_tag   (g_in_tag),
      .out_valid(g_out_valid),
      .out_fmt  (g_out_fmt),
      .out_fec  (unused_g_out_fec),
      .out_crc  (g_out_crc),
      .out_flit (g_out_flit),
      .out_tag  (g_out_tag)
  );

  dnb_crc_chk #(
      .CFG  (CFG),
      .TAG_W(TAG_W)
  ) u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_in_valid),
      .in_fmt   (c_in_fmt),
      .in_fec   (1'b0),
      .in_flit  (c_in_flit),
      .in_tag   (c_in_tag),
      .out_valid(c_out_valid),
      .out_fmt  (c_out_fmt),
      .out_ok   (c_out_ok),
      .out_flit (c_out_flit),
      .out_tag  (c_out_tag)
  );

  // Random integer in [0, n), n > 0.
  function automatic int below(input int n);
    return int'($urandom % unsigned'(n));
  endfunction

  function automatic bit chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic flit_t rand_bits();
    flit_t f;
    for (int k = 0; k < FLIT_BITS / 32; k++) f[32*k+:32] = $urandom;
    return f;
  endfunction

  function automatic int flit_bytes(input flit_fmt_e fmt);
    case (fmt)
      FMT_F256: return F256_FLIT_BYTES;
      FMT_F68: return F68_FLIT_BYTES;
      FMT_RAW, FMT_NONE: return CFG.fdi_bytes;
      default: return CFG.fdi_bytes;
    endcase
  endfunction

  function automatic flit_t byte_mask(input int nbytes);
    flit_t m;
    m = '0;
    for (int k = 0; k < nbytes; k++) m[8*k+:8] = 8'hFF;
    return m;
  endfunction

  function automatic flit_fmt_e rand_fmt();
    int unsigned r;
    r = $urandom % 100;
    if (HAS_F256 && r < 45) return FMT_F256;
    if (HAS_F68 && r < 85) return FMT_F68;
    if (HAS_RAW) return FMT_RAW;
    return HAS_F68 ? FMT_F68 : FMT_F256;
  endfunction

  // Random flit of the format; a quarter of F68 flits carry noise above byte 67, which is no
  // part of the flit.
  function automatic flit_t rand_flit(input flit_fmt_e fmt);
    flit_t f;
    f = rand_bits();
    if (!(fmt == FMT_F68 && chance(25))) f &= byte_mask(flit_bytes(fmt));
    return f;
  endfunction

  // Flips w distinct random bits among flit bits [lo, hi).
  function automatic flit_t flip_bits(input flit_t f, input int w, input int lo, input int hi);
    flit_t e;
    logic [$clog2(FLIT_BITS)-1:0] b;
    e = '0;
    for (int i = 0; i < w; i++) begin
      do b = $bits(b)'(unsigned'(lo + below(hi - lo))); while (e[b]);
      e[b] = 1'b1;
    end
    return f ^ e;
  endfunction

  // Burst of length len (first and last bit in error, the rest random) in the serial order,
  // starting at a serial position in [first, last_start].
  function automatic flit_t burst(input flit_t f, input int len, input int first,
                                  input int last_start);
    int s;
    s = first + below(last_start - first + 1);
    for (int i = 0; i < len; i++) begin
      if (i == 0 || i == len - 1 || chance(50)) f[serial_bit(s+i)] = !f[serial_bit(s+i)];
    end
    return f;
  endfunction

  // Error weights the specification guarantees to detect: CRC-32C every error of 1 to 5 bits,
  // CRC-16-CCITT every odd-weight and every 2-bit error (1, 2, 3 or 5 bits here).
  function automatic int rand_weight(input flit_fmt_e fmt);
    int w;
    if (fmt == FMT_F256) return 1 + int'($urandom % 5);
    w = 1 + int'($urandom % 4);
    return (w == 4) ? 5 : w;
  endfunction

  // Checker flit with a correct CRC, then corrupted according to kind.
  function automatic flit_t make_chk_flit(input flit_fmt_e fmt, input kind_e kind);
    flit_t f;
    int    nb;
    int    hb;
    int    cw;
    int    len;
    f  = rand_flit(fmt);
    f  = place(fmt, f, crc_of(fmt, f));
    nb = flit_bytes(fmt);
    hb = (fmt == FMT_F256) ? F256_HDR : F68_HDR;
    cw = (fmt == FMT_F256) ? W32 : W16;
    case (kind)
      K_GOOD: f = f;
      K_BITS_HDR: f = flip_bits(f, rand_weight(fmt), 0, 8 * hb);
      K_BITS_PAY: f = flip_bits(f, rand_weight(fmt), 8 * hb, 8 * (nb - cw / 8));
      K_BITS_ANY: f = flip_bits(f, rand_weight(fmt), 0, 8 * nb);
      K_BURST_ANY: begin
        len = 1 + below(cw);
        f   = burst(f, len, 0, 8 * nb - len);
      end
      K_BURST_HDR: begin
        len = 1 + below(cw);
        f   = burst(f, len, 0, 8 * hb - 1);
      end
      K_BAD_CHECK: f = place(fmt, f, $urandom);
      K_NOISE_OUT: begin
        if (fmt == FMT_F68) f |= rand_bits() & ~byte_mask(F68_FLIT_BYTES);
      end
      default: f = f;
    endcase
    return f;
  endfunction

  function automatic logic expect_ok(input flit_fmt_e fmt, input flit_t f);
    if (fmt != FMT_F256 && fmt != FMT_F68) return 1'b1;
    return crc_of(fmt, f) == carried(fmt, f);
  endfunction

  task automatic report(input string msg);
    errors++;
    if (reports < MAX_REPORTS) $display("TEST FAILED: [%s] %s (time %0t)", NAME, msg, $time);
    reports++;
  endtask

  // Directed vectors: all zeros, all ones, a single random byte at every position, a single one
  // at every covered bit (generator), and every single-bit error of an all-zero codeword and of
  // an all-ones flit (checker), for each CRC format of the configuration.
  task automatic build_directed(input flit_fmt_e fmt);
    flit_t z;
    flit_t o;
    flit_t f;
    int    nb;
    int    cb;
    nb = flit_bytes(fmt);
    cb = (fmt == FMT_F256) ? F256_COVERED : F68_COVERED;
    z  = '0;
    o  = byte_mask(nb);
    gen_dir.push_back('{fmt, z});
    gen_dir.push_back('{fmt, o});
    chk_dir.push_back('{fmt, place(fmt, z, crc_of(fmt, z))});
    chk_dir.push_back('{fmt, place(fmt, o, crc_of(fmt, o))});
    chk_dir.push_back('{fmt, o});
    chk_dir.push_back('{fmt, z});
    for (int k = 0; k < cb; k++) begin
      f = '0;
      f[8*k+:8] = 8'(1 + ($urandom % 255));
      gen_dir.push_back('{fmt, f});
      chk_dir.push_back('{fmt, place(fmt, f, crc_of(fmt, f))});
    end
    for (int b = 0; b < 8 * cb; b++) begin
      f = '0;
      f[b] = 1'b1;
      gen_dir.push_back('{fmt, f});
    end
    f = place(fmt, z, crc_of(fmt, z));
    for (int b = 0; b < 8 * nb; b++) begin
      chk_dir.push_back('{fmt, f ^ (flit_t'(1) << b)});
    end
    f = place(fmt, o, crc_of(fmt, o));
    for (int b = 0; b < 8 * nb; b += 7) begin
      chk_dir.push_back('{fmt, f ^ (flit_t'(1) << b)});
    end
  endtask

  initial begin
    pipe_mask = byte_mask(PIPE_BYTES);
    if (HAS_F256) build_directed(FMT_F256);
    if (HAS_F68) build_directed(FMT_F68);
    if (HAS_RAW) begin
      gen_dir.push_back('{FMT_RAW, byte_mask(CFG.fdi_bytes)});
      chk_dir.push_back('{FMT_RAW, byte_mask(CFG.fdi_bytes)});
    end
  end

  assign directed_done = (gen_dir.size() == 0) && (chk_dir.size() == 0);

  // Models (sampling the inputs the DUT samples at this edge) and the next stimulus.
  always @(posedge clk) begin
    item_t it;
    kind_e kind;
    flit_t f;
    logic  bad;
    if (!rst_n) begin
      seen_reset <= 1'b1;
      gm1.v      <= 1'b0;
      gm2.v      <= 1'b0;
      cm1.v      <= 1'b0;
      cm2.v      <= 1'b0;
    end else begin
      if (g_flush) begin
        gm1.v <= 1'b0;
        gm2.v <= 1'b0;
      end else if (g_adv) begin
        gm2      <= gm1;
        gm1.v    <= g_in_valid;
        gm1.fmt  <= g_in_fmt;
        gm1.flit <= g_in_flit;
        gm1.tag  <= g_in_tag;
        gm1.crc  <= g_in_valid ? crc_of(g_in_fmt, g_in_flit) : 32'h0;
      end
      cm2            <= cm1;
      cm2_expect_bad <= cm1_expect_bad;
      cm2_kind       <= cm1_kind;
      cm1.v          <= c_in_valid;
      cm1.fmt        <= c_in_fmt;
      cm1.flit       <= c_in_flit;
      cm1.tag        <= c_in_tag;
      cm1.ok         <= c_in_valid ? expect_ok(c_in_fmt, c_in_flit) : 1'b1;
      cm1_expect_bad <= c_in_expect_bad;
      cm1_kind       <= c_in_kind;
    end
    // Generator stimulus; its check bytes are random (the generator ignores them).
    g_flush <= chance(flush_pct);
    g_adv   <= chance(adv_pct);
    if (directed) begin
      g_in_valid <= gen_dir.size() != 0;
      if (gen_dir.size() != 0) begin
        it = gen_dir.pop_front();
        f  = it.flit;
        if (it.fmt == FMT_F256 || it.fmt == FMT_F68) begin
          f = place(it.fmt, f, $urandom);
        end
        g_in_fmt  <= it.fmt;
        g_in_flit <= f;
      end
      g_flush <= 1'b0;
      g_adv   <= 1'b1;
    end else begin
      g_in_valid <= chance(valid_pct);
      it.fmt = rand_fmt();
      f = rand_flit(it.fmt);
      if (it.fmt == FMT_F256 || it.fmt == FMT_F68) f = place(it.fmt, f, $urandom);
      g_in_fmt  <= it.fmt;
      g_in_flit <= f;
    end
    g_in_tag <= 8'($urandom);
    // Checker stimulus.
    c_in_tag <= 8'($urandom);
    if (directed) begin
      c_in_valid <= chk_dir.size() != 0;
      c_in_kind  <= K_GOOD;
      if (chk_dir.size() != 0) begin
        it = chk_dir.pop_front();
        c_in_fmt        <= it.fmt;
        c_in_flit       <= it.flit;
        c_in_expect_bad <= !expect_ok(it.fmt, it.flit);
      end
    end else begin
      it.fmt = rand_fmt();
      kind   = K_GOOD;
      if (chance(err_pct)) kind = kind_e'(1 + below(NUM_KINDS - 1));
      f = make_chk_flit(it.fmt, kind);
      // Injected errors of the guaranteed classes must be visible to the reference too.
      bad = (it.fmt != FMT_RAW) && (kind != K_GOOD) && (kind != K_NOISE_OUT) &&
          (kind != K_BAD_CHECK);
      if (bad && expect_ok(it.fmt, f)) begin
        report($sformatf("reference missed an injected error of kind %0d, fmt %0d", kind, it.fmt));
      end
      c_in_valid      <= chance(valid_pct);
      c_in_fmt        <= it.fmt;
      c_in_flit       <= f;
      c_in_kind       <= kind;
      c_in_expect_bad <= bad;
    end
  end

  // Output checks.
  always @(negedge clk) begin
    if (seen_reset && rst_n) begin
      if (g_out_valid !== gm2.v) begin
        report($sformatf("gen out_valid %b, expected %b", g_out_valid, gm2.v));
      end else if (gm2.v) begin
        gen_checked <= gen_checked + 1;
        if (g_out_fmt !== gm2.fmt) report($sformatf("gen out_fmt %0d exp %0d", g_out_fmt, gm2.fmt));
        if (g_out_tag !== gm2.tag) report("gen out_tag");
        if (g_out_crc !== gm2.crc) begin
          report($sformatf("gen out_crc %08h, expected %08h (fmt %0d)", g_out_crc, gm2.crc, gm2.fmt
                 ));
        end
        if (g_out_flit !== (gm2.flit & pipe_mask)) report("gen out_flit");
      end
      if (c_out_valid !== cm2.v) begin
        report($sformatf("chk out_valid %b, expected %b", c_out_valid, cm2.v));
      end else if (cm2.v) begin
        chk_checked <= chk_checked + 1;
        if (!cm2.ok) chk_fail_seen <= chk_fail_seen + 1;
        if (cm2_expect_bad && c_out_ok === 1'b0) inj_detected <= inj_detected + 1;
        kind_count[cm2_kind] <= kind_count[cm2_kind] + 1;
        if (c_out_fmt !== cm2.fmt) report($sformatf("chk out_fmt %0d exp %0d", c_out_fmt, cm2.fmt));
        if (c_out_tag !== cm2.tag) report("chk out_tag");
        if (c_out_ok !== cm2.ok) begin
          report($sformatf(
                 "chk out_ok %b, expected %b (fmt %0d, corruption kind %0d)",
                 c_out_ok,
                 cm2.ok,
                 cm2.fmt,
                 cm2_kind
                 ));
        end
        if (c_out_flit !== (cm2.flit & pipe_mask)) report("chk out_flit");
      end
      if ((g_out_flit & ~pipe_mask) !== '0) report("gen out_flit above the carried bytes not 0");
      if ((c_out_flit & ~pipe_mask) !== '0) report("chk out_flit above the carried bytes not 0");
      if (g_out_valid && c_out_valid && valid_pct == 100 && adv_pct == 100 && !directed) begin
        full_rate_cycles <= full_rate_cycles + 1;
      end
    end
  end

  initial begin
    errors = 0;
    reports = 0;
    gen_checked = 0;
    chk_checked = 0;
    chk_fail_seen = 0;
    inj_detected = 0;
    full_rate_cycles = 0;
    seen_reset = 1'b0;
    for (int k = 0; k < NUM_KINDS; k++) kind_count[k] = 0;
    if (self_check() != 0) begin
      $display("TEST FAILED: [%s] reference CRC fails its check values", NAME);
      errors = 1;
    end
  end

  // Summary of checker flits per corruption kind, printed by the top at the end.
  function automatic string kinds_summary();
    string s;
    s = "";
    for (int k = 0; k < NUM_KINDS; k++) s = {s, $sformatf(" k%0d=%0d", k, kind_count[k])};
    return s;
  endfunction

endmodule
