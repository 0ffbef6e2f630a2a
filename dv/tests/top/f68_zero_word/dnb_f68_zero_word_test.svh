// f68_zero_word: the F68 transmit gearbox's count of the zero words the logical PHY inserts, with
// flits flowing both ways, on the mixed pair (dv/tb/tb_mixed.f). Only a die whose RDI word is
// narrower than the granule G sends zero words: with equal RDI widths on both dies a block is one
// word and none can occur (chapter "Logical PHY", "Width gearbox and RDI ready"), so a pair of one
// configuration cannot reach the case; the RF-control die B (32-byte words) against the
// Baseband-DFE die A (256-byte words) has G = 256 (chapter "Die-to-die adapter", TG1), F68 the
// only common format. Whenever die B's flit stream pauses inside a block of 8 words, its PHY sends
// a zero word for each word boundary without lp_valid, and the gearbox must count it in its stream
// position so that its PDS and zero fill end at the partner's multiple of G (TG2, TG3). The
// protocol widths differ, so no AXI4 message crosses; the flits are FDI beats that
// dnb_adapter_sva_inject puts on each die's transmit FDI (protocol ID 1, 2, 3 or a foreign stack
// ID, zero payload), NUM_BEATS per die: first single beats 100 to 200 cycles apart, then bursts of
// 1 to 6 beats with gaps of 0 to 40 cycles, so that the streams pause at every phase of a block.
// Checks: LINK_PARAMS.FORMAT F68 on both dies; per phase (counter changes printed first): every
// beat was put on the FDI; the partner's unpacker dropped every one (CNT_ID_DROP rose by exactly
// the beats sent, a late one waited for: none lost or made up); no flit error on either die
// (CNT_CRC_ERR, CNT_FRAMING_ERR, naks, replays and retrains unchanged: a misplaced flit would fail
// its CRC at the receiver); CNT_FLIT_RX of each die rose by the partner's CNT_FLIT_TX (payload,
// NOP and PDS flits, every one received intact); the link stayed up.
class dnb_f68_zero_word_test extends dnb_traffic_test_base;

  localparam int C_FLIT_TX = 0;
  localparam int C_FLIT_RX = 1;
  localparam int C_CRC_ERR = 2;
  localparam int C_NAK_TX = 3;
  localparam int C_NAK_RX = 4;
  localparam int C_REPLAY = 5;
  localparam int C_FRAMING_ERR = 7;
  localparam int C_ID_DROP = 10;
  localparam int C_RETRAIN = 13;
  localparam int NUM_CNT = 17;
  localparam int INJECT_TIMEOUT = 20_000;
  localparam int SETTLE_LIMIT = 20_000;
  int num_beats = 300;  // per die, plusarg +NUM_BEATS
  int sent[NUM_DIES] = '{default: 0};

  function new();
    void'($value$plusargs("NUM_BEATS=%d", num_beats));
  endfunction

  virtual function string name();
    return "f68_zero_word";
  endfunction

  virtual task configure();
    if (dnb_pkg::rdi_bytes(die[DIE_A].cfg) == dnb_pkg::rdi_bytes(die[DIE_B].cfg)) begin
      fail("this test needs dies of different RDI widths (dv/tb/tb_mixed.f)");
    end
    super.configure();
  endtask

  // n beats with foreign identifiers on die d's transmit FDI: in bursts of 1 to burst_max beats,
  // with gaps of gap_min to gap_max cycles after each burst.
  task inject_beats(int d, int n, int burst_max, int gap_min, int gap_max);
    int target;
    target = sent[d] + n;
    while (sent[d] < target) begin
      int burst;
      burst = int'($urandom_range(unsigned'(burst_max), 1));
      for (int k = 0; k < burst && sent[d] < target; k++) begin
        int done;
        longint deadline;
        int kind;
        kind = int'($urandom_range(3, 0));
        done = dnb_adapter_sva_pkg::injected_count(d);
        dnb_adapter_sva_pkg::inject_request(d, 2'(unsigned'(kind)), kind == 0);
        deadline = die[DIE_A].cycles() + INJECT_TIMEOUT;
        while (dnb_adapter_sva_pkg::injected_count(
            d
        ) == done) begin
          if (die[DIE_A].cycles() > deadline) begin
            fail($sformatf("die %s: no FDI slot for a beat with foreign identifiers", die[d].name));
          end
          die[d].wait_lclk(1);
        end
        sent[d]++;
      end
      die[d].wait_lclk(int'($urandom_range(unsigned'(gap_max), unsigned'(gap_min))));
    end
  endtask

  task read_counters(output longint c[NUM_DIES][NUM_CNT]);
    reg_data_t v;
    foreach (die[d]) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        read_counter(die[d], i, v);
        c[d][i] = longint'(v);
      end
    end
  endtask

  // One phase: n beats per die at once; then every counter change of both dies printed, then
  // checked. A beat still on its way is waited for (at most SETTLE_LIMIT cycles).
  task phase(string what, int n, int burst_max, int gap_min, int gap_max);
    longint c0[NUM_DIES][NUM_CNT];
    longint c1[NUM_DIES][NUM_CNT];
    longint d1[NUM_DIES][NUM_CNT];
    int sent0[NUM_DIES];
    int pending;
    longint deadline;
    bit settled;
    read_counters(c0);
    sent0   = sent;
    pending = NUM_DIES;
    foreach (die[i]) begin
      automatic int d = i;
      fork
        begin
          inject_beats(d, n, burst_max, gap_min, gap_max);
          pending--;
        end
      join_none
    end
    wait (pending == 0);
    // The last flits, their acks and the counter events settle; a late beat is waited for.
    die[DIE_A].wait_lclk(2000);
    deadline = die[DIE_A].cycles() + SETTLE_LIMIT;
    do begin
      read_counters(c1);
      settled = 1'b1;
      foreach (die[d]) begin
        int o;
        o = (d == DIE_A) ? DIE_B : DIE_A;
        if (c1[d][C_ID_DROP] - c0[d][C_ID_DROP] != longint'(sent[o] - sent0[o])) settled = 1'b0;
      end
      if (!settled) die[DIE_A].wait_lclk(500);
    end while (!settled && die[DIE_A].cycles() < deadline);
    foreach (die[d]) begin
      string line;
      line = "";
      for (int i = 0; i < NUM_CNT; i++) begin
        d1[d][i] = c1[d][i] - c0[d][i];
        if (d1[d][i] != 0) line = {line, $sformatf(" %0d:+%0d", i, d1[d][i])};
      end
      info($sformatf(
           "%s: die %s sent %0d beats; counter changes (index:change)%s",
           what,
           die[d].name,
           sent[d] - sent0[d],
           line
           ), 0);
    end
    foreach (die[d]) begin
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      if (d1[d][C_ID_DROP] != longint'(sent[o] - sent0[o])) begin
        fail($sformatf(
             "%s: die %s: CNT_ID_DROP rose by %0d, the partner sent %0d beats",
             what,
             die[d].name,
             d1[d][C_ID_DROP],
             sent[o] - sent0[o]
             ));
      end
      for (int i = 0; i < NUM_CNT; i++) begin
        if ((i == C_CRC_ERR || i == C_NAK_TX || i == C_NAK_RX || i == C_REPLAY ||
             i == C_FRAMING_ERR || i == C_RETRAIN) && d1[d][i] != 0) begin
          fail($sformatf(
               "%s: die %s: link counter %0d rose by %0d on a clean link",
               what,
               die[d].name,
               i,
               d1[d][i]
               ));
        end
      end
      if (d1[d][C_FLIT_RX] != d1[o][C_FLIT_TX]) begin
        fail($sformatf(
             "%s: die %s: CNT_FLIT_RX rose by %0d, the partner's CNT_FLIT_TX by %0d",
             what,
             die[d].name,
             d1[d][C_FLIT_RX],
             d1[o][C_FLIT_TX]
             ));
      end
    end
  endtask

  virtual task body();
    reg_data_t v;
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, FORMAT_F68,
                   "LINK_PARAMS.FORMAT");
      die[d].apb.write(REG_IRQ_STATUS, 32'(1'b1) << IRQ_LINK_DOWN);
    end
    // Single beats far apart: each flit followed by a pause (PDS, zero fill).
    phase("single beats", num_beats / 5, 1, 100, 200);
    // Bursts and short gaps: pauses at every phase of a block.
    phase("bursts", num_beats - num_beats / 5, 6, 0, 40);
    foreach (die[d]) begin
      die[d].apb.read(REG_IRQ_STATUS, v);
      if (v[IRQ_LINK_DOWN]) fail($sformatf("die %s: link went down", die[d].name));
    end
  endtask

endclass
