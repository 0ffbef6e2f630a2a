// err_id_drop_f68: flits with an unsupported protocol ID or a foreign stack ID are dropped and
// counted, and the link goes on (chapter "Protocol layer", unpacking; CNT_ID_DROP of chapter
// "Register map"), RF-control pair, F68. On the quiet link after link up the test has
// dnb_adapter_sva_inject put, on each die's transmit FDI, one beat each with protocol ID 1, 2
// and 3 and one with protocol ID 0 and the partner's stack ID inverted (zero payload, in cycles
// where the packer offers nothing). The adapters carry them like any beat; the partner's
// unpacker must drop all four. Then the random writes of f68_wr_rfctl run in both directions.
// Checks: the beats were put on the FDI; CNT_ID_DROP of each die rose by exactly 4 in the quiet
// phase and not at all during the traffic; every write arrives once, in order, and is answered
// (scoreboard); and the clean-link counter checks of f68_wr_rfctl (no CRC error, nak, replay,
// escalation, retrain or credit error; CNT_FLIT_RX of each die equal to CNT_FLIT_TX of its
// partner, the dropped beats included on both sides).
class dnb_err_id_drop_f68_test extends dnb_f68_wr_rfctl_test;

  localparam int NUM_INJECT = 4;
  localparam int INJECT_TIMEOUT = 20_000;

  longint drop_quiet[NUM_DIES];

  function new();
    super.new();
    test_name = "err_id_drop_f68";
  endfunction

  task inject_all();
    longint deadline;
    reg_data_t v;
    longint drop0[NUM_DIES];
    foreach (die[d]) begin
      read_counter(die[d], C_ID_DROP, v);
      drop0[d] = longint'(v);
    end
    for (int k = 0; k < NUM_INJECT; k++) begin
      foreach (die[d]) begin
        int done;
        done = dnb_adapter_sva_pkg::injected_count(d);
        dnb_adapter_sva_pkg::inject_request(d, (k < 3) ? 2'(unsigned'(k + 1)) : 2'd0, k == 3);
        deadline = die[DIE_A].cycles() + INJECT_TIMEOUT;
        while (dnb_adapter_sva_pkg::injected_count(
            d
        ) == done) begin
          if (die[DIE_A].cycles() > deadline) begin
            fail($sformatf("die %s: no FDI slot for a beat with foreign identifiers", die[d].name));
          end
          die[d].wait_lclk(1);
        end
        die[d].wait_lclk(50);
      end
    end
    die[DIE_A].wait_lclk(500);
    foreach (die[d]) begin
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      read_counter(die[d], C_ID_DROP, v);
      drop_quiet[d] = longint'(v) - drop0[d];
      info($sformatf(
           "die %s: CNT_ID_DROP +%0d after %0d beats with foreign identifiers from %s",
           die[d].name,
           drop_quiet[d],
           NUM_INJECT,
           die[o].name
           ), 0);
      if (drop_quiet[d] != NUM_INJECT) begin
        fail($sformatf(
             "die %s: CNT_ID_DROP rose by %0d, expected %0d", die[d].name, drop_quiet[d], NUM_INJECT
             ));
      end
    end
  endtask

  // The beats go out on the quiet link before the traffic starts; the traffic phase of
  // f68_wr_rfctl counts from its own start, so its clean-link checks (CNT_ID_DROP unchanged
  // included) apply as they are.
  virtual task body();
    inject_all();
    super.body();
  endtask

endclass
