// dnb_cov_collector: functional coverage of the protocol layer sampled from the testbench
// interfaces of both dies (chapter "Test plan", coverage): at every AW and AR handshake on s_axi,
// the burst type x length x size of the request; at every B and R handshake on s_axi, the response
// code; at every s_axis handshake, the TKEEP pattern (all ones, all zero, contiguous low bytes,
// sparse) and whether TSTRB differs from TKEEP; at every B and every last R beat on s_axi, the
// reorder depth: how many requests of the same direction accepted earlier on that port were still
// outstanding (responses that overtook older ones of other IDs). The covergroups are compiled only
// with Verilator's --coverage-user; get_coverage() returns 0 there, so the collector asserts
// nothing: coverage is read from the coverage data file.
class dnb_cov_collector extends dnb_component;

  localparam int KEEP_ONES = 0;
  localparam int KEEP_ZERO = 1;
  localparam int KEEP_LOW = 2;
  localparam int KEEP_SPARSE = 3;

  dnb_die dies[NUM_DIES];

  // Sampled values
  bit is_read;
  bit [1:0] burst;
  int beats;
  bit [2:0] size;
  bit [1:0] resp;
  int keep_kind;
  bit strb_differs;
  int depth;

  // Per die and direction: IDs of the outstanding requests in acceptance order
  protected int wr_ids[NUM_DIES][$];
  protected int rd_ids[NUM_DIES][$];

  covergroup cg_burst;
    cp_dir: coverpoint is_read {bins write = {0}; bins read = {1};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint beats {
      bins one = {1};
      bins two = {2};
      bins four = {[3 : 4]};
      bins eight = {[5 : 8]};
      bins sixteen = {[9 : 16]};
      bins long64 = {[17 : 64]};
      bins long256 = {[65 : 256]};
    }
    cp_size: coverpoint size {bins s[] = {[0 : 7]};}
    x_burst_len_size: cross cp_burst, cp_len, cp_size;
  endgroup

  covergroup cg_resp;
    cp_dir: coverpoint is_read {bins b = {0}; bins r = {1};}
    cp_resp: coverpoint resp {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  covergroup cg_keep;
    cp_keep: coverpoint keep_kind {
      bins all_ones = {KEEP_ONES};
      bins all_zero = {KEEP_ZERO};
      bins low_bytes = {KEEP_LOW};
      bins sparse = {KEEP_SPARSE};
    }
    cp_strb: coverpoint strb_differs {bins same = {0}; bins position = {1};}
    x_keep_strb: cross cp_keep, cp_strb;
  endgroup

  covergroup cg_reorder;
    cp_dir: coverpoint is_read {bins write = {0}; bins read = {1};}
    cp_depth: coverpoint depth {
      bins in_order = {0};
      bins d1 = {1};
      bins d2_3 = {[2 : 3]};
      bins d4_7 = {[4 : 7]};
      bins d8_15 = {[8 : 15]};
      bins d16_63 = {[16 : 63]};
      bins d64_up = {[64 : $]};
    }
    x_dir_depth: cross cp_dir, cp_depth;
  endgroup

  function new(string name, dnb_die die_a, dnb_die die_b);
    super.new(name);
    dies[DIE_A] = die_a;
    dies[DIE_B] = die_b;
    cg_burst = new();
    cg_resp = new();
    cg_keep = new();
    cg_reorder = new();
  endfunction

  virtual task run();
    foreach (dies[d]) begin
      automatic int dd = d;
      fork
        watch_axi(dd);
        watch_axis(dd);
      join_none
    end
  endtask

  protected function void sample_request(bit rd, bit [1:0] b, bit [7:0] len, bit [2:0] sz);
    is_read = rd;
    burst = b;
    beats = int'(len) + 1;
    size = sz;
    cg_burst.sample();
  endfunction

  protected function void sample_resp(bit rd, bit [1:0] r);
    is_read = rd;
    resp = r;
    cg_resp.sample();
  endfunction

  // The response for ID id completes the oldest outstanding request of that ID in q; its depth is
  // the number of older requests (of other IDs) still outstanding.
  protected function void sample_reorder(int d, bit rd, int id);
    int idx;
    idx = -1;
    if (rd) begin
      for (int i = 0; i < $size(rd_ids[d]); i++) begin
        if (idx < 0 && rd_ids[d][i] == id) idx = i;
      end
      if (idx < 0) return;
      rd_ids[d].delete(idx);
    end else begin
      for (int i = 0; i < $size(wr_ids[d]); i++) begin
        if (idx < 0 && wr_ids[d][i] == id) idx = i;
      end
      if (idx < 0) return;
      wr_ids[d].delete(idx);
    end
    is_read = rd;
    depth   = idx;
    cg_reorder.sample();
  endfunction

  protected task watch_axi(int d);
    s_axi_vif_t vif;
    vif = dies[d].s_axi;
    forever begin
      @(vif.mon_cb);
      if (vif.rst_n !== 1'b1) begin
        wr_ids[d].delete();
        rd_ids[d].delete();
        continue;
      end
      if (vif.mon_cb.bvalid === 1'b1 && vif.mon_cb.bready === 1'b1) begin
        sample_resp(1'b0, vif.mon_cb.bresp);
        sample_reorder(d, 1'b0, int'(vif.mon_cb.bid));
      end
      if (vif.mon_cb.rvalid === 1'b1 && vif.mon_cb.rready === 1'b1) begin
        sample_resp(1'b1, vif.mon_cb.rresp);
        if (vif.mon_cb.rlast === 1'b1) sample_reorder(d, 1'b1, int'(vif.mon_cb.rid));
      end
      if (vif.mon_cb.awvalid === 1'b1 && vif.mon_cb.awready === 1'b1) begin
        sample_request(1'b0, vif.mon_cb.awburst, vif.mon_cb.awlen, vif.mon_cb.awsize);
        wr_ids[d].push_back(int'(vif.mon_cb.awid));
      end
      if (vif.mon_cb.arvalid === 1'b1 && vif.mon_cb.arready === 1'b1) begin
        sample_request(1'b1, vif.mon_cb.arburst, vif.mon_cb.arlen, vif.mon_cb.arsize);
        rd_ids[d].push_back(int'(vif.mon_cb.arid));
      end
    end
  endtask

  // TKEEP pattern of a transfer on a port of bytes byte lanes.
  static function int keep_pattern(bit [AXI_DATA_W/8-1:0] keep, int bytes);
    bit [AXI_DATA_W/8-1:0] ones;
    bit [AXI_DATA_W/8-1:0] low;
    ones = '0;
    for (int i = 0; i < bytes; i++) ones[i] = 1'b1;
    keep &= ones;
    if (keep == ones) return KEEP_ONES;
    if (keep == '0) return KEEP_ZERO;
    // Contiguous from byte 0: keep + 1 is a power of two.
    low = keep + 1'b1;
    if ((low & (low - 1'b1)) == '0) return KEEP_LOW;
    return KEEP_SPARSE;
  endfunction

  protected task watch_axis(int d);
    axis_vif_t vif;
    int bytes;
    vif   = dies[d].s_axis;
    bytes = dies[d].cfg.axi_data_w / 8;
    forever begin
      @(vif.mon_cb);
      if (vif.rst_n === 1'b1 && vif.mon_cb.tvalid === 1'b1 && vif.mon_cb.tready === 1'b1) begin
        keep_kind = keep_pattern(vif.mon_cb.tkeep, bytes);
        strb_differs = (vif.mon_cb.tstrb != vif.mon_cb.tkeep);
        cg_keep.sample();
      end
    end
  endtask

endclass
