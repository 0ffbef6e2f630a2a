// dnb_rx_deq_sva: bound checker of the dequeue interface between the R return engine and the
// read reorder buffer of the RX bridge.
//
// Checks, in aclk: the active tag's one-hot register equals the decode of the binary active tag,
// and the staged tag's one-hot equals the decode of the staged tag, whenever each is in use; the
// one-hot dequeue tag equals the decode of the binary dequeue tag at every dequeue and after every
// load; a load names exactly one tag and never the tag dequeued in the same cycle; the reorder
// buffer's head-slot register equals the head-slot table entry of the dequeue tag at every
// dequeue and, once a tag has been loaded, whenever the dequeue tag has beats buffered.
// Attached with the bind at the end of this file.
module dnb_rx_deq_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    input logic aclk,
    input logic a_rst_n,
    // R return engine: active and staged tags
    input logic act_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] act_tag,
    input logic [CFG.rd_tags-1:0] act_onehot,
    input logic stg_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] stg_tag,
    input logic [CFG.rd_tags-1:0] stg_onehot,
    // Dequeue interface
    input logic deq_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] deq_tag,
    input logic [CFG.rd_tags-1:0] deq_onehot,
    input logic deq_load,
    input logic [CFG.rd_tags-1:0] deq_load_onehot,
    // Reorder buffer: the head-slot register, the table and the tags with beats
    input logic [$clog2(CFG.rob_beats)-1:0] deq_slot,
    input logic [CFG.rd_tags-1:0][$clog2(CFG.rob_beats)-1:0] hslot,
    input logic [CFG.rd_tags-1:0] has_beat
);

  localparam int unsigned TAGS = CFG.rd_tags;

  function automatic logic [TAGS-1:0] decode(input logic [dnb_pkg::clog2_min1(TAGS)-1:0] tag);
    logic [TAGS-1:0] one;
    one      = '0;
    one[tag] = 1'b1;
    return one;
  endfunction

  // A tag has been loaded since the reset: the registers hold a tag from then on.
  logic loaded_q;
  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      loaded_q <= 1'b0;
    end else if (deq_load) begin
      loaded_q <= 1'b1;
    end
  end

  a_act_onehot :
  assert property (@(posedge aclk) disable iff (!a_rst_n) act_valid |-> act_onehot == decode(
      act_tag
  ));

  a_stg_onehot :
  assert property (@(posedge aclk) disable iff (!a_rst_n) stg_valid |-> stg_onehot == decode(
      stg_tag
  ));

  a_deq_onehot :
  assert property (@(posedge aclk) disable iff (!a_rst_n) deq_valid |-> deq_onehot == decode(
      deq_tag
  ));

  a_load_onehot :
  assert property (@(posedge aclk) disable iff (!a_rst_n) deq_load |=> deq_onehot == decode(
      deq_tag
  ));

  a_load_one_tag :
  assert property (@(posedge aclk) disable iff (!a_rst_n) deq_load |-> $onehot(deq_load_onehot));

  a_load_not_dequeued :
  assert property (@(posedge aclk) disable iff (!a_rst_n) deq_load &&
                   deq_valid |-> (deq_load_onehot & deq_onehot) == '0);

  a_slot_at_deq :
  assert property (@(posedge aclk) disable iff (!a_rst_n) deq_valid |-> deq_slot == hslot[deq_tag]);

  a_slot_copy :
  assert property (@(posedge aclk) disable iff (!a_rst_n) loaded_q &&
                   has_beat[deq_tag] |-> deq_slot == hslot[deq_tag]);

  c_load_with_beats :
  cover property (@(posedge aclk) disable iff (!a_rst_n) deq_load && |(deq_load_onehot & has_beat));

endmodule

bind dnb_rx_bridge dnb_rx_deq_sva #(
    .CFG(CFG)
) u_dnb_rx_deq_sva (
    .aclk           (aclk),
    .a_rst_n        (a_rst_n),
    .act_valid      (u_r_return.act_valid_q),
    .act_tag        (u_r_return.act_tag_q),
    .act_onehot     (u_r_return.act_oh_q),
    .stg_valid      (u_r_return.stg_valid_q),
    .stg_tag        (u_r_return.stg_tag_q),
    .stg_onehot     (u_r_return.stg_oh_q),
    .deq_valid      (rob_deq_valid),
    .deq_tag        (rob_deq_tag),
    .deq_onehot     (rob_deq_onehot),
    .deq_load       (rob_deq_load),
    .deq_load_onehot(rob_deq_load_onehot),
    .deq_slot       (u_rob.deq_slot_q),
    .hslot          (u_rob.hslot_q),
    .has_beat       (rob_has_beat)
);
