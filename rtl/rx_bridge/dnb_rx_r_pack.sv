// dnb_rx_r_pack: R beats of split reads packed back into the original beats (aclk).
// Function: takes the R beats of the return path in order, one burst after another, each with
//   its conversion record (dnb_rx_pkg::r_conv_t). A beat of a read without conversion (ratio 0)
//   passes to s_axi R as it is. A beat of a converted read (compact form) is placed into the
//   byte lanes of its address (dnb_rx_conv_place) and merged into the beat being packed (data
//   ORed, RRESP the worst of its beats, RUSER of its first beat); the beat that ends an original
//   beat (its last byte ends an orig_size block) or its piece moves the packed beat into the
//   output register, with RLAST when it is the last beat of the piece that is last of its
//   original. A tag is released at the s_axi handshake of the beat that holds its last beat.
// Latency: a beat without conversion: 0 cycles (the input is shown on s_axi R while the output
//   register is empty). A converted original beat: RVALID the cycle after its last narrow beat.
// Handshakes: in_valid/in_ready (in_ready depends on r_ready only for a beat that passes or
//   ends an original beat while the output register is full); AXI4 R valid/ready. A beat that
//   passes waits until the output register is empty, so beats keep their order.
// Reset: synchronous; nothing packed, output register empty. Data registers are not reset.
module dnb_rx_r_pack #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    // R beats in: {RDATA, RRESP, RUSER}, RID, last beat of the tag, tag, conversion record
    input  logic                                                       in_valid,
    output logic                                                       in_ready,
    input  logic                [ CFG.axi_data_w+2+CFG.axi_user_w-1:0] in_beat,
    input  logic                [                    CFG.axi_id_w-1:0] in_id,
    input  logic                                                       in_last,
    input  logic                [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] in_tag,
    input  dnb_rx_pkg::r_conv_t                                        in_conv,
    // Release of the tag whose last beat was taken
    output logic                                                       release_valid,
    output logic                [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] release_tag,
    // AXI4 subordinate R channel
    output logic                                                       r_valid,
    input  logic                                                       r_ready,
    output logic                [                    CFG.axi_id_w-1:0] r_id,
    output logic                [                  CFG.axi_data_w-1:0] r_data,
    output logic                [                                 1:0] r_resp,
    output logic                                                       r_last,
    output logic                [                  CFG.axi_user_w-1:0] r_user
);

  localparam int DW = CFG.axi_data_w;
  localparam int UW = CFG.axi_user_w;
  localparam int IDW = CFG.axi_id_w;
  localparam int SLOT_DW = DW + 2 + UW;
  localparam int RATIOS = dnb_rx_pkg::conv_ratios(DW);

  // Input beat
  logic [                              DW-1:0] in_data;
  logic [                                 1:0] in_resp;
  logic [                              UW-1:0] in_user;
  logic                                        conv;
  logic [                          RATIOS-1:0] ratio_sel;
  logic [                              DW-1:0] placed;
  logic [                            DW/8-1:0] placed_strb_unused;
  logic                                        ends;
  logic                                        ob_free;
  logic                                        take_pass;
  logic                                        take_conv;
  logic                                        to_out;
  logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] shown_tag;  // tag of the beat on s_axi R

  // Beat being packed
  logic                                        acc_any_q;
  logic [                              DW-1:0] acc_data_q;
  logic [                                 1:0] acc_resp_q;
  logic [                              UW-1:0] acc_user_q;
  logic [                              DW-1:0] merged_data;
  logic [                                 1:0] merged_resp;
  logic [                              UW-1:0] merged_user;

  // Output register of packed beats
  logic                                        ob_valid_q;
  logic [                              DW-1:0] ob_data_q;
  logic [                                 1:0] ob_resp_q;
  logic [                              UW-1:0] ob_user_q;
  logic [                             IDW-1:0] ob_id_q;
  logic                                        ob_last_q;
  logic                                        ob_release_q;
  logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] ob_tag_q;

  // ---------------------------------------------------------------------------------------------
  // Input beat: pass, pack, or end an original beat
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    in_data = in_beat[SLOT_DW-1-:DW];
    in_resp = in_beat[UW+:2];
    in_user = in_beat[UW-1:0];
    conv    = (in_conv.ratio != '0);
    ratio_sel = '0;
    for (int n = 0; n < RATIOS; n++) begin
      ratio_sel[n] = (int'(in_conv.ratio) == n);
    end
    if (ratio_sel == '0) begin
      ratio_sel[0] = 1'b1;
    end
    ends = in_last || dnb_rx_pkg::conv_ends_orig(in_conv.addr, in_conv.size, in_conv.orig_size);
    ob_free = !ob_valid_q || r_ready;
    take_pass = in_valid && !conv && !ob_valid_q && r_ready;
    take_conv = in_valid && conv && (!ends || ob_free);
    to_out = take_conv && ends;
    in_ready = take_pass || take_conv;
    // A packed beat is shown alone (take_pass needs the output register empty).
    release_valid = (take_pass && in_last) || (ob_valid_q && r_ready && ob_release_q);
    shown_tag = ob_valid_q ? ob_tag_q : in_tag;
    release_tag = shown_tag;
  end

  dnb_rx_conv_place #(
      .DW    (DW),
      .RATIOS(RATIOS)
  ) u_place (
      .in_data  (in_data),
      .in_strb  ('0),
      .addr     (in_conv.addr),
      .ratio_sel(ratio_sel),
      .out_data (placed),
      .out_strb (placed_strb_unused)
  );

  always_comb begin
    merged_data = acc_any_q ? (acc_data_q | placed) : placed;
    merged_resp = acc_any_q ? dnb_rx_pkg::resp_merge(acc_resp_q, in_resp) : in_resp;
    merged_user = acc_any_q ? acc_user_q : in_user;
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_any_q  <= 1'b0;
      ob_valid_q <= 1'b0;
    end else begin
      if (take_conv) begin
        acc_any_q <= !ends;
      end
      ob_valid_q <= to_out || (ob_valid_q && !r_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (take_conv && !ends) begin
      acc_data_q <= merged_data;
      acc_resp_q <= merged_resp;
      acc_user_q <= merged_user;
    end
    if (to_out) begin
      ob_data_q <= merged_data;
      ob_resp_q <= merged_resp;
      ob_user_q <= merged_user;
      ob_id_q <= in_id;
      ob_last_q <= in_last && in_conv.piece_last;
      ob_release_q <= in_last;
      ob_tag_q <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // s_axi R: the packed beat first, else a beat without conversion as it arrives
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    r_valid = ob_valid_q || (in_valid && !conv);
    r_id    = ob_valid_q ? ob_id_q : in_id;
    r_data  = ob_valid_q ? ob_data_q : in_data;
    r_resp  = ob_valid_q ? ob_resp_q : in_resp;
    r_last  = ob_valid_q ? ob_last_q : in_last;
    r_user  = ob_valid_q ? ob_user_q : in_user;
  end

  (* maybe_unused *) logic unused_pack;
  assign unused_pack = ^placed_strb_unused;

endmodule
