// dnb_tb_axis_slv_drive: the testbench takes the receiver side of the AXI4-Stream port BUS (the
// DUT's stream output): the testbench drives TREADY.
// Assigns what the clocking block slv_cb drives (the copy slv_tready) to the port signal; TVALID
// and the payload are driven by the DUT. Combinational, no handshake of its own.
module dnb_tb_axis_slv_drive (
    // The AXI4-Stream port
    dnb_tb_axis_if bus
);

  assign bus.tready = bus.slv_tready;

endmodule
