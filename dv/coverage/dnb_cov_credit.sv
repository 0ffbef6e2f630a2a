// dnb_cov_credit: coverage of the available-credit level of each of the six partner pools
// (bound into dnb_tx_credits by dnb_cov_bind). The pool size is the value loaded at link up;
// each cycle with credits loaded the level of every pool is classed as empty (0), low (at most a
// quarter of the pool), high (above a quarter, below the pool) or full (the whole pool), and the
// covergroup is sampled. Read with --coverage-user only (chapter "Test plan", coverage).
// Latency: none. Handshakes: observes only.
module dnb_cov_credit (
    // Clock and reset (lclk)
    input logic                                                              clk,
    input logic                                                              rst_n,
    // Link status and pool sizes at load
    input logic                                                              link_up,
    input logic                                                              credits_load,
    input dnb_pkg::credits_t                                                 partner_pools,
    // Available credits per pool (index = dnb_pkg::pool_e)
    input logic              [dnb_pkg::NUM_POOLS-1:0][dnb_pkg::CREDIT_W-1:0] available
);

  localparam int NP = dnb_pkg::NUM_POOLS;
  localparam int CW = dnb_pkg::CREDIT_W;
  localparam logic [1:0] LVL_EMPTY = 2'd0;
  localparam logic [1:0] LVL_LOW = 2'd1;
  localparam logic [1:0] LVL_HIGH = 2'd2;
  localparam logic [1:0] LVL_FULL = 2'd3;

  typedef logic [NP-1:0][CW-1:0] pool_counts_t;

  pool_counts_t pool_q;
  logic loaded_q = 1'b0;
  logic [1:0] level[NP];

  covergroup cg_credit_level;
    cp_wreq_hdr: coverpoint level[0] {
      bins empty = {LVL_EMPTY};
      bins low = {LVL_LOW};
      bins high = {LVL_HIGH};
      bins full = {LVL_FULL};
    }
    cp_wreq_data: coverpoint level[1] {
      bins empty = {LVL_EMPTY};
      bins low = {LVL_LOW};
      bins high = {LVL_HIGH};
      bins full = {LVL_FULL};
    }
    cp_rreq_hdr: coverpoint level[2] {
      bins empty = {LVL_EMPTY};
      bins low = {LVL_LOW};
      bins high = {LVL_HIGH};
      bins full = {LVL_FULL};
    }
    cp_rsp_hdr: coverpoint level[3] {
      bins empty = {LVL_EMPTY};
      bins low = {LVL_LOW};
      bins high = {LVL_HIGH};
      bins full = {LVL_FULL};
    }
    cp_rsp_data: coverpoint level[4] {
      bins empty = {LVL_EMPTY};
      bins low = {LVL_LOW};
      bins high = {LVL_HIGH};
      bins full = {LVL_FULL};
    }
    cp_strm_data: coverpoint level[5] {
      bins empty = {LVL_EMPTY};
      bins low = {LVL_LOW};
      bins high = {LVL_HIGH};
      bins full = {LVL_FULL};
    }
  endgroup

  cg_credit_level cg = new();

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || link_up !== 1'b1) begin
      loaded_q <= 1'b0;
    end else if (credits_load === 1'b1) begin
      pool_q   <= pool_counts_t'(partner_pools);
      loaded_q <= 1'b1;
    end else if (loaded_q) begin
      for (int p = 0; p < NP; p++) begin
        if (available[p] == '0) level[p] = LVL_EMPTY;
        else if (available[p] >= pool_q[p]) level[p] = LVL_FULL;
        else if (4 * int'(available[p]) <= int'(pool_q[p])) level[p] = LVL_LOW;
        else level[p] = LVL_HIGH;
      end
      cg.sample();
    end
  end

endmodule
