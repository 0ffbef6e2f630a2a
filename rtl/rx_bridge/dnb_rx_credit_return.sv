// dnb_rx_credit_return: pending credit counts of the six receive pools and the credit-return
// message toward the flit packer.
//
// Function: every entry that leaves an ingress buffer adds one credit to its pool's pending count
//   (at most one per pool per cycle). A return is due when a pending count, with the credit freed
//   in this cycle, reaches its threshold min(T, max(1, pool / 2)) (T = credit_threshold, 0 acting
//   as 1), or when any count is non-zero and credit_timer cycles have passed since the last return
//   was taken by the packer (the timer restarts at the first pending credit after an idle period).
//   When due and no message waits, or the waiting one is taken in this cycle, a credit-return
//   message with all six counts (this cycle's credits included) is loaded into the output
//   register and they leave the pending counts; it stays unchanged until the packer takes it.
// Latency: a credit freed in cycle t that reaches the threshold is in a message offered from
//   t + 1; back-to-back returns one per cycle (the limits are registered copies of the controls).
// Handshakes: dnb_msg_if toward the packer; valid and data from registers only.
// Reset: synchronous; flush (link down or not usable) clears the counts and the message.
module dnb_rx_credit_return #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (lclk)
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    // Link down or not usable
    input  logic                                                            flush,
    // Credits freed this cycle, index = dnb_pkg::pool_e
    input  logic          [  dnb_pkg::NUM_POOLS-1:0]                        freed,
    // Control values (register block)
    input  logic          [dnb_reg_pkg::TIMER_W-1:0]                        credit_timer,
    input  logic          [dnb_reg_pkg::LIMIT_W-1:0]                        credit_threshold,
    // Credit-return messages toward the packer
           dnb_msg_if.src                                                   cred_msg,
    // Pending counts (for the bound checker)
    output logic          [  dnb_pkg::NUM_POOLS-1:0][dnb_pkg::CREDIT_W-1:0] pending
);

  localparam int NP = dnb_pkg::NUM_POOLS;
  localparam int CW = dnb_pkg::CREDIT_W;
  localparam int TW = dnb_reg_pkg::TIMER_W;
  localparam logic [TW-1:0] TIMER_MAX = '1;

  typedef logic [NP-1:0][CW-1:0] counts_t;

  // max(1, pool / 2) per pool, in pool_e order
  function automatic counts_t half_pools(int wreq_hdr, int wreq_data, int rreq_hdr, int rsp_hdr,
                                         int rsp_data, int strm_data);
    counts_t h;
    int pools[NP];
    pools[int'(dnb_pkg::POOL_WREQ_HDR)]  = wreq_hdr;
    pools[int'(dnb_pkg::POOL_WREQ_DATA)] = wreq_data;
    pools[int'(dnb_pkg::POOL_RREQ_HDR)]  = rreq_hdr;
    pools[int'(dnb_pkg::POOL_RSP_HDR)]   = rsp_hdr;
    pools[int'(dnb_pkg::POOL_RSP_DATA)]  = rsp_data;
    pools[int'(dnb_pkg::POOL_STRM_DATA)] = strm_data;
    for (int p = 0; p < NP; p++) begin
      h[p] = CW'(unsigned'((pools[p] / 2 < 1) ? 1 : pools[p] / 2));
    end
    return h;
  endfunction

  localparam counts_t HALF_POOL = half_pools(
      CFG.pool_wreq_hdr,
      CFG.pool_wreq_data,
      CFG.pool_rreq_hdr,
      CFG.pool_rsp_hdr,
      CFG.pool_rsp_data,
      CFG.pool_strm_data
  );

  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_rx_credit_return: illegal configuration record");
  end
  if (NP != 6) begin : g_bad_pools
    $error("dnb_rx_credit_return: the credit-return message carries six pools");
  end

  counts_t                     pending_q;
  counts_t                     pending_d;
  counts_t                     limit_q;
  counts_t                     limit_d;
  counts_t                     msg_counts_q;
  logic                        msg_valid_q;
  logic                        msg_valid_d;
  logic               [TW-1:0] timer_q;
  logic               [TW-1:0] timer_d;
  logic               [TW-1:0] timer_value_q;
  logic               [CW-1:0] threshold;
  logic               [NP-1:0] at_limit;
  counts_t                     with_freed;
  logic                        any_pending;
  logic                        due;
  logic                        load;
  logic                        taken;
  dnb_pkg::cred_hdr_t          hdr;

  // ---------------------------------------------------------------------------------------------
  // Limits: registered copies of the control values, so the compare starts from flops
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    threshold = (credit_threshold == '0) ? CW'(1) : credit_threshold;
    for (int p = 0; p < NP; p++) begin
      limit_d[p] = (threshold < HALF_POOL[p]) ? threshold : HALF_POOL[p];
    end
  end

  always_ff @(posedge clk) begin
    limit_q       <= limit_d;
    timer_value_q <= credit_timer;
  end

  // ---------------------------------------------------------------------------------------------
  // Due decision and the message register
  // ---------------------------------------------------------------------------------------------
  // The credits freed in this cycle count toward the threshold and go with a message loaded in
  // it; a message taken by the packer makes room for the next one in the same cycle.
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      with_freed[p] = pending_q[p] + CW'(freed[p]);
      at_limit[p]   = (with_freed[p] >= limit_q[p]);
    end
    any_pending = (with_freed != '0);
    taken = msg_valid_q && cred_msg.ready;
    due = any_pending && ((at_limit != '0) || (timer_q >= timer_value_q));
    load = !flush && (!msg_valid_q || taken) && due;
    msg_valid_d = flush ? 1'b0 : (load || (msg_valid_q && !taken));
  end

  // A loaded message takes every pending credit with it, this cycle's included.
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      pending_d[p] = load ? '0 : with_freed[p];
    end
    if (flush) begin
      pending_d = '0;
    end
  end

  // Timer: cycles since the last message was taken; held at 0 while nothing is pending.
  always_comb begin
    if (flush || taken || (!any_pending && !msg_valid_q)) begin
      timer_d = '0;
    end else if (timer_q != TIMER_MAX) begin
      timer_d = timer_q + 1'b1;
    end else begin
      timer_d = timer_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= '0;
      msg_valid_q <= 1'b0;
      timer_q     <= '0;
    end else begin
      pending_q   <= pending_d;
      msg_valid_q <= msg_valid_d;
      timer_q     <= timer_d;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      msg_counts_q <= with_freed;
    end
  end

  always_comb begin
    hdr                                = '0;
    hdr.msg_type                       = dnb_pkg::MSG_CREDIT;
    hdr.credits.wreq_hdr               = msg_counts_q[int'(dnb_pkg::POOL_WREQ_HDR)];
    hdr.credits.wreq_data              = msg_counts_q[int'(dnb_pkg::POOL_WREQ_DATA)];
    hdr.credits.rreq_hdr               = msg_counts_q[int'(dnb_pkg::POOL_RREQ_HDR)];
    hdr.credits.rsp_hdr                = msg_counts_q[int'(dnb_pkg::POOL_RSP_HDR)];
    hdr.credits.rsp_data               = msg_counts_q[int'(dnb_pkg::POOL_RSP_DATA)];
    hdr.credits.strm_data              = msg_counts_q[int'(dnb_pkg::POOL_STRM_DATA)];
    cred_msg.valid                     = msg_valid_q;
    cred_msg.data                      = '0;
    cred_msg.data[dnb_pkg::UNIT_W-1:0] = hdr;
    cred_msg.num_units                 = '0;
    cred_msg.num_units[0]              = 1'b1;  // one unit
  end

  assign pending = pending_q;

endmodule
