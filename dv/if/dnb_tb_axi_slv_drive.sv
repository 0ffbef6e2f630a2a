// dnb_tb_axi_slv_drive: the testbench takes the subordinate side of the AXI4 port BUS
// (the DUT's manager port): the testbench drives AWREADY, WREADY, ARREADY and the B and R channels.
// Assigns what the clocking block slv_cb drives (the slv_* copies) to the port signals; the
// other signals of the port are driven by the DUT. Combinational, no handshake of its own.
module dnb_tb_axi_slv_drive (
    // The AXI4 port
    dnb_tb_axi_if bus
);

  assign bus.awready = bus.slv_awready;
  assign bus.wready = bus.slv_wready;
  assign bus.bid = bus.slv_bid;
  assign bus.bresp = bus.slv_bresp;
  assign bus.buser = bus.slv_buser;
  assign bus.bvalid = bus.slv_bvalid;
  assign bus.arready = bus.slv_arready;
  assign bus.rid = bus.slv_rid;
  assign bus.rdata = bus.slv_rdata;
  assign bus.rresp = bus.slv_rresp;
  assign bus.rlast = bus.slv_rlast;
  assign bus.ruser = bus.slv_ruser;
  assign bus.rvalid = bus.slv_rvalid;

endmodule
