// dnb_adapter_sva_inject: test helper bound into every dnb_d2d_top: on request of a test (through
// dnb_adapter_sva_pkg) it puts FDI beats with a foreign protocol ID or stack ID on the die's
// transmit FDI, so that the partner's unpacker must drop and count them (chapter "Protocol
// layer", unpacking). A beat is put only in a cycle where the packer offers nothing (lp_valid
// low) and the adapter takes a beat (pl_trdy high, link up): the FDI signals are forced from the
// falling edge before to the falling edge after the taking edge, with a zero payload. The packer
// keeps its own valid register, so it does not see the beat; the adapter numbers and sends it
// like any beat. Nothing is forced without a request.
// Latency: none. Handshakes: observes pl_trdy; one beat per request count.
module dnb_adapter_sva_inject #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic lp_valid,
    input logic pl_trdy,
    input logic partner_stack_id,
    // The die's FDI instance, whose transmit signals are forced
    dnb_fdi_if fdi
);

  int die_idx;
  bit forcing = 1'b0;

  initial die_idx = dnb_adapter_sva_pkg::die_of($sformatf("%m"));

  always @(negedge clk) begin
    if (forcing) begin
      release fdi.lp_valid;
      release fdi.lp_data;
      release fdi.lp_proto_id;
      release fdi.lp_stack_id;
      forcing = 1'b0;
      dnb_adapter_sva_pkg::inject_done(die_idx);
    end else if (rst_n === 1'b1 && link_up === 1'b1 && lp_valid === 1'b0 && pl_trdy === 1'b1 &&
                 dnb_adapter_sva_pkg::inject_pending(
            die_idx
        )) begin
      force fdi.lp_valid = 1'b1;
      force fdi.lp_data = '0;
      force fdi.lp_proto_id = dnb_adapter_sva_pkg::inject_proto[die_idx];
      force fdi.lp_stack_id = partner_stack_id ^ dnb_adapter_sva_pkg::inject_stack_flip[die_idx];
      forcing = 1'b1;
      dnb_adapter_sva_pkg::inject_start(die_idx);
    end
  end

endmodule

bind dnb_d2d_top dnb_adapter_sva_inject #(
    .CFG(CFG)
) u_adapter_sva_inject (
    .clk             (lclk),
    .rst_n           (l_rst_sync_n),
    .link_up         (u_link.link_up),
    .lp_valid        (u_fdi.lp_valid),
    .pl_trdy         (u_fdi.pl_trdy),
    .partner_stack_id(u_link.partner_stack_id),
    .fdi             (u_fdi)
);
