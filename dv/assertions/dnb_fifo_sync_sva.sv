// dnb_fifo_sync_sva: bound checker of dnb_fifo_sync.
//
// Checks: no write accepted when full and no read offered when empty (as seen on ready/valid);
//   count within 0..DEPTH and moving by exactly the transfers of the cycle; rd_valid and rd_data
//   held until the read transfer; wr_valid and wr_data held by the writer until accepted (the
//   project's valid/ready rule); data leaves in the order it entered (shadow queue), and never a
//   write with DEPTH words or a read with none in the shadow queue (the properties that
//   dv/formal/dnb_fifo_sync.sby proves, in the concurrent form of this checker).
// Attached to every dnb_fifo_sync by the bind at the end of this file.
module dnb_fifo_sync_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       wr_valid,
    input logic                       wr_ready,
    input logic [          WIDTH-1:0] wr_data,
    input logic                       rd_valid,
    input logic                       rd_ready,
    input logic [          WIDTH-1:0] rd_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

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

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);

  a_full_blocks_write :
  assert property (@(posedge clk) disable iff (!rst_n) (count == FULL_COUNT) |-> !wr_ready);

  a_not_full_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) (count < FULL_COUNT) |-> wr_ready);

  a_empty_blocks_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (count != 0));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (count == $past(
      count
  ) + COUNT_W'($past(
      wr_fire
  )) - COUNT_W'($past(
      rd_fire
  ))));

  a_rd_held :
  assert property (
      @(posedge clk) disable iff (!rst_n) (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      rd_word
  )));

  a_wr_held :
  assert property (
      @(posedge clk) disable iff (!rst_n) (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr_data
  )));

  // Data order: a shadow queue of accepted words; its head and size feed the concurrent checks.
  logic        [WIDTH-1:0] shadow      [$];
  logic        [WIDTH-1:0] shadow_head;
  int unsigned             shadow_size;

  always_comb begin
    shadow_size = unsigned'(shadow.size());
    shadow_head = (shadow.size() > 0) ? shadow[0] : '0;
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_fire |-> ((shadow_size > 0) && (rd_data == shadow_head)));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> (shadow_size < DEPTH));

  a_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == shadow_size);

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (rd_fire) begin
        a_order_nonempty :
        assert (shadow.size() > 0)
        else $error("dnb_fifo_sync_sva: read with no word written");
        if (shadow.size() > 0) begin
          a_order_data :
          assert (rd_data == shadow[0])
          else $error("dnb_fifo_sync_sva: read data out of order");
          void'(shadow.pop_front());
        end
      end
      if (wr_fire) begin
        shadow.push_back(wr_data);
      end
    end
  end

endmodule

bind dnb_fifo_sync dnb_fifo_sync_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_dnb_fifo_sync_sva (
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
