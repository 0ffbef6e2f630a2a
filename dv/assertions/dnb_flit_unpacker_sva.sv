// dnb_flit_unpacker_sva: bound checker of dnb_flit_unpacker.
// Checks, per class output (REQ, RSP, STRM): slot 1 never valid without slot 0; at most two
//   messages per cycle; every delivered message's num_units equals dnb_pkg::msg_units_narrow of
//   its header unit at the registered data-width ratio (and is not zero), its header type
//   belongs to the class, and its units above num_units are zero; no delivery while the link is
//   down. Credit output: no credit return while
//   the link is down. Events: a dropped-ID event only after a received flit.
module dnb_flit_unpacker_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int UW = dnb_pkg::UNIT_W,
    localparam int LEN_W = $clog2(M + 1),
    localparam int NOUT = 3,
    localparam int SLOTS = dnb_pkg::MAX_CLASS_ENDS_PER_FLIT
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            run,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0]                               narrow_log2,
    input logic                                                            pl_valid,
    input logic [                  NOUT-1:0][SLOTS-1:0]                    out_valid,
    input logic [                  NOUT-1:0][SLOTS-1:0][    M-1:0][UW-1:0] out_data,
    input logic [                  NOUT-1:0][SLOTS-1:0][LEN_W-1:0]         out_len,
    input logic                                                            cred_valid,
    input logic                                                            evt_unsupported_id
);

  import dnb_pkg::*;

  for (genvar x = 0; x < NOUT; x++) begin : g_class
    a_slot_order :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[x][1] |-> out_valid[x][0])
    else $error("unpacker class %0d: slot 1 valid without slot 0", x);

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(out_valid[x]) <= SLOTS)
    else $error("unpacker class %0d: more than two messages in one cycle", x);

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic [UW-1:0] hdr;
      logic          upper_zero;
      assign hdr = out_data[x][s][0];
      always_comb begin
        upper_zero = 1'b1;
        for (int k = 0; k < M; k++) begin
          if ((k >= int'(out_len[x][s])) && (out_data[x][s][k] != '0)) upper_zero = 1'b0;
        end
      end

      a_len :
      assert property (@(posedge clk) disable iff (!rst_n)
                       out_valid[x][s] |-> (int'(out_len[x][s]) == msg_units_narrow(
          CFG, hdr, int'(narrow_log2)
      )) && (out_len[x][s] != '0))
      else $error("unpacker class %0d slot %0d: num_units does not match the header", x, s);

      a_class :
      assert property (@(posedge clk) disable iff (!rst_n) out_valid[x][s] |-> (msg_class(
          msg_type_e'(hdr[3:0])
      ) == msg_class_e'(x)) && (hdr[3:0] != 4'd0) && !hdr[3])
      else $error("unpacker class %0d slot %0d: header type of another class", x, s);

      a_upper_zero :
      assert property (@(posedge clk) disable iff (!rst_n) out_valid[x][s] |-> upper_zero)
      else $error("unpacker class %0d slot %0d: units above num_units not zero", x, s);
    end

    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !run |=> (out_valid[x] == '0))
    else $error("unpacker class %0d: delivery while the link is down", x);
  end

  a_cred_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> !cred_valid)
  else $error("unpacker: credit return while the link is down");

  a_evt_id_cause :
  assert property (@(posedge clk) disable iff (!rst_n) evt_unsupported_id |-> $past(pl_valid))
  else $error("unpacker: dropped-ID event without a received flit");

endmodule

bind dnb_flit_unpacker dnb_flit_unpacker_sva #(
    .CFG(CFG)
) u_dnb_flit_unpacker_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .run               (run),
    .narrow_log2       (narrow_q),
    .pl_valid          (fdi.pl_valid),
    .out_valid         (out_valid),
    .out_data          (out_data),
    .out_len           (out_len),
    .cred_valid        (credit_rx.valid),
    .evt_unsupported_id(evt_unsupported_id)
);
