// dnb_fifo_async_sva: bound checker of dnb_fifo_async.
//
// Checks: each gray pointer changes by at most one bit per clock of its domain (the property the
//   crossing relies on); a write is accepted only with fewer than DEPTH words stored and a read
//   is offered only with a word stored (counted across both domains); rd_valid and rd_data held
//   until the read transfer; wr_valid and wr_data held by the writer until accepted; data leaves
//   in the order it entered (shadow ring of 2 * DEPTH words indexed by transfer counts). The flag
//   and order checks are also concurrent properties: wr_ready only with fewer than DEPTH words
//   stored, rd_valid only with a word stored, read data the ring's head (the properties that
//   dv/formal/dnb_fifo_async.sby proves).
// Assumes both sides are reset in the same reset event (see dnb_rst_sync).
// Attached to every dnb_fifo_async by the bind at the end of this file.
module dnb_fifo_async_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PTR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic [PTR_W-1:0] wr_gray,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [PTR_W-1:0] rd_gray
);

  localparam int unsigned RING = 2 * DEPTH;
  localparam int unsigned RING_W = $clog2(RING);

  logic wr_fire;
  logic rd_fire;
  assign wr_fire = wr_valid && wr_ready;
  assign rd_fire = rd_valid && rd_ready;

  // rd_data is the memory word at the read pointer: the stability check reads a copy kept by the
  // public_flat_rd pragma, so that Verilator samples WIDTH bits instead of the whole memory in
  // every time step (it would otherwise substitute the memory read into the assertion). The copy
  // is continuous, so its sampled value is that of rd_data.
  logic [WIDTH-1:0] rd_word  /* verilator public_flat_rd */;
  assign rd_word = rd_data;

  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) 1'b1 |=> ($countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1));

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) 1'b1 |=> ($countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1));

  a_wr_held :
  assert property (
      @(posedge wr_clk) disable iff (!wr_rst_n) (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr_data
  )));

  a_rd_held :
  assert property (
      @(posedge rd_clk) disable iff (!rd_rst_n) (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      rd_word
  )));

  // Transfer counts of each domain (each written in its own domain only) and a shadow ring.
  int unsigned             wr_count;
  int unsigned             rd_count;
  logic        [WIDTH-1:0] ring      [RING];

  logic        [WIDTH-1:0] ring_head;
  assign ring_head = ring[rd_count[RING_W-1:0]];

  a_full_safe :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n)
                   wr_ready |-> (wr_count - rd_count < DEPTH));

  a_empty_safe :
  assert property (
      @(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n) rd_valid |-> (rd_count < wr_count));

  a_order :
  assert property (
      @(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n) rd_fire |-> (rd_data == ring_head));

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_count <= 0;
    end else if (wr_fire) begin
      if (rd_rst_n) begin
        a_no_overflow :
        assert (wr_count - rd_count < DEPTH)
        else $error("dnb_fifo_async_sva: write accepted with DEPTH words stored");
      end
      ring[wr_count[RING_W-1:0]] <= wr_data;
      wr_count <= wr_count + 1;
    end
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_count <= 0;
    end else if (rd_fire) begin
      if (wr_rst_n) begin
        a_no_underflow :
        assert (rd_count < wr_count)
        else $error("dnb_fifo_async_sva: read offered with no word stored");
        a_order_data :
        assert (rd_data == ring[rd_count[RING_W-1:0]])
        else $error("dnb_fifo_async_sva: read data out of order");
      end
      rd_count <= rd_count + 1;
    end
  end

endmodule

bind dnb_fifo_async dnb_fifo_async_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_dnb_fifo_async_sva (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .wr_gray (wr_gray_q),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .rd_gray (rd_gray_q)
);
