// dnb_cov_margin: coverage of the margin engine at the top level (bound into dnb_phy_rx_margin by
// dnb_cov_bind): every direction summary written (mode, direction, outcome: edge found, no edge
// within the step limit, skipped lane) and every sweep end (normal, refused lane, aborted). The
// training mode (MARGIN_TRAIN) has no substate in this release and is covered by the unit benches
// (dv/tests/phy/margin_sweep*). Read with --coverage-user only (chapter "Test plan", coverage).
// Latency: none. Handshakes: observes only.
module dnb_cov_margin (
    // Clock and reset (lclk)
    input logic                                                             clk,
    input logic                                                             rst_n,
    // Results RAM writes of the engine, its mode and direction
    input logic                                                             ram_we,
    input logic                         [dnb_margin_pkg::MARGIN_STEP_W-1:0] ram_step,
    input logic                         [ dnb_margin_pkg::MARGIN_CNT_W-1:0] ram_wdata,
    input dnb_margin_pkg::margin_mode_e                                     mode,
    input dnb_margin_pkg::margin_dir_e                                      dir,
    // Sweep status
    input logic                                                             done,
    input logic                                                             aborted,
    input logic                                                             refused
);

  import dnb_margin_pkg::*;

  localparam logic [1:0] OUT_EDGE = 2'd0;
  localparam logic [1:0] OUT_NO_EDGE = 2'd1;
  localparam logic [1:0] OUT_SKIPPED = 2'd2;
  localparam logic [1:0] END_DONE = 2'd0;
  localparam logic [1:0] END_REFUSED = 2'd1;
  localparam logic [1:0] END_ABORTED = 2'd2;

  logic [1:0] outcome;
  logic [1:0] sweep_end;
  logic       aborted_q = 1'b0;

  always_comb begin
    if (ram_wdata[SUM_SKIPPED_BIT]) outcome = OUT_SKIPPED;
    else if (ram_wdata[SUM_NO_EDGE_BIT]) outcome = OUT_NO_EDGE;
    else outcome = OUT_EDGE;
    if (done) sweep_end = refused ? END_REFUSED : END_DONE;
    else sweep_end = END_ABORTED;
  end

  covergroup cg_margin_summary;
    cp_mode: coverpoint mode {bins active = {MARGIN_ACTIVE};}
    cp_dir: coverpoint dir {
      bins left = {DIR_LEFT}; bins right = {DIR_RIGHT}; bins down = {DIR_DOWN}; bins up = {DIR_UP};
    }
    cp_outcome: coverpoint outcome {
      bins edge_found = {OUT_EDGE}; bins no_edge = {OUT_NO_EDGE}; bins skipped = {OUT_SKIPPED};
    }
    x_dir_outcome: cross cp_dir, cp_outcome;
  endgroup

  covergroup cg_margin_end;
    cp_end: coverpoint sweep_end {
      bins normal = {END_DONE}; bins refused_lane = {END_REFUSED}; bins aborted = {END_ABORTED};
    }
  endgroup

  cg_margin_summary cg_summary = new();
  cg_margin_end     cg_end = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if (ram_we && ram_step == '0) cg_summary.sample();
      if (done || (aborted && !aborted_q)) cg_end.sample();
      aborted_q <= aborted;
    end
  end

endmodule
