// dnb_phy_rx_lane_fifo: deskew FIFO of one receive lane (flop storage, DEPTH words).
//
// Function: written at every strobe of the lane's module at the module's write pointer wp (all
//   lanes of a module share it), read at every read strobe at the lane's own read pointer rp.
//   The deskew sets rp once (set, set_value); from then on rp advances by one per read strobe,
//   so the occupancy wp - rp stays constant while the strobes are periodic. Pointers carry a wrap
//   bit (occupancy 0..DEPTH). A read at occupancy 0 returns the word being written in the same
//   cycle (write bypass: the latest lane reads its word in the cycle of its strobe). With
//   check_en, a read of an empty FIFO without a write (underflow) or a write to a full one
//   without a read in the same cycle (overflow) is flagged for one cycle.
// Latency: rdata is combinational from the storage and rp, or from wdata when the FIFO is empty.
// Handshakes: none; the deskew guarantees occupancy 0..DEPTH at every read while aligned, 0 only
//   in a cycle with a write.
module dnb_phy_rx_lane_fifo #(
    parameter  int WIDTH = 16,
    parameter  int DEPTH = 16,
    localparam int PTR_W = $clog2(DEPTH) + 1
) (
    // Clock and reset
    input  logic             clk,
    input  logic             rst_n,
    // Write side: the module's strobe and write pointer
    input  logic             we,
    input  logic [PTR_W-1:0] wp,
    input  logic [WIDTH-1:0] wdata,
    // Read side
    input  logic             re,
    input  logic             set,
    input  logic [PTR_W-1:0] set_value,
    output logic [WIDTH-1:0] rdata,
    // Over- and underflow check
    input  logic             check_en,
    output logic             overflow,
    output logic             underflow
);

  localparam int ADDR_W = PTR_W - 1;
  localparam logic [PTR_W-1:0] FULL = DEPTH[PTR_W-1:0];

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("dnb_phy_rx_lane_fifo: DEPTH must be a power of 2, at least 4");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] rp_q;
  logic [PTR_W-1:0] occupancy;

  always_ff @(posedge clk) begin
    if (we) begin
      mem_q[wp[ADDR_W-1:0]] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rp_q <= '0;
    end else if (set) begin
      rp_q <= set_value;
    end else if (re) begin
      rp_q <= rp_q + 1'b1;
    end
  end

  assign occupancy = wp - rp_q;
  assign rdata     = (occupancy == '0) ? wdata : mem_q[rp_q[ADDR_W-1:0]];
  assign underflow = check_en && re && !we && (occupancy == '0);
  assign overflow  = check_en && we && !re && (occupancy == FULL);

endmodule
