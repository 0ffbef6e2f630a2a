// dnb_tb_axis_if: testbench view of one AXI4-Stream port (TVALID, TREADY, TDATA, TSTRB, TKEEP,
// TLAST, TID, TDEST, TUSER). Used for the DUT's stream input (the testbench is the transmitter:
// modport mst) and its stream output (the testbench is the receiver: modport slv).
//
// Clocking blocks (rising edge of clk): mst_cb drives the payload and TVALID and samples TREADY;
// slv_cb drives TREADY and samples the rest; mon_cb samples every signal. Inputs are sampled in
// the step before the edge (#1step), outputs change right after it.
interface dnb_tb_axis_if #(
    parameter int DATA_W = 1024,
    parameter int ID_W   = 8,
    parameter int DEST_W = 8,
    parameter int USER_W = 32
) (
    input logic clk,
    input logic rst_n
);

  localparam int STRB_W = DATA_W / 8;

  logic              tvalid;
  logic              tready;
  logic [DATA_W-1:0] tdata;
  logic [STRB_W-1:0] tstrb;
  logic [STRB_W-1:0] tkeep;
  logic              tlast;
  logic [  ID_W-1:0] tid;
  logic [DEST_W-1:0] tdest;
  logic [USER_W-1:0] tuser;

  // What each side's clocking block drives. A clocking block output must not also be driven by
  // a continuous assignment, and the port signals are (by the DUT's output ports), so mst_cb and
  // slv_cb drive these copies; dnb_tb_axis_mst_drive or dnb_tb_axis_slv_drive, instantiated
  // beside the interface, assigns the copies of the testbench's side to the port signals.
  // Transmitter side (mst_cb)
  logic              mst_tvalid;
  logic [DATA_W-1:0] mst_tdata;
  logic [STRB_W-1:0] mst_tstrb;
  logic [STRB_W-1:0] mst_tkeep;
  logic              mst_tlast;
  logic [  ID_W-1:0] mst_tid;
  logic [DEST_W-1:0] mst_tdest;
  logic [USER_W-1:0] mst_tuser;
  // Receiver side (slv_cb)
  logic              slv_tready;

  clocking mst_cb @(posedge clk);
    output tvalid = mst_tvalid;
    output tdata = mst_tdata;
    output tstrb = mst_tstrb;
    output tkeep = mst_tkeep;
    output tlast = mst_tlast;
    output tid = mst_tid;
    output tdest = mst_tdest;
    output tuser = mst_tuser;
    input tready;
  endclocking

  clocking slv_cb @(posedge clk);
    input tvalid, tdata, tstrb, tkeep, tlast, tid, tdest, tuser;
    output tready = slv_tready;
  endclocking

  clocking mon_cb @(posedge clk);
    input tvalid, tready, tdata, tstrb, tkeep, tlast, tid, tdest, tuser;
  endclocking

  modport mst(clocking mst_cb, input clk, input rst_n);
  modport slv(clocking slv_cb, input clk, input rst_n);
  modport mon(clocking mon_cb, input clk, input rst_n);

  // Idle values of one side through its clocking block, effective at the next edge.
  task automatic drive_idle_mst();
    mst_cb.tvalid <= 1'b0;
  endtask

  task automatic drive_idle_slv();
    slv_cb.tready <= 1'b0;
  endtask

endinterface
