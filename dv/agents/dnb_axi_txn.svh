// dnb_axi_txn: one AXI4 transaction (a write: AW attributes, W beats, B response; or a read: AR
// attributes, R beats) as a manager agent issues it or a subordinate agent observes it.
// Fields: the AW/AR attributes; data, strb, wuser one entry per beat (writes: W beats; reads: the
// R beats received); resp one entry for a write (BRESP) and one per beat for a read (RRESP); buser
// and ruser the response user fields. Cycles: start_cycle when the address valid first rose,
// accept_cycle at the address handshake, end_cycle at the B handshake or the last R beat (cycle
// base: see the agent that fills them). die: the die of the port.
// randomize_write() and randomize_read() draw a random legal AXI4 request with $urandom for a die
// configuration (AXI4 burst rules: INCR within a 4 KB page, WRAP of 2, 4, 8 or 16 beats from an
// address aligned to the beat size, FIXED of at most 16 beats; sizes up to the die's data width;
// write strobes only on the byte lanes of each beat). beat_addr() and beat_lanes() give the address
// and byte lanes of beat n by the address formulas of the AMBA AXI4 specification ("Transfer
// address"). aw_done, w_done, w_lead are the manager agent's bookkeeping.
class dnb_axi_txn;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int PAGE_BYTES = 4096;
  localparam int EXCL_MAX_BYTES = 128;  // AXI4 exclusive access: at most 128 bytes

  // Allowed-burst mask bits of randomize_write() and randomize_read()
  localparam logic [2:0] ALLOW_FIXED = 3'b001;
  localparam logic [2:0] ALLOW_INCR = 3'b010;
  localparam logic [2:0] ALLOW_WRAP = 3'b100;
  localparam logic [2:0] ALLOW_ALL = 3'b111;

  bit is_write;
  bit [TXN_ID_W-1:0] id;
  bit [AXI_ADDR_W-1:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [3:0] region;
  bit [AXI_USER_W-1:0] user;
  bit [AXI_DATA_W-1:0] data[$];
  bit [AXI_DATA_W/8-1:0] strb[$];
  bit [AXI_USER_W-1:0] wuser[$];
  bit [1:0] resp[$];
  bit [AXI_USER_W-1:0] buser;
  bit [AXI_USER_W-1:0] ruser[$];
  longint start_cycle;
  longint accept_cycle;
  longint end_cycle;
  int die = -1;

  // Beat that carries WLAST: -1 the last beat (AXI4); another value makes a write whose WLAST
  // disagrees with AWLEN (chapter "Protocol layer", W5), for tests of that report.
  int wlast_beat = -1;

  // Manager agent bookkeeping
  bit aw_done;  // address handshake done
  bit w_done;  // every W beat handed over
  bit w_lead;  // W beats may be offered before the AW handshake

  function int beats();
    return int'(len) + 1;
  endfunction

  function int bytes_per_beat();
    return 1 << size;
  endfunction

  // Address of beat n (0 = first), AMBA AXI4 "Transfer address" formulas.
  function bit [AXI_ADDR_W-1:0] beat_addr(int n);
    bit [AXI_ADDR_W-1:0] nb;
    bit [AXI_ADDR_W-1:0] aligned;
    bit [AXI_ADDR_W-1:0] total;
    bit [AXI_ADDR_W-1:0] lower_wrap;
    bit [AXI_ADDR_W-1:0] a;
    nb = AXI_ADDR_W'(unsigned'(bytes_per_beat()));
    aligned = addr & ~(nb - 1);
    if (burst == BURST_FIXED || n == 0) return addr;
    a = aligned + unsigned'(AXI_ADDR_W'(n)) * nb;
    if (burst == BURST_WRAP) begin
      total = nb * unsigned'(AXI_ADDR_W'(beats()));
      lower_wrap = addr & ~(total - 1);
      if (a >= lower_wrap + total) a = a - total;
    end
    return a;
  endfunction

  // Byte lanes [lo, hi] of beat n on a bus of bus_bytes bytes.
  function void beat_lanes(int n, int bus_bytes, output int lo, output int hi);
    bit [AXI_ADDR_W-1:0] a;
    bit [AXI_ADDR_W-1:0] nb;
    bit [AXI_ADDR_W-1:0] bus_base;
    a = beat_addr(n);
    nb = AXI_ADDR_W'(unsigned'(bytes_per_beat()));
    bus_base = a & ~unsigned'(AXI_ADDR_W'(bus_bytes - 1));
    lo = int'(a - bus_base);
    hi = int'((a & ~(nb - 1)) + nb - 1 - bus_base);
  endfunction

  // Strobe mask of the byte lanes of beat n.
  function bit [AXI_DATA_W/8-1:0] lane_mask(int n, int bus_bytes);
    int lo;
    int hi;
    bit [AXI_DATA_W/8-1:0] m;
    beat_lanes(n, bus_bytes, lo, hi);
    m = '0;
    for (int i = lo; i <= hi; i++) m[i] = 1'b1;
    return m;
  endfunction

  function dnb_axi_txn copy();
    dnb_axi_txn t;
    t = new();
    t.is_write = is_write;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = lock;
    t.cache = cache;
    t.prot = prot;
    t.qos = qos;
    t.region = region;
    t.user = user;
    t.data = data;
    t.strb = strb;
    t.wuser = wuser;
    t.resp = resp;
    t.buser = buser;
    t.ruser = ruser;
    t.start_cycle = start_cycle;
    t.accept_cycle = accept_cycle;
    t.end_cycle = end_cycle;
    t.die = die;
    t.aw_done = aw_done;
    t.w_done = w_done;
    t.w_lead = w_lead;
    t.wlast_beat = wlast_beat;
    return t;
  endfunction

  function string to_string();
    string s;
    s = $sformatf(
        "%s die %0d id %0h addr 0x%0h len %0d size %0d burst %0d lock %0d cache %0h",
        is_write ? "WR" : "RD",
        die,
        id,
        addr,
        len,
        size,
        burst,
        lock,
        cache
    );
    s = {s, $sformatf(" prot %0h qos %0h region %0h user %0h", prot, qos, region, user)};
    s = {s, $sformatf(" beats %0d resp", data.size())};
    foreach (resp[i]) begin
      if (i < 4) s = {s, $sformatf(" %0d", resp[i])};
    end
    if (resp.size() > 4) s = {s, " .."};
    s = {s, $sformatf(" cycles %0d/%0d/%0d", start_cycle, accept_cycle, end_cycle)};
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Random legal requests
  // ---------------------------------------------------------------------------------------------
  // A random AXI4 cache value of the legal encodings (AMBA AXI4 "Memory types").
  static function bit [3:0] random_cache();
    bit [3:0] legal[10] = '{4'h0, 4'h1, 4'h2, 4'h3, 4'h6, 4'h7, 4'hA, 4'hB, 4'hE, 4'hF};
    return legal[$urandom_range(9, 0)];
  endfunction

  static function int log2_int(int v);
    int r;
    r = 0;
    while ((1 << (r + 1)) <= v) r++;
    return r;
  endfunction

  // Attributes of a random request. base and span bound the addresses: the request's bytes lie in
  // [base, base + span); base is 4 KB aligned, span a multiple of 4 KB. max_beats bounds AxLEN + 1
  // (INCR); allow is a mask of ALLOW_FIXED, ALLOW_INCR, ALLOW_WRAP; narrow_pct is the share (in
  // percent) of requests with a beat size below the die's data width; id_max bounds the ID
  // (-1: any ID of the die's width).
  function void randomize_request(dnb_pkg::cfg_t cfg, bit write, bit [AXI_ADDR_W-1:0] base = '0,
                                  longint unsigned span = 64'h10_0000, int max_beats = 256,
                                  bit [2:0] allow = ALLOW_ALL, int narrow_pct = 30,
                                  int id_max = -1);
    int bus_bytes;
    int max_size;
    int nb;
    int n;
    int total;
    int page_count;
    longint unsigned page;
    longint unsigned offset;
    bit [2:0] allowed;
    int pick;
    bus_bytes = cfg.axi_data_w / 8;
    max_size  = log2_int(bus_bytes);
    allowed   = (allow == 3'b000) ? ALLOW_INCR : allow;
    if (max_beats < 1) max_beats = 1;
    if (max_beats > 256) max_beats = 256;
    is_write = write;
    // ID
    if (id_max < 0) id_max = (1 << cfg.axi_id_w) - 1;
    id = TXN_ID_W'($urandom_range(unsigned'(id_max), 0));
    // Burst type
    do begin
      pick  = int'($urandom_range(9, 0));
      burst = (pick < 2) ? BURST_FIXED : (pick < 7) ? BURST_INCR : BURST_WRAP;
    end while (!allowed[burst]);
    // Size
    size = (int'($urandom_range(99, 0)) < narrow_pct) ? 3'($urandom_range(unsigned'(max_size), 0)) :
        3'(unsigned'(max_size));
    nb = 1 << size;
    // Length
    case (burst)
      BURST_WRAP: begin
        n = 2 << $urandom_range(3, 0);
        while (n > max_beats && n > 2) n = n / 2;
      end
      BURST_FIXED: n = int'($urandom_range(unsigned'((max_beats < 16) ? max_beats : 16), 1));
      default: begin
        pick = int'($urandom_range(9, 0));
        if (pick < 5) n = int'($urandom_range(unsigned'((max_beats < 4) ? max_beats : 4), 1));
        else if (pick < 8)
          n = int'($urandom_range(unsigned'((max_beats < 16) ? max_beats : 16), 1));
        else n = int'($urandom_range(unsigned'(max_beats), 1));
        if (n * nb > PAGE_BYTES) n = PAGE_BYTES / nb;
      end
    endcase
    len = 8'(unsigned'(n - 1));
    total = (burst == BURST_FIXED) ? nb : n * nb;
    // Address: a page of the range, then an offset whose aligned form keeps the burst inside it
    page_count = int'(span / 64'(unsigned'(PAGE_BYTES)));
    if (page_count < 1) page_count = 1;
    page = base + 64'($urandom_range(unsigned'(page_count - 1), 0)) * 64'(unsigned'(PAGE_BYTES));
    if (burst == BURST_WRAP) begin
      offset = 64'($urandom_range(unsigned'(PAGE_BYTES / nb - 1), 0)) * unsigned'(64'(nb));
    end else begin
      offset = 64'($urandom_range(unsigned'((PAGE_BYTES - total) / nb), 0)) * unsigned'(64'(nb));
      if ($urandom_range(3, 0) == 0) offset += 64'($urandom_range(unsigned'(nb - 1), 0));
    end
    addr = AXI_ADDR_W'(page + offset);
    // Other attributes. An exclusive access must be a power of two bytes, at most 128, aligned
    // to its total size, and at most 16 beats (AMBA AXI4 "Exclusive access restrictions").
    lock = 1'b0;
    if ($urandom_range(
            9, 0
        ) == 0 && burst != BURST_FIXED && total <= EXCL_MAX_BYTES && (total & (total - 1)) == 0 &&
            n <= 16 && (addr & unsigned'(AXI_ADDR_W'(total - 1))) == 0) begin
      lock = 1'b1;
    end
    cache = random_cache();
    prot = 3'($urandom());
    qos = 4'($urandom());
    region = 4'($urandom());
    user = AXI_USER_W'($urandom() & ((1 << cfg.axi_user_w) - 1));
    data.delete();
    strb.delete();
    wuser.delete();
    resp.delete();
    ruser.delete();
    buser = '0;
    start_cycle = 0;
    accept_cycle = 0;
    end_cycle = 0;
    aw_done = 1'b0;
    w_done = 1'b0;
  endfunction

  // A random write: attributes as randomize_request(); random data on the whole bus; per beat a
  // strobe on the beat's byte lanes only: all of them (most beats) or a random subset.
  function void randomize_write(dnb_pkg::cfg_t cfg, bit [AXI_ADDR_W-1:0] base = '0,
                                longint unsigned span = 64'h10_0000, int max_beats = 256,
                                bit [2:0] allow = ALLOW_ALL, int narrow_pct = 30, int id_max = -1,
                                int partial_strb_pct = 25);
    int bus_bytes;
    bus_bytes = cfg.axi_data_w / 8;
    randomize_request(cfg, 1'b1, base, span, max_beats, allow, narrow_pct, id_max);
    for (int b = 0; b < beats(); b++) begin
      bit [  AXI_DATA_W-1:0] d;
      bit [AXI_DATA_W/8-1:0] m;
      for (int w = 0; w < AXI_DATA_W / 32; w++) d[32*w+:32] = $urandom();
      if (cfg.axi_data_w < AXI_DATA_W) d = d & ((AXI_DATA_W'(1'b1) << cfg.axi_data_w) - 1);
      m = lane_mask(b, bus_bytes);
      if (int'($urandom_range(99, 0)) < partial_strb_pct) begin
        bit [AXI_DATA_W/8-1:0] r;
        for (int w = 0; w < AXI_DATA_W / 256; w++) r[32*w+:32] = $urandom();
        m = m & r;
      end
      data.push_back(d);
      strb.push_back(m);
      wuser.push_back(AXI_USER_W'($urandom() & ((1 << cfg.axi_user_w) - 1)));
    end
  endfunction

  function void randomize_read(dnb_pkg::cfg_t cfg, bit [AXI_ADDR_W-1:0] base = '0,
                               longint unsigned span = 64'h10_0000, int max_beats = 256,
                               bit [2:0] allow = ALLOW_ALL, int narrow_pct = 30, int id_max = -1);
    randomize_request(cfg, 1'b0, base, span, max_beats, allow, narrow_pct, id_max);
  endfunction

endclass
