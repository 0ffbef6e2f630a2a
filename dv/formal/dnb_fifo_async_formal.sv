// dnb_fifo_async_formal: SymbiYosys harness of dnb_fifo_async (proof,
// dv/formal/dnb_fifo_async.sby, multiclock).
//
// Function: the two clocks are free inputs (any ratio, any phase; the solver chooses every edge),
//   as are both sides' valid, ready and data. Both sides start in one reset event, held until
//   each clock has had three rising edges (the rule of chapter "Common cells": every side takes
//   its synchronous reset before any side leaves it). The harness counts the transfers of each
//   side in that side's clock and proves: each gray pointer changes by at most one bit per edge
//   of its clock; each synchronized copy is a value the other side has held (the write side's
//   view of the read pointer lags by at most the free entries, the read side's view of the write
//   pointer by at most the stored words); neither flag is ever wrong in the unsafe direction
//   (wr_ready only with fewer than DEPTH words stored, rd_valid only with a word stored), so the
//   FIFO never overflows or underflows; and order: a tracked write (any one, chosen by the free
//   input track_sel) is read at exactly its position in the write order, with its data.
// Properties: immediate assertions, one expression each (the form Yosys's formal flow takes);
//   the same properties are concurrent SVA in dv/assertions/dnb_fifo_async_sva.sv.
module dnb_fifo_async_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Write clock domain
    input logic             wr_clk,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             track_sel,
    // Read clock domain
    input logic             rd_clk,
    input logic             rd_ready
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned CNT_W = PTR_W + 1;

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             released;

  // Reset: edges of each clock seen since the start, saturating at 3.
  logic [      1:0] wr_edges_q = 2'd0;
  logic [      1:0] rd_edges_q = 2'd0;

  logic             wr_fire;
  logic             rd_fire;
  logic [CNT_W-1:0] wr_cnt_q;
  logic [CNT_W-1:0] rd_cnt_q;
  logic [CNT_W-1:0] stored;
  logic [PTR_W-1:0] rd_sync_lag;
  logic [PTR_W-1:0] wr_sync_lag;
  logic             tracked_q;
  logic [WIDTH-1:0] tracked_data_q;
  logic [CNT_W-1:0] tracked_pos_q;
  logic             tracked_done_q;

  dnb_fifo_async #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  always_ff @(posedge wr_clk) begin
    if (wr_edges_q != 2'd3) wr_edges_q <= wr_edges_q + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (rd_edges_q != 2'd3) rd_edges_q <= rd_edges_q + 1'b1;
  end

  assign released = (wr_edges_q == 2'd3) && (rd_edges_q == 2'd3);
  assign wr_rst_n = released;
  assign rd_rst_n = released;

  assign wr_fire  = wr_valid && wr_ready;
  assign rd_fire  = rd_valid && rd_ready;
  assign stored   = wr_cnt_q - rd_cnt_q;

  // Write side: transfer count, pointer history and the tracked write.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_cnt_q  <= '0;
      tracked_q <= 1'b0;
    end else begin
      wr_cnt_q <= wr_cnt_q + CNT_W'(wr_fire);
      if (!tracked_q && wr_fire && track_sel) begin
        tracked_q      <= 1'b1;
        tracked_data_q <= wr_data;
        tracked_pos_q  <= wr_cnt_q;
      end
    end
  end

  // Read side: transfer count, pointer history and the read of the tracked word.
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_cnt_q       <= '0;
      tracked_done_q <= 1'b0;
    end else begin
      rd_cnt_q <= rd_cnt_q + CNT_W'(rd_fire);
      if (tracked_q && rd_fire && (rd_cnt_q == tracked_pos_q)) begin
        tracked_done_q <= 1'b1;
      end
    end
  end

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // How far each synchronized copy lags the pointer it copies (modulo the pointer range).
  assign rd_sync_lag = rd_cnt_q[PTR_W-1:0] - gray_to_bin(u_dut.rd_gray_wrclk);
  assign wr_sync_lag = wr_cnt_q[PTR_W-1:0] - gray_to_bin(u_dut.wr_gray_rdclk);

  // Strengthening so that k-induction closes: the pointers equal the transfer counts, the gray
  // registers encode them, each synchronizer stage holds an older pointer than the stage before
  // it, and the tracked word sits in its entry until it is read.
  logic [PTR_W-1:0] wr_stage0_lag;
  logic [PTR_W-1:0] rd_stage0_lag;
  logic [CNT_W-1:0] tracked_ahead;
  logic [WIDTH-1:0] tracked_entry;

  assign wr_stage0_lag = wr_cnt_q[PTR_W-1:0] - gray_to_bin(u_dut.u_wr_ptr_sync.sync_q[0]);
  assign rd_stage0_lag = rd_cnt_q[PTR_W-1:0] - gray_to_bin(u_dut.u_rd_ptr_sync.sync_q[0]);
  assign tracked_ahead = tracked_pos_q - rd_cnt_q;
  assign tracked_entry = u_dut.mem_rd[tracked_pos_q[PTR_W-2:0]];

  always_comb begin
    if (released) begin
      l_wr_bin : assert (u_dut.wr_bin_q == wr_cnt_q[PTR_W-1:0]);
      l_rd_bin : assert (u_dut.rd_bin_q == rd_cnt_q[PTR_W-1:0]);
      l_wr_gray : assert (u_dut.wr_gray_q == (u_dut.wr_bin_q ^ (u_dut.wr_bin_q >> 1)));
      l_rd_gray : assert (u_dut.rd_gray_q == (u_dut.rd_bin_q ^ (u_dut.rd_bin_q >> 1)));
      l_wr_stages : assert (wr_stage0_lag <= wr_sync_lag);
      l_rd_stages : assert (rd_stage0_lag <= rd_sync_lag);
      l_tracked_stored : assert (!tracked_q || tracked_done_q || (tracked_ahead < stored));
      l_tracked_entry : assert (!tracked_q || tracked_done_q || (tracked_entry == tracked_data_q));
    end else begin
      // In reset, a side that has had an edge holds its reset state.
      l_wr_reset :
      assert ((wr_edges_q == 2'd0) || (
              (wr_cnt_q == '0) && !tracked_q && (u_dut.wr_bin_q == '0) && (u_dut.wr_gray_q == '0) &&
                  (u_dut.u_rd_ptr_sync.sync_q[0] == '0) && (u_dut.u_rd_ptr_sync.sync_q[1] == '0)));
      l_rd_reset :
      assert ((rd_edges_q == 2'd0) ||
              ((rd_cnt_q == '0) && !tracked_done_q && (u_dut.rd_bin_q == '0) &&
               (u_dut.rd_gray_q == '0) && (u_dut.u_wr_ptr_sync.sync_q[0] == '0) &&
               (u_dut.u_wr_ptr_sync.sync_q[1] == '0)));
    end
  end

  always_comb begin
    if (released) begin
      // One bit per edge: the value each gray register takes at its next edge out of reset.
      a_wr_gray_step : assert ($countones(u_dut.wr_gray_d ^ u_dut.wr_gray_q) <= 1);
      a_rd_gray_step : assert ($countones(u_dut.rd_gray_d ^ u_dut.rd_gray_q) <= 1);
      a_stored_bound : assert (32'(stored) <= DEPTH);
      a_rd_sync_held : assert (32'(rd_sync_lag) + 32'(stored) <= DEPTH);
      a_wr_sync_held : assert (32'(wr_sync_lag) <= 32'(stored));
      a_full_safe : assert (!wr_ready || (32'(stored) < DEPTH));
      a_empty_safe : assert (!rd_valid || (stored != '0));
      a_order :
      assert (!(tracked_q && !tracked_done_q && rd_fire && (rd_cnt_q == tracked_pos_q)) ||
              (rd_data == tracked_data_q));
    end
  end

endmodule
