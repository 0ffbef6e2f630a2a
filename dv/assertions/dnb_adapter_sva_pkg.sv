// dnb_adapter_sva_pkg: records shared by the adapter checkers of the two dies (at the end: the
// replay starts counted by dnb_retry_engine_sva). Each dnb_adapter_sva
// instance claims a slot at time zero; per slot and beat number (modulo 256, the sequence space)
// it keeps the signature of the FDI beat taken under that number and whether it is valid. The
// partner's instance compares its deliveries against them. The retry window (at most 128 flits)
// keeps a record alive until the partner has delivered its beat.
package dnb_adapter_sva_pkg;

  localparam int MAX_SLOTS = 2;
  localparam int NUM_SEQ = 256;

  // The records of one slot, created when the slot is claimed: written only by the always_ff
  // of the checker that claimed it (record, drop_all), read by its partner's (sig_equal). One
  // object per slot, so that no variable has two writing processes.
  class slot_records;
    logic [31:0] sig[NUM_SEQ];
    bit sig_valid[NUM_SEQ];
  endclass

  int slots = 0;
  slot_records recs[MAX_SLOTS];

  // A new slot, or -1 when more adapters than MAX_SLOTS are bound.
  function automatic int claim();
    int s;
    s = slots;
    slots++;
    if (s >= MAX_SLOTS) return -1;
    recs[s] = new();
    return s;
  endfunction

  // The cross-die check runs only with exactly two adapters (the two-die testbench).
  function automatic bit paired();
    return slots == MAX_SLOTS;
  endfunction

  function automatic void record(int s, int num, logic [31:0] value);
    recs[s].sig[num%NUM_SEQ] = value;
    recs[s].sig_valid[num%NUM_SEQ] = 1'b1;
  endfunction

  function automatic void drop_all(int s);
    for (int k = 0; k < NUM_SEQ; k++) recs[s].sig_valid[k] = 1'b0;
  endfunction

  // A delivery matches when the sender's record of that number holds the same signature; a
  // record dropped by the sender's link reset is not checked.
  function automatic bit sig_equal(int s, int num, logic [31:0] value);
    if (!recs[s].sig_valid[num%NUM_SEQ]) return 1'b1;
    return recs[s].sig[num%NUM_SEQ] == value;
  endfunction

  // Replay starts per die (0 A, 1 B) and cause (0 nak, 1 replay timer, 2 return to ACTIVE), and
  // how many of them restarted a running replay; written by dnb_retry_engine_sva, read by tests.
  localparam int NUM_DIES = 2;
  localparam int NUM_CAUSES = 3;
  longint replays[NUM_DIES][NUM_CAUSES] = '{default: 0};
  longint replays_running[NUM_DIES][NUM_CAUSES] = '{default: 0};

  // Per die: link_active of the retry engine in the current cycle, and the escalation requests
  // (0 retrain, 1 link error) it has made.
  logic link_active[NUM_DIES] = '{default: 1'b0};
  longint escalations[NUM_DIES][2] = '{default: 0};

  // Per die, written by dnb_adapter_sva_nop, read by tests: flits the retry engine handed to the
  // gearbox by type (NOP, payload), FDI beats taken, and the receiver's NAK_SENT: whether it is in
  // it now, since which cycle, how many times it was entered and its longest stay in cycles (a
  // stay still running counts up to the current cycle), all since the last nak_sent_clear().
  longint nop_tx[NUM_DIES] = '{default: 0};
  longint payload_tx[NUM_DIES] = '{default: 0};
  longint beats_taken[NUM_DIES] = '{default: 0};
  bit in_nak_sent[NUM_DIES] = '{default: 1'b0};
  longint nak_sent_since[NUM_DIES] = '{default: 0};
  longint nak_sent_entries[NUM_DIES] = '{default: 0};
  longint nak_sent_longest[NUM_DIES] = '{default: 0};
  longint obs_cycle[NUM_DIES] = '{default: 0};

  function automatic void nak_sent_clear(int d);
    nak_sent_entries[d] = 0;
    nak_sent_longest[d] = 0;
    if (in_nak_sent[d]) nak_sent_since[d] = obs_cycle[d];
  endfunction

  // Clear every count of die d (a test that measures from a point of its own).
  function automatic void obs_clear(int d);
    nop_tx[d] = 0;
    payload_tx[d] = 0;
    beats_taken[d] = 0;
    nak_sent_clear(d);
  endfunction

  function automatic longint nak_sent_longest_now(int d);
    longint l;
    l = nak_sent_longest[d];
    if (in_nak_sent[d] && obs_cycle[d] - nak_sent_since[d] > l)
      l = obs_cycle[d] - nak_sent_since[d];
    return l;
  endfunction

  // FDI beats with foreign identifiers, put on die d's transmit FDI by dnb_adapter_sva_inject at a
  // test's request: inject_req[d] beats still to send with protocol ID inject_proto[d] and, if
  // inject_stack_flip[d], the partner's stack ID inverted; fdi_injected[d] is 1 while such a beat
  // is on the FDI (the FDI checker exempts it from the identifier rules); injected[d] counts them.
  int inject_req[NUM_DIES] = '{default: 0};
  logic [1:0] inject_proto[NUM_DIES] = '{default: 2'd0};
  bit inject_stack_flip[NUM_DIES] = '{default: 1'b0};
  bit fdi_injected[NUM_DIES] = '{default: 1'b0};
  int injected[NUM_DIES] = '{default: 0};

  // A test's request for one such beat on die d's transmit FDI.
  function automatic void inject_request(int d, logic [1:0] proto, bit stack_flip);
    inject_proto[d] = proto;
    inject_stack_flip[d] = stack_flip;
    inject_req[d] = 1;
  endfunction

  // The number of such beats put on die d's transmit FDI so far.
  function automatic int injected_count(int d);
    return injected[d];
  endfunction

  // Whether a requested beat of die d is still to be put on its FDI.
  function automatic bit inject_pending(int d);
    return inject_req[d] > 0;
  endfunction

  // dnb_adapter_sva_inject puts a beat of die d on the FDI (start) and takes it off (done).
  function automatic void inject_start(int d);
    fdi_injected[d] = 1'b1;
    inject_req[d]--;
  endfunction

  function automatic void inject_done(int d);
    fdi_injected[d] = 1'b0;
    injected[d]++;
  endfunction

  // Per die: the phase of the adapter LSM in the current cycle (dnb_lsm_pm_sva, for tests that
  // act at a step of the PM handshake), and the outcome of each of its PM handshakes (a handshake
  // starts with an LM_PM_REQ sent or taken; 0: back to ACTIVE.RUN, 1: the power state entered).
  // Both dies must reach the same outcome in the same order; a handshake abandoned otherwise (a
  // retrain, a link error, the handshake timeout) ends the comparison for the rest of the run.
  localparam int MAX_PM_OUTCOMES = 4096;
  int lsm_phase[NUM_DIES] = '{default: 0};
  // PM entry aborts per die and phase of the decision (0 PM_DRAIN, 1 PM_WAIT, 2 PM_REMOTE).
  int pm_aborts_in[NUM_DIES][3] = '{default: '{default: 0}};
  byte pm_outcome[NUM_DIES][MAX_PM_OUTCOMES];
  int pm_outcomes[NUM_DIES] = '{default: 0};
  bit pm_compare_off = 1'b0;

  // The PM checker of die d records its phase and an abort decided in checker slot slot; tests
  // read them.
  function automatic void set_lsm_phase(int d, int ph);
    if (d >= 0 && d < NUM_DIES) lsm_phase[d] = ph;
  endfunction

  function automatic int lsm_phase_of(int d);
    return (d >= 0 && d < NUM_DIES) ? lsm_phase[d] : 0;
  endfunction

  function automatic void count_pm_abort(int d, int slot);
    if (d >= 0 && d < NUM_DIES && slot >= 0 && slot < 3) pm_aborts_in[d][slot]++;
  endfunction

  function automatic int pm_aborts_of(int d, int slot);
    return (d >= 0 && d < NUM_DIES && slot >= 0 && slot < 3) ? pm_aborts_in[d][slot] : 0;
  endfunction

  // Record outcome o (0, 1; anything else ends the comparison) of die d's next handshake; returns
  // 0 when it differs from the partner's outcome of the same handshake.
  function automatic bit pm_outcome_record(int d, int o);
    int k;
    if (d < 0 || d >= NUM_DIES || pm_compare_off) return 1'b1;
    if (o != 0 && o != 1) begin
      pm_compare_off = 1'b1;
      return 1'b1;
    end
    k = pm_outcomes[d];
    if (k >= MAX_PM_OUTCOMES) return 1'b1;
    pm_outcome[d][k] = byte'(o);
    pm_outcomes[d]++;
    if (pm_outcomes[1-d] > k && pm_outcome[1-d][k] != byte'(o)) return 1'b0;
    return 1'b1;
  endfunction

  // The die of a bound instance: 1 when its path names u_die_b (the two-die testbench), else 0.
  function automatic int die_of(string path);
    for (int i = 0; i + 7 <= path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_die_b") return 1;
    end
    return 0;
  endfunction

  function automatic void count_replay(int die, int cause, logic running);
    if (die < 0 || die >= NUM_DIES || cause < 0 || cause >= NUM_CAUSES) return;
    replays[die][cause]++;
    if (running === 1'b1) replays_running[die][cause]++;
  endfunction

endpackage
