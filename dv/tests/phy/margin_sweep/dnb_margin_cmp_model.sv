// dnb_margin_cmp_model: PRBS compare and per-lane error counter seen by the margin engine, written
//   from chapter "Logical PHY" ("Pattern compare and lane error counters") for the margin unit
//   bench (simulation only).
//
// Function: cmp_start (pulse) clears the count of the selected lane and opens a window of
//   cmp_length cycles (0 acts as 1) from the next cycle; in it every received word of lane
//   (sel_module, sel_lane) that differs from the sent PRBS word is an error word. The count
//   saturates at 16'hFFFF and holds until the next cmp_start. cmp_done pulses DRAIN cycles after
//   the window. starts counts the compares run (for the test's checks).
// Latency: cmp_done cmp_length + DRAIN + 1 cycles after cmp_start. Handshakes: pulses.
module dnb_margin_cmp_model #(
    parameter int NM = 1,
    parameter int P = 18,
    parameter int W = 16,
    parameter int LEN_W = 24,
    parameter int MOD_W = 2,
    parameter int LANE_W = 5,
    parameter int DRAIN = 3
) (
    input  logic              clk,
    input  logic              rst_n,
    // Compare request
    input  logic              cmp_start,
    input  logic [ LEN_W-1:0] cmp_length,
    input  logic [ MOD_W-1:0] sel_module,
    input  logic [LANE_W-1:0] sel_lane,
    // Sent and received lane words (aligned)
    input  logic [NM*P*W-1:0] exp_data,
    input  logic [NM*P*W-1:0] rx_data,
    // Result
    output logic              cmp_done,
    output logic [      15:0] err_count
);

  int unsigned left;
  int unsigned drain;
  int unsigned starts;
  bit          running;

  initial starts = 0;

  always @(posedge clk) begin
    int idx;
    cmp_done <= 1'b0;
    if (!rst_n) begin
      running = 1'b0;
      drain   = 0;
      err_count <= '0;
    end else if (cmp_start) begin
      running = 1'b1;
      left    = {8'd0, cmp_length};
      if (left == 0) left = 32'd1;
      drain  = 0;
      starts = starts + 1;
      err_count <= '0;
    end else if (running && left > 0) begin
      idx = int'(sel_module) * P + int'(sel_lane);
      if (rx_data[idx*W+:W] != exp_data[idx*W+:W] && err_count != 16'hFFFF) begin
        err_count <= err_count + 1'b1;
      end
      left = left - 1;
      if (left == 0) drain = DRAIN;
    end else if (running && drain > 0) begin
      drain = drain - 1;
      if (drain == 0) begin
        running = 1'b0;
        cmp_done <= 1'b1;
      end
    end
  end

endmodule
