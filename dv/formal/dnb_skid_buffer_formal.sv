// dnb_skid_buffer_formal: SymbiYosys harness of dnb_skid_buffer (proof,
// dv/formal/dnb_skid_buffer.sby).
//
// Function: drives both sides freely, starts in reset and may reset again at any cycle. Keeps its
//   own occupancy from the transfers it sees and proves: at most two words stored, no input
//   accepted with two stored, no output offered with none, in_ready exactly while fewer than two
//   are stored, out_valid exactly while one is, out_valid and out_data held while not taken, and
//   order: a tracked word (any accepted input, chosen by the free input track_sel) leaves after
//   exactly the words stored before it, with the data it came in with.
// Properties: immediate assertions, one expression each (the form Yosys's formal flow takes);
//   the same properties are concurrent SVA in dv/assertions/dnb_skid_buffer_sva.sv.
module dnb_skid_buffer_formal #(
    parameter int unsigned WIDTH = 4
) (
    // Clock and reset
    input logic             clk,
    input logic             rst_n,
    // Free stimulus
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track_sel
);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  logic             init_q = 1'b1;
  logic             in_fire;
  logic             out_fire;
  logic [      2:0] occ_q;
  logic             tracked_q;
  logic [WIDTH-1:0] tracked_data_q;
  logic [      2:0] ahead_q;
  logic             hold_q;
  logic [WIDTH-1:0] held_data_q;

  dnb_skid_buffer #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // Occupancy from the transfers; the tracked word and the number of words ahead of it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_q     <= '0;
      tracked_q <= 1'b0;
      hold_q    <= 1'b0;
    end else begin
      occ_q  <= occ_q + 3'(in_fire) - 3'(out_fire);
      hold_q <= out_valid && !out_ready;
      if (tracked_q && out_fire) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!tracked_q && in_fire && track_sel) begin
        tracked_q      <= 1'b1;
        tracked_data_q <= in_data;
        ahead_q        <= occ_q - 3'(out_fire);
      end
    end
    held_data_q <= out_data;
  end

  always_comb begin
    if (rst_n) begin
      a_occupancy_bound : assert (occ_q <= 3'd2);
      a_no_overflow : assert (!in_fire || (occ_q < 3'd2));
      a_no_underflow : assert (!out_valid || (occ_q != '0));
      a_ready_exact : assert (in_ready == (occ_q < 3'd2));
      a_valid_exact : assert (out_valid == (occ_q != '0));
      a_out_held : assert (!hold_q || (out_valid && (out_data == held_data_q)));
      a_order :
      assert (!(tracked_q && out_fire && (ahead_q == '0)) || (out_data == tracked_data_q));
      a_tracked_stored : assert (!tracked_q || (ahead_q < occ_q));
    end
  end

endmodule
