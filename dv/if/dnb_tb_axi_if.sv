// dnb_tb_axi_if: testbench view of one AXI4 port with the full signal set of all five channels
// (AW, W, B, AR, R, including lock, cache, prot, QoS, region and user). Used for the DUT's
// subordinate port (the testbench is the manager: modport mst) and for its manager port (the
// testbench is the subordinate: modport slv).
//
// Clocking blocks (all on the rising edge of clk):
//   mst_cb  a manager's driver: drives AW, W, AR payloads and valids, BREADY, RREADY; samples the
//           readies and the B and R channels.
//   slv_cb  a subordinate's driver: drives the readies and the B and R channels; samples requests.
//   mon_cb  a passive monitor: samples every signal.
// Inputs are sampled in the step before the edge (#1step); outputs change right after the edge,
// so a driver that writes through its clocking block never races the DUT's flops.
// rst_n is the active-low reset of the port's clock domain, as the testbench drives it.
interface dnb_tb_axi_if #(
    parameter int ADDR_W = 64,
    parameter int DATA_W = 1024,
    parameter int ID_W   = 8,
    parameter int USER_W = 16
) (
    input logic clk,
    input logic rst_n
);

  localparam int STRB_W = DATA_W / 8;

  // Write address channel
  logic [  ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [       7:0] awlen;
  logic [       2:0] awsize;
  logic [       1:0] awburst;
  logic              awlock;
  logic [       3:0] awcache;
  logic [       2:0] awprot;
  logic [       3:0] awqos;
  logic [       3:0] awregion;
  logic [USER_W-1:0] awuser;
  logic              awvalid;
  logic              awready;

  // Write data channel
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic              wlast;
  logic [USER_W-1:0] wuser;
  logic              wvalid;
  logic              wready;

  // Write response channel
  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic [USER_W-1:0] buser;
  logic              bvalid;
  logic              bready;

  // Read address channel
  logic [  ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic              arlock;
  logic [       3:0] arcache;
  logic [       2:0] arprot;
  logic [       3:0] arqos;
  logic [       3:0] arregion;
  logic [USER_W-1:0] aruser;
  logic              arvalid;
  logic              arready;

  // Read data channel
  logic [  ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic [USER_W-1:0] ruser;
  logic              rvalid;
  logic              rready;

  // What each side's clocking block drives. A clocking block output must not also be driven by
  // a continuous assignment, and the port signals are (by the DUT's output ports), so mst_cb and
  // slv_cb drive these copies; dnb_tb_axi_mst_drive or dnb_tb_axi_slv_drive, instantiated beside
  // the interface, assigns the copies of the testbench's side to the port signals.
  // Manager side (mst_cb)
  logic [  ID_W-1:0] mst_awid;
  logic [ADDR_W-1:0] mst_awaddr;
  logic [       7:0] mst_awlen;
  logic [       2:0] mst_awsize;
  logic [       1:0] mst_awburst;
  logic              mst_awlock;
  logic [       3:0] mst_awcache;
  logic [       2:0] mst_awprot;
  logic [       3:0] mst_awqos;
  logic [       3:0] mst_awregion;
  logic [USER_W-1:0] mst_awuser;
  logic              mst_awvalid;
  logic [DATA_W-1:0] mst_wdata;
  logic [STRB_W-1:0] mst_wstrb;
  logic              mst_wlast;
  logic [USER_W-1:0] mst_wuser;
  logic              mst_wvalid;
  logic              mst_bready;
  logic [  ID_W-1:0] mst_arid;
  logic [ADDR_W-1:0] mst_araddr;
  logic [       7:0] mst_arlen;
  logic [       2:0] mst_arsize;
  logic [       1:0] mst_arburst;
  logic              mst_arlock;
  logic [       3:0] mst_arcache;
  logic [       2:0] mst_arprot;
  logic [       3:0] mst_arqos;
  logic [       3:0] mst_arregion;
  logic [USER_W-1:0] mst_aruser;
  logic              mst_arvalid;
  logic              mst_rready;
  // Subordinate side (slv_cb)
  logic              slv_awready;
  logic              slv_wready;
  logic [  ID_W-1:0] slv_bid;
  logic [       1:0] slv_bresp;
  logic [USER_W-1:0] slv_buser;
  logic              slv_bvalid;
  logic              slv_arready;
  logic [  ID_W-1:0] slv_rid;
  logic [DATA_W-1:0] slv_rdata;
  logic [       1:0] slv_rresp;
  logic              slv_rlast;
  logic [USER_W-1:0] slv_ruser;
  logic              slv_rvalid;

  // Manager side (testbench drives requests into the DUT's subordinate port).
  clocking mst_cb @(posedge clk);
    output awid = mst_awid;
    output awaddr = mst_awaddr;
    output awlen = mst_awlen;
    output awsize = mst_awsize;
    output awburst = mst_awburst;
    output awlock = mst_awlock;
    output awcache = mst_awcache;
    output awprot = mst_awprot;
    output awqos = mst_awqos;
    output awregion = mst_awregion;
    output awuser = mst_awuser;
    output awvalid = mst_awvalid;
    input awready;
    output wdata = mst_wdata;
    output wstrb = mst_wstrb;
    output wlast = mst_wlast;
    output wuser = mst_wuser;
    output wvalid = mst_wvalid;
    input wready;
    input bid, bresp, buser, bvalid;
    output bready = mst_bready;
    output arid = mst_arid;
    output araddr = mst_araddr;
    output arlen = mst_arlen;
    output arsize = mst_arsize;
    output arburst = mst_arburst;
    output arlock = mst_arlock;
    output arcache = mst_arcache;
    output arprot = mst_arprot;
    output arqos = mst_arqos;
    output arregion = mst_arregion;
    output aruser = mst_aruser;
    output arvalid = mst_arvalid;
    input arready;
    input rid, rdata, rresp, rlast, ruser, rvalid;
    output rready = mst_rready;
  endclocking

  // Subordinate side (testbench answers the DUT's manager port).
  clocking slv_cb @(posedge clk);
    input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion;
    input awuser, awvalid;
    output awready = slv_awready;
    input wdata, wstrb, wlast, wuser, wvalid;
    output wready = slv_wready;
    output bid = slv_bid;
    output bresp = slv_bresp;
    output buser = slv_buser;
    output bvalid = slv_bvalid;
    input bready;
    input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion;
    input aruser, arvalid;
    output arready = slv_arready;
    output rid = slv_rid;
    output rdata = slv_rdata;
    output rresp = slv_rresp;
    output rlast = slv_rlast;
    output ruser = slv_ruser;
    output rvalid = slv_rvalid;
    input rready;
  endclocking

  // Passive monitor: every signal sampled.
  clocking mon_cb @(posedge clk);
    input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion;
    input awuser, awvalid, awready;
    input wdata, wstrb, wlast, wuser, wvalid, wready;
    input bid, bresp, buser, bvalid, bready;
    input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion;
    input aruser, arvalid, arready;
    input rid, rdata, rresp, rlast, ruser, rvalid, rready;
  endclocking

  modport mst(clocking mst_cb, input clk, input rst_n);
  modport slv(clocking slv_cb, input clk, input rst_n);
  modport mon(clocking mon_cb, input clk, input rst_n);

  // Idle values (valids and readies 0) of one side through its clocking block, effective at the
  // next edge: a driver calls it at start and whenever the port's domain is in reset.
  task automatic drive_idle_mst();
    mst_cb.awvalid <= 1'b0;
    mst_cb.wvalid  <= 1'b0;
    mst_cb.arvalid <= 1'b0;
    mst_cb.bready  <= 1'b0;
    mst_cb.rready  <= 1'b0;
  endtask

  task automatic drive_idle_slv();
    slv_cb.awready <= 1'b0;
    slv_cb.wready  <= 1'b0;
    slv_cb.arready <= 1'b0;
    slv_cb.bvalid  <= 1'b0;
    slv_cb.rvalid  <= 1'b0;
  endtask

endinterface
