// perf_failover_bbdfe: the payload target of perf_stream on the link a module failover leaves
// (chapter "Link training state machine", section "Module failover"; chapter "Latency and
// throughput budget"). On a Baseband-DFE pair the forwarded clock of module 1 toward die B stops
// on the idle link: the retrain fails module 1 over and the link runs on module 0 alone (checked:
// LINK_PARAMS.MODULE_MASK 0x1 on both dies), 64 lanes at 8 GT/s, 128 bytes per link-clock cycle
// per direction (gearbox 2: one 256-byte flit every two strobes). Then perf_stream runs as on the
// full link: the idle latencies (the AXI-to-AXI one enforced; the FDI-to-FDI one printed only,
// since the gearbox of the one-module link adds a strobe to a target stated for the full link)
// and, under 4 KB writes with saturated streams in both directions, the payload per direction,
// now divided by the raw bandwidth of the remaining lanes, 128 bytes per cycle; target at least
// 85 %, enforced (+ENFORCE=axi,payload in test.cfg).
class dnb_perf_failover_bbdfe_test extends dnb_perf_stream_test;

  localparam int MODULE_BYTES = 128;  // 64 lanes x 16 bits per strobe, one module
  localparam int LOST_MODULE = 1;
  localparam int WAIT_CYCLES = 40_000;

  virtual function string name();
    return "perf_failover_bbdfe";
  endfunction

  protected virtual function real raw_bytes();
    return real'(MODULE_BYTES);
  endfunction

  task fail_over();
    reg_data_t v;
    longint deadline;
    bit done;
    die[DIE_B].afe_rx.fwd_lock_drop[LOST_MODULE] = 1'b1;
    info($sformatf(
         "forwarded clock of module %0d toward die B lost at cycle %0d",
         LOST_MODULE,
         die[DIE_A].cycles()
         ), 0);
    deadline = die[DIE_A].cycles() + WAIT_CYCLES;
    done = 1'b0;
    while (!done) begin
      done = 1'b1;
      foreach (die[d]) begin
        die[d].apb.read(REG_LINK_STATUS, v);
        if (!v[LINK_STATUS_LINK_UP]) fail($sformatf("die %s: link down", die[d].name));
        if (int'(v[LINK_STATUS_LSM_LSB+:3]) != LSM_ACTIVE ||
            int'(v[LINK_STATUS_LTSM_LSB+:5]) != LTSM_ACTIVE) begin
          done = 1'b0;
        end
        die[d].apb.read(REG_LINK_PARAMS, v);
        if (int'(v[LINK_PARAMS_MODULES_LSB+:4]) != 'h1) done = 1'b0;
      end
      if (!done && die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) dump_status(die[d]);
        fail("no failover to module 0 within the wait");
      end
      if (!done) repeat (cfg.poll_interval) @(posedge die[DIE_A].clk.pclk);
    end
    info($sformatf("ACTIVE on module 0 alone at cycle %0d", die[DIE_A].cycles()), 0);
    die[DIE_A].wait_lclk(500);
  endtask

  virtual task body();
    fail_over();
    super.body();
  endtask

endclass
