// strm_tdest: AXI4-Stream transfers in both directions at once on a pair of equal dies trained with
// lane skew (Baseband-DFE; strm_tdest_rfctl runs it on RF-control), spread over every TDEST value
// of the die's width, with random TID, TUSER and TLAST, and sparse TKEEP (null bytes) and TSTRB
// (position bytes) on a third of the transfers each, some transfers with every keep bit clear. The
// sources send back to back in bursts and with gaps; the sinks hold TREADY low for long stretches
// (m_axis backpressure, which the stream credits must hold back without loss) and release it.
// Checks (scoreboard, fed by the reference model): every transfer arrives once at the partner's
// m_axis, in acceptance order across every TID and TDEST, with TDATA, TSTRB, TKEEP, TLAST, TID,
// TDEST and TUSER unchanged; the transfers of every TDEST value used arrive (counted per TDEST).
class dnb_strm_tdest_test extends dnb_traffic_test_base;

  int num_stream = 1500;  // per direction, plusarg +NUM_STREAM
  protected int sent_dest[NUM_DIES][int];
  protected bit backpressure_on = 1'b1;

  function new();
    void'($value$plusargs("NUM_STREAM=%d", num_stream));
  endfunction

  virtual function string name();
    return "strm_tdest";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != die[DIE_B].cfg) fail("this test needs two dies of one configuration");
    super.configure();
    foreach (die[d]) begin
      src[d].gap_pct = 10;
      src[d].gap_max = 8;
      sink[d].ready_pct = 100;
    end
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        backpressure(dd);
      join_none
    end
  endtask

  // Stretches of m_axis TREADY low (up to 400 cycles), of random TREADY and of TREADY high.
  protected task backpressure(int d);
    while (backpressure_on) begin
      int pick;
      pick = int'($urandom_range(2, 0));
      sink[d].ready_pct = (pick == 0) ? 0 : (pick == 1) ? 30 : 100;
      die[d].wait_lclk(int'($urandom_range(400, 50)));
    end
  endtask

  virtual task body();
    foreach (die[d]) begin
      int dest_max;
      dest_max = (1 << die[d].cfg.axis_dest_w) - 1;
      for (int i = 0; i < num_stream; i++) begin
        dnb_axis_txn t;
        t = random_stream(die[d], 33, 33, dest_max);
        if ($urandom_range(49, 0) == 0) begin
          t.keep = '0;
          t.strb = '0;
        end
        sent_dest[d][int'(t.tdest)] = 1;
        src[d].put(t);
      end
    end
    info($sformatf("%0d stream transfers queued per direction", num_stream), 0);
    wait_streams_idle(longint'(num_stream) * 60 + 40_000);
    backpressure_on = 1'b0;
    die[DIE_A].wait_lclk(500);
    foreach (die[d]) sink[d].ready_pct = 100;
    info($sformatf("stream sent at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

  virtual task check_end();
    super.check_end();
    foreach (die[d]) begin
      int o;
      int sent[int];  // TDEST values sent by die d
      o = (d == DIE_A) ? DIE_B : DIE_A;
      sent = sent_dest[d];
      foreach (sent[k]) begin
        if (sb.stream.per_dest[o][k] == 0) begin
          fail($sformatf("TDEST %0d sent by die %s never arrived", k, die[d].name));
        end
      end
      info($sformatf("die %s sent on %0d TDEST values", die[d].name, sent_dest[d].num()), 0);
    end
  endtask

endclass
