// dnb_tb_axis_mst_drive: the testbench takes the transmitter side of the AXI4-Stream port BUS (the
// DUT's stream input): the testbench drives TVALID and the payload.
// Assigns what the clocking block mst_cb drives (the mst_* copies) to the port signals; TREADY is
// driven by the DUT. Combinational, no handshake of its own.
module dnb_tb_axis_mst_drive (
    // The AXI4-Stream port
    dnb_tb_axis_if bus
);

  assign bus.tvalid = bus.mst_tvalid;
  assign bus.tdata = bus.mst_tdata;
  assign bus.tstrb = bus.mst_tstrb;
  assign bus.tkeep = bus.mst_tkeep;
  assign bus.tlast = bus.mst_tlast;
  assign bus.tid = bus.mst_tid;
  assign bus.tdest = bus.mst_tdest;
  assign bus.tuser = bus.mst_tuser;

endmodule
