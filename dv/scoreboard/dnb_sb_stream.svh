// dnb_sb_stream: the AXI4-Stream half of the end-to-end scoreboard (chapter "Protocol layer",
// section "AXI4-Stream mapping"), owned by dnb_scoreboard, which passes it the model's predictions
// (expect_stream()), link losses (link_lost()) and the transfers received on each die's m_axis
// (received()). Checks: every expected transfer arrives at the partner's m_axis exactly once, in
// acceptance order across every TID and TDEST, with its TDATA, TSTRB, TKEEP, TLAST, TID, TDEST and
// TUSER; a transfer at risk (link loss) may be missing, but nothing arrives out of order, twice or
// unexpected. It also measures, per direction, the time from each transfer's s_axis handshake to
// its m_axis handshake in link-clock cycles (lat_max, lat_sum, lat_count; clear_latency() restarts
// the statistics) and counts transfers per TDEST.
class dnb_sb_stream;

  localparam int MAX_LISTED = 8;
  localparam int MAX_DEST = 1 << AXIS_DEST_W;

  string name;
  dnb_die die[NUM_DIES];
  string dn[NUM_DIES] = '{"A", "B"};
  int lclk_ps;

  // Expected transfers per destination die, in the source's acceptance order.
  protected dnb_ref_exp_stream exp_q[NUM_DIES][$];

  // Counts and latency per destination die
  longint expected[NUM_DIES] = '{default: 0};
  longint received_count[NUM_DIES] = '{default: 0};
  longint lost_at_risk[NUM_DIES] = '{default: 0};
  longint per_dest[NUM_DIES][MAX_DEST];
  real lat_max[NUM_DIES] = '{default: 0.0};
  real lat_sum[NUM_DIES] = '{default: 0.0};
  longint lat_count[NUM_DIES] = '{default: 0};

  function new(string name, dnb_die die_a, dnb_die die_b, int lclk_ps);
    this.name = name;
    die[DIE_A] = die_a;
    die[DIE_B] = die_b;
    this.lclk_ps = lclk_ps;
    foreach (per_dest[d]) begin
      for (int k = 0; k < $size(per_dest[d]); k++) per_dest[d][k] = 0;
    end
  endfunction

  function void fail(string msg);
    dnb_tb_log::fail({name, ": ", msg});
  endfunction

  function void info(string msg, int lvl = 1);
    dnb_tb_log::info(name, msg, lvl);
  endfunction

  function void expect_stream(dnb_ref_exp_stream e);
    expected[e.dst_die]++;
    exp_q[e.dst_die].push_back(e);
  endfunction

  function void link_lost();
    foreach (exp_q[d]) begin
      for (int i = 0; i < $size(exp_q[d]); i++) exp_q[d][i].at_risk = 1'b1;
    end
  endfunction

  function void clear_latency();
    foreach (lat_max[d]) begin
      lat_max[d]   = 0.0;
      lat_sum[d]   = 0.0;
      lat_count[d] = 0;
    end
  endfunction

  // A transfer received on die d's m_axis, at its handshake.
  function void received(int d, dnb_axis_txn t);
    string diff;
    received_count[d]++;
    per_dest[d][int'(t.tdest)]++;
    while (exp_q[d].size() != 0) begin
      dnb_ref_exp_stream e;
      real lat;
      e = exp_q[d][0];
      diff = e.diff(t);
      if (diff == "") begin
        void'(exp_q[d].pop_front());
        lat = ($realtime - e.accept_time) / real'(lclk_ps);
        if (lat > lat_max[d]) lat_max[d] = lat;
        lat_sum[d] += lat;
        lat_count[d]++;
        return;
      end
      if (!e.at_risk) begin
        fail($sformatf(
             "die %s m_axis: transfer out of order, wrong or extra: expected %s;%s",
             dn[d],
             e.text(),
             diff
             ));
        void'(exp_q[d].pop_front());
        return;
      end
      // A transfer at risk that did not arrive: discarded at link loss (S4).
      lost_at_risk[d]++;
      void'(exp_q[d].pop_front());
    end
    fail($sformatf("die %s m_axis: transfer with none expected: %s", dn[d], t.to_string()));
  endfunction

  // Transfers still expected that must arrive (not at risk).
  function bit busy();
    foreach (exp_q[d]) begin
      for (int i = 0; i < $size(exp_q[d]); i++) begin
        if (!exp_q[d][i].at_risk) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int pending_count();
    int n;
    n = 0;
    foreach (exp_q[d]) n += exp_q[d].size();
    return n;
  endfunction

  function void list_pending();
    foreach (exp_q[d]) begin
      for (int i = 0; i < $size(exp_q[d]); i++) begin
        if (i < MAX_LISTED) $display("%s: not arrived yet: %s", name, exp_q[d][i].text());
      end
    end
  endfunction

  function void report();
    foreach (exp_q[d]) begin
      int o;
      int dests;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      dests = 0;
      for (int k = 0; k < $size(per_dest[d]); k++) begin
        if (per_dest[d][k] != 0) dests++;
      end
      info($sformatf(
           "%s->%s: %0d stream transfers expected, %0d received on %0d TDEST values, %s",
           dn[o],
           dn[d],
           expected[d],
           received_count[d],
           dests,
           $sformatf(
               "%0d at risk not delivered", lost_at_risk[d] + longint'(exp_q[d].size())
           )
           ));
    end
    if (busy()) begin
      list_pending();
      fail("stream transfers missing at the end of the test");
    end
  endfunction

endclass
