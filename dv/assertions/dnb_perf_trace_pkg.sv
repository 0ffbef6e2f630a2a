// dnb_perf_trace_pkg: event times of the credit-loop trace (dnb_perf_trace, plusarg +PERF_TRACE)
// and the report that matches them across the two dies of the testbench.
//
// Every list holds times in link-clock cycles of the die that recorded it (the two dies' link
// clocks have the same period). Events of one kind are matched by their order: the k-th payload
// flit handed to one die's FDI is the k-th delivered by the partner's FDI (no error injected), the
// i-th W beat that takes a WREQ_DATA credit is the i-th written into the partner's WREQ_DATA
// ingress buffer, and the j-th credit-return message taken by a die's packer is the j-th that
// reaches the partner's credit counters. The report prints one line per stage and direction,
// "PERF_TRACE ...", with the mean over the middle of the run (the first and last eighth of each
// list left out).
package dnb_perf_trace_pkg;

  localparam int DIES = 2;

  // Per die d: the stages of one W beat and of one credit return
  real w_take[DIES][$];  // a W beat takes a WREQ_DATA credit (TX bridge, lclk)
  real w_push[DIES][$];  // a W beat is written into the WREQ_DATA ingress buffer (RX bridge)
  real w_pop[DIES][$];  // a W beat leaves that buffer: its credit is freed
  real cred_take[DIES][$];  // the packer takes a credit-return message
  int cred_wdata[DIES][$];  // ... and its WREQ_DATA count
  real cred_rx[DIES][$];  // a credit return reaches the TX bridge's counters
  // Per die d: payload flits
  real fdi_tx[DIES][$];  // FDI transmit handshake (packer to adapter)
  real gb_in[DIES][$];  // payload flit taken by the transmit gearbox (retry engine output)
  real gb_out[DIES][$];  // payload flit leaving the receive gearbox without error
  real fdi_rx[DIES][$];  // FDI receive pl_valid (adapter to unpacker)
  // Per die d: cycle counters over the run after link up
  longint cycles[DIES];
  longint fdi_stall[DIES];  // FDI lp_valid without pl_trdy (retry buffer or gearbox full)
  longint fdi_idle[DIES];  // no FDI lp_valid
  longint wdata_empty[DIES];  // no WREQ_DATA credit available
  longint retry_full[DIES];  // outstanding flits equal to the retry buffer size
  longint retry_sum[DIES];  // sum of outstanding flits (mean = retry_sum / cycles)
  longint rdi_tx_words[DIES];  // RDI transmit words
  longint rdi_tx_zero[DIES];  // ... of them all zero (zero fill)
  longint rdi_rx_words[DIES];  // RDI receive words
  longint rdi_rx_zero[DIES];  // ... of them all zero
  longint pds[DIES];  // PDS flits written
  int reported = 0;
  bit printed = 1'b0;
  int present = 0;

  // Mean of b[i] - a[i] over the middle of the lists (matched by index).
  function automatic real mean_diff(ref real a[$], ref real b[$], output int n);
    int  m;
    int  lo;
    int  hi;
    real s;
    m  = (a.size() < b.size()) ? a.size() : b.size();
    lo = m / 8;
    hi = m - m / 8;
    s  = 0.0;
    n  = 0;
    for (int i = lo; i < hi; i++) begin
      s += b[i] - a[i];
      n++;
    end
    return (n > 0) ? s / real'(n) : 0.0;
  endfunction

  function automatic void line(string dir, string stage, real v, int n);
    $display("PERF_TRACE %s %-44s mean %7.1f lclk cycles (%0d samples)", dir, stage, v, n);
  endfunction

  // Direction x to y: W beats from die x, their credits returned by die y.
  function automatic void report_dir(int x, int y, string dir);
    real cred_of[$];  // per W beat of x: time of y's credit return that carries its credit
    real rx_of  [$];  // per W beat of x: time that return reaches x's counters
    real pop_y  [$];
    real v;
    int  n;
    int  acc;
    int  j;
    pop_y = w_pop[y];
    acc   = 0;
    j     = 0;
    for (int i = 0; i < pop_y.size(); i++) begin
      while (j < cred_wdata[y].size() && acc + cred_wdata[y][j] <= i) begin
        acc += cred_wdata[y][j];
        j++;
      end
      if (j < cred_take[y].size() && j < cred_rx[x].size()) begin
        cred_of.push_back(cred_take[y][j]);
        rx_of.push_back(cred_rx[x][j]);
      end
    end
    v = mean_diff(fdi_tx[x], gb_in[x], n);
    line(dir, "flit: FDI transmit to transmit gearbox", v, n);
    v = mean_diff(gb_in[x], gb_out[y], n);
    line(dir, "flit: transmit gearbox to partner rx gearbox", v, n);
    v = mean_diff(gb_out[y], fdi_rx[y], n);
    line(dir, "flit: receive gearbox to FDI", v, n);
    v = mean_diff(fdi_tx[x], fdi_rx[y], n);
    line(dir, "flit: FDI to FDI", v, n);
    v = mean_diff(w_take[x], w_push[y], n);
    line(dir, "W: credit taken to partner ingress write", v, n);
    v = mean_diff(w_push[y], w_pop[y], n);
    line(dir, "W: ingress write to credit freed", v, n);
    v = mean_diff(pop_y, cred_of, n);
    line(dir, "W: credit freed to return taken by packer", v, n);
    v = mean_diff(cred_of, rx_of, n);
    line(dir, "W: return taken to credit counter", v, n);
    v = mean_diff(w_take[x], rx_of, n);
    line(dir, "W: credit round trip", v, n);
  endfunction

  function automatic void report_die(int d, string name);
    real c;
    c = (cycles[d] > 0) ? real'(cycles[d]) : 1.0;
    $display(
        "PERF_TRACE die %s: %0d cycles, FDI idle %0.3f stalled %0.3f, no WREQ_DATA credit %0.3f",
        name, cycles[d], real'(fdi_idle[d]) / c, real'(fdi_stall[d]) / c,
        real'(wdata_empty[d]) / c);
    $display("PERF_TRACE die %s: retry outstanding mean %0.2f, full %0.3f; PDS %0d", name,
             real'(retry_sum[d]) / c, real'(retry_full[d]) / c, pds[d]);
    $display("PERF_TRACE die %s: RDI tx words %0d (%0d zero), rx words %0d (%0d zero)", name,
             rdi_tx_words[d], rdi_tx_zero[d], rdi_rx_words[d], rdi_rx_zero[d]);
  endfunction

  // The report of both directions, printed once: by a test before its verdict (a failing test
  // stops the simulation, and final blocks do not run then), else at the end of the simulation.
  function automatic void print();
    if (present == 0 || printed) return;
    printed = 1'b1;
    report_dir(0, 1, "A->B");
    report_dir(1, 0, "B->A");
    report_die(0, "A");
    report_die(1, "B");
  endfunction

  // Called by the final block of every trace instance; prints once both dies have finished.
  function automatic void report();
    reported++;
    if (reported == present) print();
  endfunction

endpackage
