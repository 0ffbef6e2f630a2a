// dnb_flit_unpack_route: delivery of completed messages to the class outputs of the unpacker.
// Function: takes the up to five messages completed by one flit (oldest first) and gives each of
//   the classes REQ, RSP and STRM its first message in slot 0 and its second in slot 1; the first
//   credit return goes to the credit output. A third message of a class or a second credit return
//   in one flit breaks the packing rules: it is dropped and reported as a message error together
//   with the type errors of the flit. All outputs are registered.
// Latency: 1 cycle (completes the unpacker's 2 cycles from FDI to delivery).
// Handshakes: none; slot 1 is never valid without slot 0.
module dnb_flit_unpack_route #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int UW = dnb_pkg::UNIT_W,
    localparam int LEN_W = $clog2(M + 1),
    localparam int NMSG = dnb_pkg::MAX_HDRS_PER_FLIT + 1,
    localparam int NOUT = 3,  // REQ, RSP, STRM
    localparam int SLOTS = dnb_pkg::MAX_CLASS_ENDS_PER_FLIT
) (
    // Clock and reset
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         run,
    // Completed messages of this flit, oldest first
    input  logic                [NMSG-1:0]                               msg_valid,
    input  dnb_pkg::msg_class_e [NMSG-1:0]                               msg_cls,
    input  logic                [NMSG-1:0][LEN_W-1:0]                    msg_len,
    input  logic                [NMSG-1:0][    M-1:0][   UW-1:0]         msg_data,
    input  logic                                                         type_error,
    // Class outputs, index = dnb_pkg::msg_class_e
    output logic                [NOUT-1:0][SLOTS-1:0]                    out_valid,
    output logic                [NOUT-1:0][SLOTS-1:0][    M-1:0][UW-1:0] out_data,
    output logic                [NOUT-1:0][SLOTS-1:0][LEN_W-1:0]         out_len,
    // Credit return output
    output logic                                                         cred_valid,
    output dnb_pkg::credits_t                                            cred_credits,
    // Event
    output logic                                                         evt_msg_error
);

  import dnb_pkg::*;

  if (SLOTS != 2) begin : g_bad_slots
    $error("dnb_flit_unpack_route: two delivery slots per class expected");
  end

  // Per class: one-hot pick of the first and second message, and a third one (a rule break).
  logic [NOUT-1:0][NMSG-1:0] pick0;
  logic [NOUT-1:0][NMSG-1:0] pick1;
  logic [NOUT-1:0]           over;
  logic [NMSG-1:0]           pick_cred;
  logic                      over_cred;

  always_comb begin
    for (int x = 0; x < NOUT; x++) begin
      logic seen1;
      logic seen2;
      seen1    = 1'b0;
      seen2    = 1'b0;
      over[x]  = 1'b0;
      pick0[x] = '0;
      pick1[x] = '0;
      for (int i = 0; i < NMSG; i++) begin
        if (msg_valid[i] && (msg_cls[i] == msg_class_e'(x))) begin
          pick0[x][i] = !seen1;
          pick1[x][i] = seen1 && !seen2;
          over[x]     = over[x] || seen2;
          seen2       = seen2 || seen1;
          seen1       = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic seen;
    seen      = 1'b0;
    over_cred = 1'b0;
    pick_cred = '0;
    for (int i = 0; i < NMSG; i++) begin
      if (msg_valid[i] && (msg_cls[i] == CLS_CRED)) begin
        pick_cred[i] = !seen;
        over_cred    = over_cred || seen;
        seen         = 1'b1;
      end
    end
  end

  // AND-OR selects over the one-hot picks.
  logic [NOUT-1:0][SLOTS-1:0]                    out_valid_d;
  logic [NOUT-1:0][SLOTS-1:0][    M-1:0][UW-1:0] out_data_d;
  logic [NOUT-1:0][SLOTS-1:0][LEN_W-1:0]         out_len_d;
  logic [  UW-1:0]                               cred_unit;

  always_comb begin
    out_data_d = '0;
    out_len_d  = '0;
    for (int x = 0; x < NOUT; x++) begin
      out_valid_d[x][0] = run && (pick0[x] != '0);
      out_valid_d[x][1] = run && (pick1[x] != '0);
      for (int i = 0; i < NMSG; i++) begin
        if (pick0[x][i]) out_data_d[x][0] = msg_data[i];
        if (pick1[x][i]) out_data_d[x][1] = msg_data[i];
        out_len_d[x][0] = out_len_d[x][0] | (msg_len[i] & {LEN_W{pick0[x][i]}});
        out_len_d[x][1] = out_len_d[x][1] | (msg_len[i] & {LEN_W{pick1[x][i]}});
      end
    end
  end

  always_comb begin
    cred_unit = '0;
    for (int i = 0; i < NMSG; i++) begin
      cred_unit = cred_unit | (msg_data[i][0] & {UW{pick_cred[i]}});
    end
  end

  // -----------------------------------------------------------------------------------------
  // Output registers
  // -----------------------------------------------------------------------------------------

  logic      [NOUT-1:0][SLOTS-1:0] out_valid_q;
  logic                            cred_valid_q;
  logic                            evt_q;
  cred_hdr_t                       cred_hdr;

  assign cred_hdr = cred_hdr_t'(cred_unit);

  // Only the counts of a credit return are delivered.
  logic unused_cred_fields;
  assign unused_cred_fields = ^{cred_hdr.rsvd_hi, cred_hdr.rsvd_lo, cred_hdr.msg_type};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= '0;
      cred_valid_q <= 1'b0;
      evt_q        <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      cred_valid_q <= run && (pick_cred != '0);
      evt_q        <= run && (type_error || (over != '0) || over_cred);
    end
  end

  // Each output slot runs on its own copy of clk gated by the slot's valid: no write-enable
  // multiplexer on its bits.
  for (genvar x = 0; x < NOUT; x++) begin : g_out
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic                     slot_clk;
      logic [    M-1:0][UW-1:0] data_q;
      logic [LEN_W-1:0]         len_q;

      dnb_clk_gate u_clk_gate (
          .clk    (clk),
          .en     (out_valid_d[x][s]),
          .test_en(1'b0),
          .gclk   (slot_clk)
      );

      // Local registers (one clocking per variable), driven onto the output port.
      always_ff @(posedge slot_clk) begin
        data_q <= out_data_d[x][s];
        len_q  <= out_len_d[x][s];
      end

      assign out_data[x][s] = data_q;
      assign out_len[x][s]  = len_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_cred != '0) begin
      cred_credits <= cred_hdr.credits;
    end
  end

  assign out_valid     = out_valid_q;
  assign cred_valid    = cred_valid_q;
  assign evt_msg_error = evt_q;

endmodule
