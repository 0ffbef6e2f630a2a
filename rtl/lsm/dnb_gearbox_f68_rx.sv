// dnb_gearbox_f68_rx: receive 68-byte gearbox (chapter "Die-to-die adapter", TG3, TG4 and TG6).
// Function: stores RDI words in a ring of RX_WORDS words and cuts one F68 flit per cycle at the
//   cut position (a granule of the byte stream counted from offset 0). Each cut passes a CRC-16
//   check (dnb_crc_chk) before it is delivered; the next cut is chosen without waiting for it:
//   after a flit whose header says PDS at the next multiple of G, after other flits 68 bytes on,
//   in RESYNC at the next multiple of G, but never more than SKIP_WORDS words before the next word
//   to arrive (TG6). When the check disagrees (a flit error outside RESYNC, a good candidate in
//   RESYNC) the younger cuts are dropped and cutting restarts where the rules say: RESYNC at the
//   first multiple of G after the flit (or SKIP_WORDS words back), or back in step after the
//   candidate. Flit errors are delivered (with the framing flag and the CRC result, which the
//   retry engine takes instead of checking the flit again) so that the retry engine naks them;
//   failed candidates are not. Words are kept from the oldest cut in flight, so a restart always
//   finds its bytes; the ring holds the backlog bound of the unit document at the configuration's
//   word rate, checked at elaboration, so no word finds it full (evt_overflow, asserted never).
// Latency: RDI word in cycle t, its first flit cut in t+1, delivered in t+4.
// Handshakes: none; words and flits without backpressure, at most one flit per cycle.
module dnb_gearbox_f68_rx #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    // Ring depth in words and RESYNC lag limit in words (TG6); the defaults are the sizing of the
    // unit document, and a smaller ring than its bound is refused at elaboration.
    parameter int RX_WORDS = dnb_lsm_pkg::f68_rx_ring_words(CFG),
    parameter int SKIP_WORDS = dnb_lsm_pkg::f68_rx_skip_words(CFG),
    localparam int RDI_W = dnb_pkg::rdi_bytes(CFG) * 8
) (
    // Clock and reset
    input  logic                               clk,
    input  logic                               rst_n,
    // Control from the LSM: run low empties the ring and returns the stream to offset 0
    input  logic                               run,
    input  logic [dnb_lsm_pkg::RDI_CODE_W-1:0] gran_code,
    // RDI receive words
    input  logic                               pl_valid,
    input  logic [                  RDI_W-1:0] pl_data,
    input  logic                               pl_frame_err,
    // F68 flits toward the retry engine
    output logic                               flit_valid,
    output logic [     dnb_lsm_pkg::F68_W-1:0] flit,
    output logic                               flit_err,
    output logic                               flit_crc_bad,
    // Status and event (a word that found the ring full: never, by the sizing)
    output logic                               resync,
    output logic                               evt_overflow
);

  import dnb_pkg::*;
  import dnb_lsm_pkg::*;

  localparam int WORD_GRANS = rdi_bytes(CFG) / GRAN_BYTES;
  localparam int WORD_SHIFT = $clog2(WORD_GRANS);
  localparam int GRAN_SHIFT = $clog2(GRAN_W);
  localparam int SLOT_W = $clog2(RX_WORDS);
  // Words one cut can touch: offset up to WORD_GRANS - 1 plus 17 granules.
  localparam int WIN_WORDS = (WORD_GRANS - 1 + F68_GRANS - 1) / WORD_GRANS + 1;
  localparam int WIN_GRANS = WIN_WORDS * WORD_GRANS;
  // Word indices and stream positions count modulo 2^WIDX_W words; distances stay far below.
  localparam int WIDX_W = 8;
  localparam int POS_W = WIDX_W + WORD_SHIFT;
  localparam logic [POS_W-1:0] FLIT_GRANS_P = POS_W'(F68_GRANS);
  localparam logic [POS_W-1:0] LAST_GRAN_P = POS_W'(F68_GRANS - 1);
  localparam logic [WIDX_W-1:0] RX_WORDS_W = WIDX_W'(RX_WORDS);
  localparam logic [WIDX_W-1:0] SKIP_WORDS_W = WIDX_W'(SKIP_WORDS);
  localparam logic [WIDX_W-1:0] WIDX_ONE = WIDX_W'(1);
  localparam dnb_pkg::cfg_t CRC_CFG = f68_only(CFG);

  if (WORD_GRANS < G_MIN_GRANS || WORD_GRANS > G_MAX_GRANS / 2) begin : g_bad_rdi
    $error("dnb_gearbox_f68_rx: rdi_bytes must be 32 to 256");
  end
  // The ring must hold the backlog bound at the configuration's word rate (any partner: the bound
  // does not depend on G); the sizing function must meet it for every legal RDI width and rate.
  localparam int NEED_WORDS = f68_rx_need(CFG, SKIP_WORDS);
  localparam int WORD_BYTES = rdi_bytes(CFG);
  localparam int WORD_CYCLES = f68_rx_word_cycles(CFG.max_rate);
  if (RX_WORDS < NEED_WORDS) begin : g_bad_ring
    $error(
        "dnb_gearbox_f68_rx: RX_WORDS %0d < backlog bound f68_rx_need %0d (%0d-byte words, %s)",
        RX_WORDS,
        NEED_WORDS,
        WORD_BYTES,
        WORD_CYCLES == 1 ? "a word per cycle" : "a word per 2 or 4 cycles"
    );
  end
  for (genvar wc = 0; wc < RDI_CODE_MAX; wc++) begin : g_range_w
    for (genvar rt = 0; rt < 3; rt++) begin : g_range_rate
      localparam cfg_t RANGE_CFG = f68_rx_range_cfg(wc, rate_e'(rt));
      localparam int RANGE_NEED = f68_rx_need(RANGE_CFG, f68_rx_skip_words(RANGE_CFG));
      localparam int RANGE_WORDS = f68_rx_ring_words(RANGE_CFG);
      localparam int RANGE_BYTES = rdi_bytes(RANGE_CFG);
      if (RANGE_WORDS < RANGE_NEED || 2 * RANGE_WORDS >= (1 << WIDX_W)) begin : g_bad_sizing
        $error(
            "dnb_gearbox_f68_rx: f68_rx_ring_words %0d < bound f68_rx_need %0d (%0d-byte words)",
            RANGE_WORDS,
            RANGE_NEED,
            RANGE_BYTES
        );
      end
    end
  end
  if ((RX_WORDS & (RX_WORDS - 1)) != 0 || 2 * RX_WORDS >= (1 << WIDX_W)) begin : g_bad_depth
    $error("dnb_gearbox_f68_rx: RX_WORDS must be a power of 2 below %0d", 1 << (WIDX_W - 1));
  end
  if (SKIP_WORDS < WIN_WORDS) begin : g_bad_skip
    $error("dnb_gearbox_f68_rx: SKIP_WORDS must hold a cut window (%0d words)", WIN_WORDS);
  end

  // Ring of received words (datapath) and its control
  logic       [           RX_WORDS-1:0][RDI_W-1:0] ring_q;
  logic       [           RX_WORDS-1:0]            ring_err_q;
  logic       [             WIDX_W-1:0]            wr_word_q;  // index of the next word to arrive
  logic       [             WIDX_W-1:0]            base_q;  // oldest word still needed
  logic       [             WIDX_W-1:0]            wr_word_d;
  logic       [             WIDX_W-1:0]            base_d;
  logic       [             WIDX_W-1:0]            wr_dist;
  logic                                            wr_behind;
  logic                                            wr_fits;
  logic                                            wr_en;

  // Cut pointer
  logic       [              POS_W-1:0]            cut_pos_q;
  logic                                            resync_q;
  logic       [              POS_W-1:0]            cut_pos_d;
  logic                                            resync_d;
  logic       [             WIDX_W-1:0]            cut_word;
  logic       [             WIDX_W-1:0]            end_word;
  (* maybe_unused *)logic       [         WORD_SHIFT-1:0]            unused_end_gran;
  logic       [             WIDX_W-1:0]            have_dist;
  logic                                            have;
  logic                                            issue;
  logic       [   WIN_GRANS*GRAN_W-1:0]            win;
  logic       [          WIN_WORDS-1:0]            win_err;
  logic       [              F68_W-1:0]            cut_flit;
  logic                                            cut_err;
  logic                                            cut_pds;
  logic       [              POS_W-1:0]            spec_next;
  logic       [              POS_W-1:0]            gmask;
  logic       [              POS_W-1:0]            skip_pos;
  logic       [              POS_W-1:0]            resync_next;
  logic       [              POS_W-1:0]            error_next;

  // Cuts in flight: cut register (c), CRC stage 1 (s1), CRC result (s2)
  logic                                            c_valid_q;
  logic                                            s1_valid_q;
  logic                                            s2_valid_q;
  logic       [              F68_W-1:0]            c_flit_q;
  logic       [              POS_W-1:0]            c_pos_q;
  logic       [              POS_W-1:0]            s1_pos_q;
  logic       [              POS_W-1:0]            s2_pos_q;
  logic                                            c_err_q;
  logic                                            s1_err_q;
  logic                                            s2_err_q;
  logic                                            c_resync_q;
  logic                                            s1_resync_q;
  logic                                            s2_resync_q;
  logic       [              POS_W-1:0]            oldest_pos;

  // CRC check result and the decision on it
  logic                                            chk_valid;
  logic                                            chk_ok;
  logic       [dnb_crc_pkg::FLIT_W-1:0]            chk_flit;
  // The checker's format and tag are constants here.
  (* maybe_unused *)flit_fmt_e                                       unused_chk_fmt;
  (* maybe_unused *)logic                                            unused_chk_tag;
  logic                                            live;
  flit_type_e                                      chk_type;
  ack_cmd_e                                        chk_cmd;
  logic                                            chk_bad;
  logic                                            miss_error;
  logic                                            hit_resync;
  logic                                            kill;
  logic       [              POS_W-1:0]            s2_next;
  logic       [              POS_W-1:0]            target;

  function automatic logic [POS_W-1:0] next_g(logic [POS_W-1:0] p, logic [POS_W-1:0] mask);
    return (p + mask) & ~mask;
  endfunction

  // The later of two stream positions (they are far less than half the position space apart).
  function automatic logic [POS_W-1:0] later(logic [POS_W-1:0] a, logic [POS_W-1:0] b);
    logic [POS_W-1:0] diff;
    diff = a - b;
    return diff[POS_W-1] ? b : a;
  endfunction

  assign gmask        = POS_W'(gran_mask(gran_code));

  // -------------------------------------------------------------------------------------------
  // Word intake: a word before the oldest one needed (zero fill skipped by a jump) is dropped. A
  // word that finds the ring full is not written (never: the sizing holds the backlog bound, and
  // the bound checker asserts it); the cut that reads its slot fails its CRC.
  // -------------------------------------------------------------------------------------------

  assign wr_dist      = wr_word_q - base_q;
  assign wr_behind    = wr_dist[WIDX_W-1];
  assign wr_fits      = !wr_behind && (wr_dist < RX_WORDS_W);
  assign wr_en        = run && pl_valid && wr_fits;
  assign evt_overflow = run && pl_valid && !wr_behind && !wr_fits;
  assign wr_word_d    = run ? wr_word_q + (pl_valid ? WIDX_ONE : '0) : '0;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      ring_q[wr_word_q[SLOT_W-1:0]]     <= pl_data;
      ring_err_q[wr_word_q[SLOT_W-1:0]] <= pl_frame_err;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Cut: window of the words under the cut position, flit at its granule offset
  // -------------------------------------------------------------------------------------------

  assign cut_word                    = cut_pos_q[POS_W-1:WORD_SHIFT];
  assign {end_word, unused_end_gran} = cut_pos_q + LAST_GRAN_P;
  assign have_dist                   = wr_word_q - end_word;
  assign have                        = !have_dist[WIDX_W-1] && (have_dist != '0);

  for (genvar j = 0; j < WIN_WORDS; j++) begin : g_win
    localparam logic [WIDX_W-1:0] WORD_J = WIDX_W'(j);
    logic [SLOT_W-1:0] slot;
    assign slot                = SLOT_W'(cut_word + WORD_J);
    assign win[j*RDI_W+:RDI_W] = ring_q[slot];
    assign win_err[j]          = ring_err_q[slot];
  end

  // The flit's last granule decides which window words it touches (their framing flags count).
  always_comb begin
    int last_gran;
    cut_flit  = F68_W'(win >> {cut_pos_q[WORD_SHIFT-1:0], {GRAN_SHIFT{1'b0}}});
    last_gran = int'(cut_pos_q[WORD_SHIFT-1:0]) + F68_GRANS - 1;
    cut_err   = 1'b0;
    for (int j = 0; j < WIN_WORDS; j++) begin
      if (j * WORD_GRANS <= last_gran) cut_err = cut_err | win_err[j];
    end
  end

  // Next cut, assuming the header is right: PDS skips to the next G; RESYNC tests every G, but no
  // candidate starts more than SKIP_WORDS words before the next word to arrive (TG6): the first
  // multiple of G at or after that word is the earliest candidate (skip_pos, from registers).
  assign cut_pds     = cut_flit[1:0] == FLIT_PDS;
  assign skip_pos    = next_g({wr_word_q - SKIP_WORDS_W, {WORD_SHIFT{1'b0}}}, gmask);
  assign resync_next = later(cut_pos_q + gmask + 1'b1, skip_pos);

  always_comb begin
    if (resync_q) begin
      spec_next = resync_next;
    end else if (cut_pds) begin
      spec_next = next_g(cut_pos_q + FLIT_GRANS_P, gmask);
    end else begin
      spec_next = cut_pos_q + FLIT_GRANS_P;
    end
  end

  // -------------------------------------------------------------------------------------------
  // CRC check of every cut; the decision of the oldest cut (s2)
  // -------------------------------------------------------------------------------------------

  dnb_crc_chk #(
      .CFG  (CRC_CFG),
      .TAG_W(1)
  ) u_crc_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid_q),
      .in_fmt   (FMT_F68),
      .in_fec   (1'b0),
      .in_flit  ({{(dnb_crc_pkg::FLIT_W - F68_W) {1'b0}}, c_flit_q}),
      .in_tag   (1'b0),
      .out_valid(chk_valid),
      .out_fmt  (unused_chk_fmt),
      .out_ok   (chk_ok),
      .out_flit (chk_flit),
      .out_tag  (unused_chk_tag)
  );

  assign live       = run && s2_valid_q && chk_valid;
  assign chk_type   = flit_type_e'(chk_flit[1:0]);
  assign chk_cmd    = ack_cmd_e'(chk_flit[7:6]);
  assign chk_bad    = !chk_ok || s2_err_q || (chk_type == FLIT_RSVD) || (chk_cmd == ACK_CMD_RSVD);

  // A flit error in step: RESYNC after it. A good candidate in RESYNC: back in step.
  assign miss_error = live && !s2_resync_q && chk_bad;
  assign hit_resync = live && s2_resync_q && !chk_bad;
  assign kill       = miss_error || hit_resync;
  assign s2_next    = s2_pos_q + FLIT_GRANS_P;
  // The first RESYNC candidate after an error: the next multiple of G, or later by TG6.
  assign error_next = later(next_g(s2_next, gmask), skip_pos);

  always_comb begin
    if (miss_error) begin
      target = error_next;
    end else if (chk_type == FLIT_PDS) begin
      target = next_g(s2_next, gmask);
    end else begin
      target = s2_next;
    end
  end

  // Delivery: flits in step (errors included) and good candidates, with the CRC result.
  assign flit_valid   = live && (!s2_resync_q || !chk_bad);
  assign flit         = chk_flit[F68_W-1:0];
  assign flit_err     = s2_err_q;
  assign flit_crc_bad = !chk_ok;

  // -------------------------------------------------------------------------------------------
  // Next state of the cut pointer, the cuts in flight and the oldest word kept
  // -------------------------------------------------------------------------------------------

  assign issue        = run && have && !kill;

  always_comb begin
    cut_pos_d = cut_pos_q;
    resync_d  = resync_q;
    if (kill) begin
      cut_pos_d = target;
      resync_d  = miss_error;
    end else if (issue) begin
      cut_pos_d = spec_next;
    end
    if (!run) begin
      cut_pos_d = '0;
      resync_d  = 1'b0;
    end
  end

  // Words are kept from the oldest cut in flight (any restart lies after it). The value lags one
  // cycle behind the pipeline, which only keeps words longer.
  always_comb begin
    if (s2_valid_q) begin
      oldest_pos = s2_pos_q;
    end else if (s1_valid_q) begin
      oldest_pos = s1_pos_q;
    end else if (c_valid_q) begin
      oldest_pos = c_pos_q;
    end else begin
      oldest_pos = cut_pos_q;
    end
    base_d = run ? oldest_pos[POS_W-1:WORD_SHIFT] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_word_q  <= '0;
      base_q     <= '0;
      cut_pos_q  <= '0;
      resync_q   <= 1'b0;
      c_valid_q  <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      wr_word_q  <= wr_word_d;
      base_q     <= base_d;
      cut_pos_q  <= cut_pos_d;
      resync_q   <= resync_d;
      c_valid_q  <= issue;
      s1_valid_q <= run && c_valid_q && !kill;
      s2_valid_q <= run && s1_valid_q && !kill;
    end
  end

  // Datapath of the cuts in flight
  always_ff @(posedge clk) begin
    if (issue) begin
      c_flit_q   <= cut_flit;
      c_pos_q    <= cut_pos_q;
      c_err_q    <= cut_err;
      c_resync_q <= resync_q;
    end
    if (c_valid_q) begin
      s1_pos_q    <= c_pos_q;
      s1_err_q    <= c_err_q;
      s1_resync_q <= c_resync_q;
    end
    if (s1_valid_q) begin
      s2_pos_q    <= s1_pos_q;
      s2_err_q    <= s1_err_q;
      s2_resync_q <= s1_resync_q;
    end
  end

  assign resync = resync_q;

  // Bits of the checker's flit above the F68 flit are zero; the low bits of the oldest position
  // do not matter for the word it lies in.
  (* maybe_unused *) logic unused_bits;
  assign unused_bits = ^{chk_flit[dnb_crc_pkg::FLIT_W-1:F68_W], oldest_pos[WORD_SHIFT-1:0]};

endmodule
