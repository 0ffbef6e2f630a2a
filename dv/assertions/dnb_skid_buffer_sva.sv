// dnb_skid_buffer_sva: bound checker of dnb_skid_buffer.
//
// Checks: out_valid and out_data held until the output transfer; in_valid and in_data held by the
//   sender until accepted (the project's valid/ready rule); at most two words stored; in_ready low
//   only with two words stored; data leaves in order, none lost or duplicated (shadow queue). The
//   occupancy and order checks are also concurrent properties over the shadow queue's size and
//   head (the properties that dv/formal/dnb_skid_buffer.sby proves).
// Attached to every dnb_skid_buffer by the bind at the end of this file.
module dnb_skid_buffer_sva #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic in_fire;
  logic out_fire;
  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  a_out_held :
  assert property (
      @(posedge clk) disable iff (!rst_n) (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  a_in_held :
  assert property (
      @(posedge clk) disable iff (!rst_n) (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )));

  logic        [WIDTH-1:0] shadow      [$];
  logic        [WIDTH-1:0] shadow_head;
  int unsigned             shadow_size;

  always_comb begin
    shadow_size = unsigned'(shadow.size());
    shadow_head = (shadow.size() > 0) ? shadow[0] : '0;
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire |-> ((shadow_size > 0) && (out_data == shadow_head)));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> (shadow_size < 2));

  a_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (shadow_size < 2));

  a_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (shadow_size != 0));

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      a_occupancy :
      assert (shadow.size() <= 2)
      else $error("dnb_skid_buffer_sva: more than two words stored");
      a_ready_only_full :
      assert (in_ready || (shadow.size() == 2))
      else $error("dnb_skid_buffer_sva: in_ready low with fewer than two words");
      a_valid_when_stored :
      assert (out_valid == (shadow.size() != 0))
      else $error("dnb_skid_buffer_sva: out_valid does not match the stored words");
      if (out_fire) begin
        if (shadow.size() > 0) begin
          a_order_data :
          assert (out_data == shadow[0])
          else $error("dnb_skid_buffer_sva: output data out of order");
          void'(shadow.pop_front());
        end
      end
      if (in_fire) begin
        shadow.push_back(in_data);
      end
    end
  end

endmodule

bind dnb_skid_buffer dnb_skid_buffer_sva #(
    .WIDTH(WIDTH)
) u_dnb_skid_buffer_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
