// dnb_adapter_sva_ring_pkg: records of the F68 receive ring checkers (dnb_adapter_sva_ring), per
// die (0 A, 1 B), read by tests: the ring's depth in words, the most words it has held, and the
// RDI words lost because it was full (never expected; the checker's assertion fails at each).
package dnb_adapter_sva_ring_pkg;

  localparam int NUM_DIES = 2;

  int ring_words[NUM_DIES] = '{default: 0};
  int ring_peak[NUM_DIES] = '{default: 0};
  longint ring_lost[NUM_DIES] = '{default: 0};

  // The die of a bound instance: 1 when its path names u_die_b (the two-die testbench), else 0.
  function automatic int die_of(string path);
    for (int i = 0; i + 7 <= path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_die_b") return 1;
    end
    return 0;
  endfunction

endpackage
