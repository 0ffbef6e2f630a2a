// tb_f68_rx_ring: unit test of the F68 receive ring (dnb_gearbox_f68_rx) behind the transmit
// gearbox (dnb_gearbox_f68_tx) of a partner of the same RDI width, at the configuration's top word
// rate (chapter "Die-to-die adapter", TG1 to TG4 and TG6; chapter "Parameters and configurations",
// a word every cycle at 8 GT/s, every second at 4 GT/s). A source sends numbered F68 payload flits
// (valid CRC-16, the number in the payload) back to back, or with pauses, and replays go-back-N
// from a nak's number a fixed round trip later; a model of the logical PHY carries one word per
// word slot and sends a zero word in a slot without lp_valid inside a block; an injector flips
// bits of one byte of received words; a receiver model takes the delivered flits as the retry
// engine does (TR8, TR9: in order, a nak on the first flit error while NORMAL, the nak timer).
// Phases, each after a restart, for every granule G from the word to 256 bytes (128-byte words:
// G of one word, see below): an isolated error now and then, random errors at 1, 5 and 20 percent
// of the words, an error on the first word after each RESYNC ends, and random errors with pauses
// in the flit stream. Checks, per phase:
//   - no RDI word finds the ring full (the bound checker dnb_adapter_sva_ring asserts it; the
//     gearbox's evt_overflow is counted as well);
//   - no good payload flit is delivered out of order while NORMAL (no flit lost in step), and
//     every flit sent is accepted once, in order, within the phase's cycle budget (in the two
//     phases whose errors can stall go-back-N for good, 20 percent and an error after each
//     RESYNC, the errors stop after ERR_WINDOW cycles and the flits must arrive after that);
//   - the flit errors delivered are at most the corrupted words (each holds a corrupted byte);
//   - the most words the ring held is at most the backlog bound of the chapter "Die-to-die
//     adapter" (TG6), computed here from its formula, and printed beside it and the ring depth
//     (which the bound checker records).
// CFG_SEL: 0 Baseband-DFE (256-byte word, 8 GT/s), 1 RF-control (32 bytes, 4 GT/s), 2 the test
// configuration m2x16 (64 bytes, 8 GT/s), 3 m4x16 (128 bytes, 8 GT/s), 4 one 16-lane module at
// 8 GT/s (32 bytes, a word every cycle).
module tb_f68_rx_ring #(
    parameter int CFG_SEL = 2
);

  import dnb_pkg::*;
  import dnb_lsm_pkg::*;

  function automatic cfg_t sel_cfg(int sel);
    cfg_t c;
    case (sel)
      0: c = CFG_BASEBAND_DFE;
      1: c = CFG_RF_CONTROL;
      2: c = dnb_tb_cfgs_pkg::cfg_m2x16();
      3: c = dnb_tb_cfgs_pkg::cfg_m4x16();
      default: begin
        c = CFG_RF_CONTROL;
        c.max_rate = RATE_GT8;
        c.xing_depth = 8;
      end
    endcase
    return c;
  endfunction

  localparam cfg_t CFG = sel_cfg(CFG_SEL);
  localparam int WORD_BYTES = rdi_bytes(CFG);
  // A word every cycle at 8 GT/s, every second at 4 GT/s (chapter "Parameters and
  // configurations")
  localparam int WORD_CYCLES = (CFG.max_rate == RATE_GT8) ? 1 : (CFG.max_rate == RATE_GT4) ? 2 : 4;
  localparam int RTT = 40;  // cycles from a delivered flit error to the start of its replay
  localparam int NAK_TIMEOUT = 600;
  localparam int CHANNEL_DELAY = 6;
  localparam int FLITS_PER_PHASE = 2500;
  localparam int NUM_MODES = 6;
  localparam int ERR_WINDOW = 20_000;
  localparam logic [31:0] PAYLOAD_SALT = 32'h5A3C_96E1;

  logic clk = 1'b0;
  logic rst_n;
  logic restart;
  logic run;
  logic [RDI_CODE_W-1:0] g_code;
  // Transmit side
  logic tx_idle;
  logic flit_valid;
  logic flit_ready;
  logic [F68_W-1:0] flit;
  logic flit_replay_start;
  logic lp_valid;
  logic [WORD_BYTES*8-1:0] lp_data;
  logic pl_trdy;
  logic evt_pds;
  // Receive side
  logic pl_valid;
  logic [WORD_BYTES*8-1:0] pl_data;
  logic rx_flit_valid;
  logic [F68_W-1:0] rx_flit;
  logic rx_flit_err;
  logic rx_flit_crc_bad;
  logic resync;
  logic evt_overflow;

  always #1 clk = ~clk;

  dnb_gearbox_f68_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .restart          (restart),
      .open             (1'b1),
      .gran_code        (g_code),
      .idle             (tx_idle),
      .flit_valid       (flit_valid),
      .flit_ready       (flit_ready),
      .flit             (flit),
      .flit_replay_start(flit_replay_start),
      .lp_valid         (lp_valid),
      .lp_data          (lp_data),
      .pl_trdy          (pl_trdy),
      .evt_pds          (evt_pds)
  );

  dnb_gearbox_f68_rx #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .gran_code   (g_code),
      .pl_valid    (pl_valid),
      .pl_data     (pl_data),
      .pl_frame_err(1'b0),
      .flit_valid  (rx_flit_valid),
      .flit        (rx_flit),
      .flit_err    (rx_flit_err),
      .flit_crc_bad(rx_flit_crc_bad),
      .resync      (resync),
      .evt_overflow(evt_overflow)
  );

  // ---------------------------------------------------------------------------------------------
  // Flits: header PAYLOAD, command SEQ, the number in payload bytes 2..5, CRC-16 over bytes 0..65
  // (chapter "Flit and message formats"), computed bit-serially here.
  // ---------------------------------------------------------------------------------------------

  function automatic logic [F68_W-1:0] make_flit(int num);
    logic [F68_W-1:0] f;
    logic [15:0] crc;
    logic fb;
    logic [31:0] h;
    f = '0;
    f[1:0] = FLIT_PAYLOAD;
    f[8*2+:32] = unsigned'(num);
    h = unsigned'(num) ^ PAYLOAD_SALT;
    for (int w = 0; w < 15; w++) begin
      h = h * 32'd1664525 + 32'd1013904223;
      f[8*6+32*w+:32] = h;
    end
    crc = CRC16_INIT;
    for (int i = 0; i < F68_BYTES - F68_CRC_BYTES; i++) begin
      for (int b = 7; b >= 0; b--) begin
        fb  = crc[15] ^ f[8*i+b];
        crc = {crc[14:0], 1'b0} ^ (fb ? CRC16_POLY : 16'h0000);
      end
    end
    f[8*(F68_BYTES-2)+:8] = crc[15:8];
    f[8*(F68_BYTES-1)+:8] = crc[7:0];
    return f;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State of the phase
  // ---------------------------------------------------------------------------------------------

  int mode;
  int phase_flits;
  bit pauses;
  int err_permille;
  int next_num;  // number of the next flit the source sends
  bit replay_pending;
  int replay_from;
  longint nak_at[$];  // cycles at which a nak reaches the source
  int nak_num[$];
  longint cycle = 0;
  int rx_expected;
  bit nak_sent;
  longint nak_timer;
  bit resync_q;
  bit err_after_resync;
  bit err_on;
  longint next_isolated;
  int corrupted;
  int crc_errors;
  int naks;
  int nak_timeouts;
  int overflows;
  int lost_in_step;
  int errors = 0;
  int peak_total = 0;

  // The words the receiver keeps at most (TG6): lag limit K, then the bound.
  function automatic int in_cycles(int n);
    return (n + WORD_CYCLES - 1) / WORD_CYCLES;
  endfunction

  function automatic int tg6_bound();
    int win;
    int k;
    int lag;
    win = (WORD_BYTES - 4 + F68_BYTES - 1) / WORD_BYTES + 1;
    k   = win + in_cycles(3) - (F68_BYTES + WORD_BYTES - 1) / WORD_BYTES;
    if (k < win) k = win;
    lag = k + in_cycles(1) + in_cycles(4) - F68_BYTES / WORD_BYTES;
    if (WORD_BYTES > F68_BYTES) lag = lag + 1;
    if (lag < win) lag = win;
    return lag + in_cycles(5);
  endfunction

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Logical PHY model: one word per word slot after CHANNEL_DELAY cycles; a slot without lp_valid
  // inside a block of G bytes carries a zero word (chapter "Logical PHY").
  // ---------------------------------------------------------------------------------------------

  logic [WORD_BYTES*8-1:0] chan_data[$];
  bit chan_valid[$];
  longint chan_time[$];
  longint wire_words;
  int slot_phase;

  assign pl_trdy = !restart && (slot_phase == 0);

  always @(posedge clk) begin
    cycle++;
    if (restart) begin
      slot_phase <= 0;
      wire_words = 0;
    end else begin
      slot_phase <= (slot_phase + 1) % WORD_CYCLES;
      if (pl_trdy) begin
        if (lp_valid) begin
          chan_data.push_back(lp_data);
          chan_valid.push_back(1'b1);
          chan_time.push_back(cycle + CHANNEL_DELAY);
          wire_words++;
        end else if (((wire_words * longint'(WORD_BYTES)) % (longint'(32) << g_code)) != 0) begin
          chan_data.push_back('0);
          chan_valid.push_back(1'b1);
          chan_time.push_back(cycle + CHANNEL_DELAY);
          wire_words++;
        end
      end
    end
  end

  // Receive words, with the injected errors: bits of one random byte.
  always @(negedge clk) begin
    pl_valid = 1'b0;
    pl_data  = '0;
    if (chan_time.size() != 0 && chan_time[0] <= cycle) begin
      bit hit;
      void'(chan_time.pop_front());
      pl_valid = chan_valid.pop_front();
      pl_data = chan_data.pop_front();
      hit = 1'b0;
      case (mode)
        0: hit = (cycle >= next_isolated);
        4: hit = err_after_resync || ($urandom_range(999, 0) < 10);
        default: hit = ($urandom_range(999, 0) < unsigned'(err_permille));
      endcase
      if (hit && run && err_on) begin
        int b;
        logic [7:0] m;
        b = int'($urandom_range(WORD_BYTES - 1, 0));
        m = 8'($urandom_range(255, 1));
        pl_data[8*b+:8] = pl_data[8*b+:8] ^ m;
        corrupted++;
        err_after_resync = 1'b0;
        if (mode == 0) next_isolated = cycle + longint'($urandom_range(1000, 600));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Source: numbered flits, go-back-N replay from the nak's number
  // ---------------------------------------------------------------------------------------------

  always @(negedge clk) begin
    if (nak_at.size() != 0 && nak_at[0] <= cycle) begin
      void'(nak_at.pop_front());
      replay_from = nak_num.pop_front();
      replay_pending = 1'b1;
    end
  end

  // Flit offered in the next cycle (set after the edge that took the current one).
  always @(posedge clk) begin
    if (rst_n && !restart && flit_valid && flit_ready) begin
      next_num <= next_num + 1;
    end
  end

  always @(negedge clk) begin
    if (restart) begin
      flit_valid = 1'b0;
      flit_replay_start = 1'b0;
    end else begin
      if (replay_pending && !(flit_valid && flit_replay_start)) begin
        replay_pending = 1'b0;
        next_num = replay_from;
        flit_replay_start = 1'b1;
      end else if (flit_valid && !flit_ready && flit_replay_start) begin
        flit_replay_start = 1'b1;
      end else begin
        flit_replay_start = flit_replay_start && !flit_ready;
      end
      flit_valid = (next_num < phase_flits) && !(pauses && $urandom_range(99, 0) < 15);
      if (flit_replay_start) flit_valid = 1'b1;
      flit = make_flit(next_num);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Receiver model (retry engine, TR8 and TR9)
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && run) begin
      if (evt_overflow) overflows++;
      if (resync_q && !resync && mode == 4) err_after_resync = 1'b1;
      resync_q = resync;
      if (rx_flit_valid) begin
        if (rx_flit_err || rx_flit_crc_bad) begin
          crc_errors++;
          if (!nak_sent) begin
            nak_sent  = 1'b1;
            nak_timer = cycle;
            naks++;
            nak_at.push_back(cycle + RTT);
            nak_num.push_back(rx_expected);
          end
        end else if (rx_flit[1:0] == FLIT_PAYLOAD) begin
          int num;
          num = int'(rx_flit[8*2+:32]);
          if (num == rx_expected) begin
            rx_expected++;
            nak_sent = 1'b0;
          end else if (num > rx_expected && !nak_sent) begin
            lost_in_step++;
            error($sformatf("flit %0d delivered while %0d was expected (NORMAL)", num, rx_expected
                  ));
          end
        end
      end
      if (nak_sent && cycle - nak_timer >= NAK_TIMEOUT) begin
        nak_timer = cycle;
        nak_timeouts++;
        nak_at.push_back(cycle + RTT);
        nak_num.push_back(rx_expected);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------

  task automatic run_phase(int g, int m);
    longint start;
    longint budget;
    int bound;
    string names[NUM_MODES] = '{
        "isolated errors",
        "1 percent of words",
        "5 percent of words",
        "20 percent of words",
        "error after each RESYNC",
        "1 percent with pauses"
    };
    @(negedge clk);
    restart = 1'b1;
    run = 1'b0;
    repeat (8) @(negedge clk);
    chan_data.delete();
    chan_valid.delete();
    chan_time.delete();
    nak_at.delete();
    nak_num.delete();
    g_code = RDI_CODE_W'(unsigned'(g));
    mode = m;
    pauses = (m == 5);
    err_permille = (m == 1 || m == 5) ? 10 : (m == 2) ? 50 : (m == 3) ? 200 : 0;
    phase_flits = FLITS_PER_PHASE;
    next_num = 0;
    replay_pending = 1'b0;
    rx_expected = 0;
    nak_sent = 1'b0;
    err_after_resync = 1'b0;
    next_isolated = cycle + 300;
    err_on = 1'b1;
    corrupted = 0;
    crc_errors = 0;
    naks = 0;
    nak_timeouts = 0;
    overflows = 0;
    lost_in_step = 0;
    dnb_adapter_sva_ring_pkg::ring_peak[0] = 0;
    restart = 1'b0;
    run = 1'b1;
    start = cycle;
    budget = longint'(FLITS_PER_PHASE) * 40 * longint'(WORD_CYCLES) + longint'(ERR_WINDOW);
    while (rx_expected < phase_flits && cycle - start < budget) begin
      @(negedge clk);
      if ((m == 3 || m == 4) && cycle - start >= ERR_WINDOW) err_on = 1'b0;
    end
    if (rx_expected < phase_flits) begin
      error($sformatf(
            "G %0d bytes, %s: %0d of %0d flits accepted within %0d cycles",
            32 << g,
            names[m],
            rx_expected,
            phase_flits,
            budget
            ));
    end
    if (overflows != 0) error($sformatf("%0d words found the ring full", overflows));
    if (crc_errors > corrupted) begin
      error($sformatf("%0d flit errors from %0d corrupted words", crc_errors, corrupted));
    end
    bound = tg6_bound();
    if (dnb_adapter_sva_ring_pkg::ring_peak[0] > bound) begin
      error($sformatf(
            "the ring held %0d words, above the bound of %0d",
            dnb_adapter_sva_ring_pkg::ring_peak[0],
            bound
            ));
    end
    if (dnb_adapter_sva_ring_pkg::ring_peak[0] > peak_total) begin
      peak_total = dnb_adapter_sva_ring_pkg::ring_peak[0];
    end
    $display("G %0d bytes, %s: %0d cycles, %0d corrupted words, %0d flit errors, %0d naks %s",
             32 << g, names[m], cycle - start, corrupted, crc_errors, naks,
             $sformatf("(%0d nak timeouts), ring peak %0d words (bound %0d, ring %0d)",
                       nak_timeouts, dnb_adapter_sva_ring_pkg::ring_peak[0], bound,
                       dnb_adapter_sva_ring_pkg::ring_words[0]));
  endtask

  initial begin
    int g_first;
    rst_n = 1'b0;
    restart = 1'b1;
    run = 1'b0;
    g_code = '0;
    mode = 1;
    flit_valid = 1'b0;
    flit = '0;
    flit_replay_start = 1'b0;
    slot_phase = 0;
    pl_valid = 1'b0;
    pl_data = '0;
    repeat (4) @(posedge clk);
    rst_n   = 1'b1;
    g_first = rdi_code(CFG);
    $display("tb_f68_rx_ring: %0d-byte words, a word every %0d cycles, ring %0d words", WORD_BYTES,
             WORD_CYCLES, dnb_adapter_sva_ring_pkg::ring_words[0]);
    // 128-byte words run with G of one word only: against a wider G the transmit gearbox cannot
    // keep a word ready at every slot inside a block, and the PHY's zero word splits a flit (a
    // difference from the specification in the unit document, not a matter of the ring).
    for (int g = g_first; g <= ((WORD_BYTES == 128) ? g_first : RDI_CODE_MAX - 1); g++) begin
      for (int m = 0; m < NUM_MODES; m++) run_phase(g, m);
    end
    $display("ring peak over all phases %0d of %0d words (bound %0d)", peak_total,
             dnb_adapter_sva_ring_pkg::ring_words[0], tg6_bound());
    if (errors == 0) $display("TEST PASSED: tb_f68_rx_ring");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
