// dnb_perf_trace: credit-loop trace of one die, for the mixed-pair throughput budget (chapter
// "Latency and throughput budget", section "Mixed pair"). Off unless the plusarg +PERF_TRACE is
// given; then it records, in link-clock cycles after link up, the stages of every W beat and
// credit return and of every payload flit into dnb_perf_trace_pkg, counts stalls and zero words,
// and the last instance to finish prints the report of both directions (PERF_TRACE lines). It
// checks nothing. Attached with the bind at the end of this file.
module dnb_perf_trace #(
    parameter dnb_pkg::cfg_t CFG   = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int unsigned   RDI_W = 256
) (
    input logic lclk,
    input logic l_rst_n,
    input logic link_up,
    // FDI
    input logic fdi_lp_valid,
    input logic fdi_pl_trdy,
    input logic fdi_pl_valid,
    // Retry engine to transmit gearbox, receive gearbox to retry engine
    input logic gb_tx_valid,
    input logic gb_tx_ready,
    input logic [1:0] gb_tx_type,
    input logic gb_rx_valid,
    input logic gb_rx_err,
    input logic [1:0] gb_rx_type,
    input logic [dnb_pkg::SEQ_W-1:0] retry_next_seq,
    input logic [dnb_pkg::SEQ_W-1:0] retry_una,
    input logic evt_pds,
    // RDI
    input logic rdi_lp_valid,
    input logic rdi_pl_trdy,
    input logic [RDI_W-1:0] rdi_lp_data,
    input logic rdi_pl_valid,
    input logic [RDI_W-1:0] rdi_pl_data,
    // TX bridge: WREQ_DATA credit taken, available count, credit return received
    input logic w_take,
    input logic [dnb_pkg::CREDIT_W-1:0] w_available,
    input logic cred_rx_valid,
    // RX bridge: WREQ_DATA ingress writes (two per cycle at most) and reads, credit-return message
    input logic [1:0] w_push,
    input logic w_pop,
    input logic cred_valid,
    input logic cred_ready,
    input logic [63:0] cred_data
);

  bit enabled;
  int die;
  real t;
  real period;
  real last_edge;
  int edges;
  logic [dnb_pkg::SEQ_W-1:0] outstanding;

  initial begin
    string path;
    enabled = $test$plusargs("PERF_TRACE");
    path = $sformatf("%m");
    die = 0;
    for (int i = 0; i + 8 <= path.len(); i++) begin
      if (path.substr(i, i + 7) == "u_die_b.") die = 1;
    end
    edges = 0;
    period = 1.0;
    last_edge = 0.0;
    if (enabled) dnb_perf_trace_pkg::present++;
  end

  always @(posedge lclk) begin
    if (enabled) begin
      if (edges == 1) period = $realtime - last_edge;
      last_edge = $realtime;
      if (edges < 2) edges++;
      t = $realtime / period;
      if (l_rst_n && link_up) begin
        dnb_perf_trace_pkg::cycles[die]++;
        if (!fdi_lp_valid) dnb_perf_trace_pkg::fdi_idle[die]++;
        if (fdi_lp_valid && !fdi_pl_trdy) dnb_perf_trace_pkg::fdi_stall[die]++;
        if (w_available == '0) dnb_perf_trace_pkg::wdata_empty[die]++;
        outstanding = dnb_pkg::SEQ_W'(retry_next_seq - retry_una);
        dnb_perf_trace_pkg::retry_sum[die] += longint'(outstanding);
        if (int'(outstanding) >= CFG.retry_flits) begin
          dnb_perf_trace_pkg::retry_full[die]++;
        end
        if (evt_pds) dnb_perf_trace_pkg::pds[die]++;
        if (rdi_lp_valid && rdi_pl_trdy) begin
          dnb_perf_trace_pkg::rdi_tx_words[die]++;
          if (rdi_lp_data == '0) dnb_perf_trace_pkg::rdi_tx_zero[die]++;
        end
        if (rdi_pl_valid) begin
          dnb_perf_trace_pkg::rdi_rx_words[die]++;
          if (rdi_pl_data == '0) dnb_perf_trace_pkg::rdi_rx_zero[die]++;
        end
        if (fdi_lp_valid && fdi_pl_trdy) dnb_perf_trace_pkg::fdi_tx[die].push_back(t);
        if (fdi_pl_valid) dnb_perf_trace_pkg::fdi_rx[die].push_back(t);
        if (gb_tx_valid && gb_tx_ready && gb_tx_type == dnb_pkg::FLIT_PAYLOAD) begin
          dnb_perf_trace_pkg::gb_in[die].push_back(t);
        end
        if (gb_rx_valid && !gb_rx_err && gb_rx_type == dnb_pkg::FLIT_PAYLOAD) begin
          dnb_perf_trace_pkg::gb_out[die].push_back(t);
        end
        if (w_take) dnb_perf_trace_pkg::w_take[die].push_back(t);
        for (int s = 0; s < 2; s++) begin
          if (w_push[s]) dnb_perf_trace_pkg::w_push[die].push_back(t);
        end
        if (w_pop) dnb_perf_trace_pkg::w_pop[die].push_back(t);
        if (cred_valid && cred_ready) begin
          dnb_perf_trace_pkg::cred_take[die].push_back(t);
          dnb_perf_trace_pkg::cred_wdata[die].push_back(int'(cred_data[23:16]));
        end
        if (cred_rx_valid) dnb_perf_trace_pkg::cred_rx[die].push_back(t);
      end
    end
  end

  final begin
    if (enabled) dnb_perf_trace_pkg::report();
  end

endmodule

bind dnb_d2d_top dnb_perf_trace #(
    .CFG  (CFG),
    .RDI_W(dnb_pkg::rdi_bytes(CFG) * 8)
) u_perf_trace (
    .lclk          (lclk),
    .l_rst_n       (l_rst_n),
    .link_up       (u_link.link_up),
    .fdi_lp_valid  (u_fdi.lp_valid),
    .fdi_pl_trdy   (u_fdi.pl_trdy),
    .fdi_pl_valid  (u_fdi.pl_valid),
    .gb_tx_valid   (u_adapter.tx_flit_valid),
    .gb_tx_ready   (u_adapter.tx_flit_ready),
    .gb_tx_type    (u_adapter.tx_flit[1:0]),
    .gb_rx_valid   (u_adapter.rx_flit_valid),
    .gb_rx_err     (u_adapter.rx_flit_err),
    .gb_rx_type    (u_adapter.rx_flit[1:0]),
    .retry_next_seq(u_adapter.u_retry.u_tx_ctrl.next_seq_q),
    .retry_una     (u_adapter.u_retry.u_tx_ctrl.una_q),
    .evt_pds       (u_adapter.evt_pds),
    .rdi_lp_valid  (u_rdi.lp_valid),
    .rdi_pl_trdy   (u_rdi.pl_trdy),
    .rdi_lp_data   (u_rdi.lp_data),
    .rdi_pl_valid  (u_rdi.pl_valid),
    .rdi_pl_data   (u_rdi.pl_data),
    .w_take        (u_tx_bridge.u_lclk.take[dnb_pkg::POOL_WREQ_DATA]),
    .w_available   (u_tx_bridge.u_lclk.u_credits.available[dnb_pkg::POOL_WREQ_DATA]),
    .cred_rx_valid (u_credit_rx.valid),
    .w_push        (u_rx_bridge.u_lclk.in_valid[dnb_rx_pkg::Q_W]),
    .w_pop         (u_rx_bridge.u_lclk.freed[dnb_rx_pkg::Q_W]),
    .cred_valid    (u_cred_msg.valid),
    .cred_ready    (u_cred_msg.ready),
    .cred_data     (u_cred_msg.data[63:0])
);
