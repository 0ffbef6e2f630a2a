// dnb_axis_txn: one AXI4-Stream transfer (TDATA, TSTRB, TKEEP, TLAST, TID, TDEST, TUSER) as a
// stream agent sends or receives it; cycle is the handshake cycle (the agent's port clock), die
// the die of the port. randomize() draws a random transfer for a die configuration with $urandom:
// data on the die's width, TKEEP all ones except for null_pct percent of transfers (random null
// bytes), TSTRB all ones except for pos_pct percent (random position bytes, only where TKEEP is
// set; AXI4-Stream: TSTRB must be 0 where TKEEP is 0), IDs and user within the die's widths.
class dnb_axis_txn;

  bit [AXI_DATA_W-1:0] data;
  bit [AXI_DATA_W/8-1:0] strb;
  bit [AXI_DATA_W/8-1:0] keep;
  bit last;
  bit [AXIS_ID_W-1:0] tid;
  bit [AXIS_DEST_W-1:0] tdest;
  bit [AXIS_USER_W-1:0] tuser;
  longint cycle;
  int die = -1;

  function dnb_axis_txn copy();
    dnb_axis_txn t;
    t = new();
    t.data = data;
    t.strb = strb;
    t.keep = keep;
    t.last = last;
    t.tid = tid;
    t.tdest = tdest;
    t.tuser = tuser;
    t.cycle = cycle;
    t.die = die;
    return t;
  endfunction

  function string to_string();
    return $sformatf(
        "die %0d tid %0h tdest %0h tuser %0h last %0d keep %0h strb %0h cycle %0d",
        die,
        tid,
        tdest,
        tuser,
        last,
        keep,
        strb,
        cycle
    );
  endfunction

  function bit equals(dnb_axis_txn o);
    return o != null && data == o.data && strb == o.strb && keep == o.keep && last == o.last &&
        tid == o.tid && tdest == o.tdest && tuser == o.tuser;
  endfunction

  function void randomize_stream(dnb_pkg::cfg_t cfg, int null_pct = 10, int pos_pct = 10,
                                 int last_pct = 25);
    bit [AXI_DATA_W/8-1:0] ones;
    bit [AXI_DATA_W/8-1:0] r;
    ones = '0;
    for (int i = 0; i < cfg.axi_data_w / 8; i++) ones[i] = 1'b1;
    for (int w = 0; w < AXI_DATA_W / 32; w++) data[32*w+:32] = $urandom();
    if (cfg.axi_data_w < AXI_DATA_W) data = data & ((AXI_DATA_W'(1'b1) << cfg.axi_data_w) - 1);
    keep = ones;
    if (int'($urandom_range(99, 0)) < null_pct) begin
      for (int w = 0; w < AXI_DATA_W / 256; w++) r[32*w+:32] = $urandom();
      keep = ones & r;
    end
    strb = keep;
    if (int'($urandom_range(99, 0)) < pos_pct) begin
      for (int w = 0; w < AXI_DATA_W / 256; w++) r[32*w+:32] = $urandom();
      strb = keep & r;
    end
    last  = int'($urandom_range(99, 0)) < last_pct;
    tid   = AXIS_ID_W'($urandom() & ((1 << cfg.axis_id_w) - 1));
    tdest = AXIS_DEST_W'($urandom() & ((1 << cfg.axis_dest_w) - 1));
    tuser = AXIS_USER_W'(64'($urandom()) & ((64'(1'b1) << cfg.axis_user_w) - 1));
  endfunction

endclass
