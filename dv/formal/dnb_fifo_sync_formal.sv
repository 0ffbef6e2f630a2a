// dnb_fifo_sync_formal: SymbiYosys harness of dnb_fifo_sync (proof, dv/formal/dnb_fifo_sync.sby).
//
// Function: drives both sides freely, starts in reset and may reset again at any cycle. Keeps its
//   own occupancy from the transfers it sees and proves: occupancy within 0..DEPTH, no write
//   accepted when full, no read offered when empty, wr_ready whenever not full, count equal to
//   the occupancy, rd_valid and rd_data held while not taken, and order: a tracked word (any
//   accepted write, chosen by the free input track_sel) leaves after exactly the words that were
//   stored before it, with the data it was written with.
// Properties: immediate assertions, one expression each (the form Yosys's formal flow takes);
//   the same properties are concurrent SVA in dv/assertions/dnb_fifo_sync_sva.sv.
module dnb_fifo_sync_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 5
) (
    // Clock and reset
    input logic             clk,
    input logic             rst_n,
    // Free stimulus
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready,
    input logic             track_sel
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OCC_W = COUNT_W + 1;

  logic               wr_ready;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] count;

  logic               init_q = 1'b1;
  logic               wr_fire;
  logic               rd_fire;
  logic [  OCC_W-1:0] occ_q;
  logic               tracked_q;
  logic [  WIDTH-1:0] tracked_data_q;
  logic [  OCC_W-1:0] ahead_q;
  logic               hold_q;
  logic [  WIDTH-1:0] held_data_q;

  dnb_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (count)
  );

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  assign wr_fire = wr_valid && wr_ready;
  assign rd_fire = rd_valid && rd_ready;

  // Occupancy from the transfers; the tracked word and the number of words ahead of it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_q     <= '0;
      tracked_q <= 1'b0;
      hold_q    <= 1'b0;
    end else begin
      occ_q  <= occ_q + OCC_W'(wr_fire) - OCC_W'(rd_fire);
      hold_q <= rd_valid && !rd_ready;
      if (tracked_q && rd_fire) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!tracked_q && wr_fire && track_sel) begin
        tracked_q      <= 1'b1;
        tracked_data_q <= wr_data;
        ahead_q        <= occ_q - OCC_W'(rd_fire);
      end
    end
    held_data_q <= rd_data;
  end

  always_comb begin
    if (rst_n) begin
      a_occupancy_bound : assert (32'(occ_q) <= DEPTH);
      a_no_overflow : assert (!wr_fire || (32'(occ_q) < DEPTH));
      a_no_underflow : assert (!rd_valid || (occ_q != '0));
      a_not_full_accepts : assert ((32'(occ_q) == DEPTH) || wr_ready);
      a_count : assert (OCC_W'(count) == occ_q);
      a_rd_held : assert (!hold_q || (rd_valid && (rd_data == held_data_q)));
      a_order : assert (!(tracked_q && rd_fire && (ahead_q == '0)) || (rd_data == tracked_data_q));
      a_tracked_stored : assert (!tracked_q || (ahead_q < occ_q));
    end
  end

endmodule
