// dnb_tb_axi_mst_drive: the testbench takes the manager side of the AXI4 port BUS
// (the DUT's subordinate port): the testbench drives the AW, W and AR channels, BREADY and RREADY.
// Assigns what the clocking block mst_cb drives (the mst_* copies) to the port signals; the
// other signals of the port are driven by the DUT. Combinational, no handshake of its own.
module dnb_tb_axi_mst_drive (
    // The AXI4 port
    dnb_tb_axi_if bus
);

  assign bus.awid = bus.mst_awid;
  assign bus.awaddr = bus.mst_awaddr;
  assign bus.awlen = bus.mst_awlen;
  assign bus.awsize = bus.mst_awsize;
  assign bus.awburst = bus.mst_awburst;
  assign bus.awlock = bus.mst_awlock;
  assign bus.awcache = bus.mst_awcache;
  assign bus.awprot = bus.mst_awprot;
  assign bus.awqos = bus.mst_awqos;
  assign bus.awregion = bus.mst_awregion;
  assign bus.awuser = bus.mst_awuser;
  assign bus.awvalid = bus.mst_awvalid;
  assign bus.wdata = bus.mst_wdata;
  assign bus.wstrb = bus.mst_wstrb;
  assign bus.wlast = bus.mst_wlast;
  assign bus.wuser = bus.mst_wuser;
  assign bus.wvalid = bus.mst_wvalid;
  assign bus.bready = bus.mst_bready;
  assign bus.arid = bus.mst_arid;
  assign bus.araddr = bus.mst_araddr;
  assign bus.arlen = bus.mst_arlen;
  assign bus.arsize = bus.mst_arsize;
  assign bus.arburst = bus.mst_arburst;
  assign bus.arlock = bus.mst_arlock;
  assign bus.arcache = bus.mst_arcache;
  assign bus.arprot = bus.mst_arprot;
  assign bus.arqos = bus.mst_arqos;
  assign bus.arregion = bus.mst_arregion;
  assign bus.aruser = bus.mst_aruser;
  assign bus.arvalid = bus.mst_arvalid;
  assign bus.rready = bus.mst_rready;

endmodule
