// tb_tx_wconv_w: unit bench of the TX bridge's write conversion toward a narrower partner: the AW
// width converter (dnb_tx_wconv_ax) feeding the W path (dnb_tx_w_path) of a Baseband-DFE bridge
// (1024-bit beats), at ratio 1, 2 and 4.
//
// Random original writes (INCR, WRAP and FIXED, every size, unaligned starts, random strobes,
// AWLOCK) with random AW, W and queue backpressure. An intake stub takes each piece, gives it a
// tag and queues its descriptor for the W path, as the AW intake does. Checked against a model
// written from the chapter "Protocol layer" (sections "Data-width conversion" and "Bursts") and
// the AXI4 beat address rules, not from the RTL:
//   - pieces: unsplit when AWSIZE fits the partner (attributes unchanged), else AWSIZE = the
//     partner's beat, AWLOCK 0, INCR one piece, WRAP one WRAP piece of at most 16 beats or two
//     INCR pieces, FIXED one INCR piece per beat; each piece a legal AXI4 burst (no 4 KB
//     crossing); piece_last on the last piece only;
//   - W messages: per piece AWLEN + 1 messages with the piece's tag, the last flag on the last;
//     data and strobes in compact form (nothing above the partner's width, strobe units exactly
//     when the partner-width strobes are not all ones); the bytes the narrow beats write, in
//     order and by address, equal the bytes of the original's beats with their strobes;
//   - throughput: 4 KB writes at ratio 4 without backpressure produce a narrow beat in at least
//     95 % of the cycles of the burst.
module tb_tx_wconv_w;

  import dnb_pkg::*;

  typedef longint unsigned u64;
  typedef int unsigned u32;

  localparam dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE;
  localparam int DW = CFG.axi_data_w;
  localparam u32 SW = DW / 8;
  localparam u32 LOG2W = $clog2(SW);
  localparam int TAG_W = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int W_E_W = dnb_tx_pkg::entry_w(dnb_tx_pkg::w_units(DW));
  localparam u32 NUM_RANDOM = 400;  // random writes per ratio
  localparam u32 NUM_PERF = 16;  // 4 KB writes of the throughput phase

  logic                                              clk = 1'b0;
  logic                                              rst_n;
  logic                 [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2;

  // Original AW toward the converter
  logic                                              aw_valid;
  logic                                              aw_ready;
  logic                 [          CFG.axi_id_w-1:0] aw_id;
  logic                 [        CFG.axi_addr_w-1:0] aw_addr;
  logic                 [                       7:0] aw_len;
  logic                 [                       2:0] aw_size;
  logic                 [                       1:0] aw_burst;
  logic                                              aw_lock;
  logic                 [        CFG.axi_user_w-1:0] aw_user;

  // Pieces
  logic                                              p_valid;
  logic                                              p_ready;
  logic                                              p_take;
  logic                 [          CFG.axi_id_w-1:0] p_id;
  logic                 [        CFG.axi_addr_w-1:0] p_addr;
  logic                 [                       7:0] p_len;
  logic                 [                       2:0] p_size;
  logic                 [                       1:0] p_burst;
  logic                                              p_lock;
  logic                 [                       3:0] p_cache;
  logic                 [                       2:0] p_prot;
  logic                 [                       3:0] p_qos;
  logic                 [                       3:0] p_region;
  logic                 [        CFG.axi_user_w-1:0] p_user;
  logic                                              p_last;
  logic                                              p_stale;
  dnb_tx_pkg::conv_w_t                               p_wdesc;
  dnb_tx_pkg::conv_rd_t                              p_rd_conv;

  // W path
  logic                                              wiq_ready;
  logic                 [                 TAG_W-1:0] tag_q;
  logic                                              w_valid;
  logic                                              w_ready;
  logic                 [                    DW-1:0] w_data;
  logic                 [                    SW-1:0] w_strb;
  logic                                              w_last;
  logic                 [        CFG.axi_user_w-1:0] w_user;
  logic                                              done_valid;
  logic                 [                 TAG_W-1:0] done_tag;
  logic                                              fifo_ready;
  logic                                              fifo_valid;
  logic                 [                 W_E_W-1:0] fifo_data;
  logic                                              rule_valid;
  logic                 [dnb_tx_pkg::RULE_CTX_W-1:0] rule_context;

  int unsigned                                       aw_pct = 100;
  int unsigned                                       w_pct = 100;
  int unsigned                                       p_pct = 100;
  int unsigned                                       fifo_pct = 100;
  longint unsigned                                   cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  dnb_tx_wconv_ax #(
      .CFG(CFG)
  ) u_conv (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (1'b1),
      .narrow_log2   (narrow_log2),
      .epoch         (4'd0),
      .in_valid      (aw_valid),
      .in_ready      (aw_ready),
      .in_id         (aw_id),
      .in_addr       (aw_addr),
      .in_len        (aw_len),
      .in_size       (aw_size),
      .in_burst      (aw_burst),
      .in_lock       (aw_lock),
      .in_cache      (4'h3),
      .in_prot       (3'h2),
      .in_qos        (4'h5),
      .in_region     (4'h1),
      .in_user       (aw_user),
      .out_valid     (p_valid),
      .out_ready     (p_take),
      .out_id        (p_id),
      .out_addr      (p_addr),
      .out_len       (p_len),
      .out_size      (p_size),
      .out_burst     (p_burst),
      .out_lock      (p_lock),
      .out_cache     (p_cache),
      .out_prot      (p_prot),
      .out_qos       (p_qos),
      .out_region    (p_region),
      .out_user      (p_user),
      .out_piece_last(p_last),
      .out_stale     (p_stale),
      .out_wdesc     (p_wdesc),
      .out_rd_conv   (p_rd_conv)
  );

  dnb_tx_w_path #(
      .CFG(CFG)
  ) u_w (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (1'b1),
      .send_ok        (1'b1),
      .epoch          (4'd0),
      .wiq_ready      (wiq_ready),
      .wiq_valid      (p_valid && p_take),
      .wiq_tag        (tag_q),
      .wiq_desc       (p_wdesc),
      .s_axi_wvalid   (w_valid),
      .s_axi_wready   (w_ready),
      .s_axi_wdata    (w_data),
      .s_axi_wstrb    (w_strb),
      .s_axi_wlast    (w_last),
      .s_axi_wuser    (w_user),
      .tag_local      ('0),
      .tag_failed     ('0),
      .tag_id         ('0),
      .data_done_valid(done_valid),
      .data_done_tag  (done_tag),
      .fifo_ready     (fifo_ready),
      .fifo_valid     (fifo_valid),
      .fifo_data      (fifo_data),
      .rule_valid     (rule_valid),
      .rule_context   (rule_context)
  );

  // ---------------------------------------------------------------------------------------------
  // Model records
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [CFG.axi_addr_w-1:0] addr;
    u32                        len;
    u32                        size;
    logic [1:0]                burst;
    logic                      lock;
    logic [CFG.axi_id_w-1:0]   id;
    logic [CFG.axi_user_w-1:0] user;
  } req_t;

  typedef struct {
    u32         page_off;  // address within the 4 KB page
    logic [7:0] data;
    logic       strb;
  } byte_t;

  typedef struct {
    req_t             req;
    logic [TAG_W-1:0] tag;
    logic             last;
    logic             lock;
  } piece_rec_t;

  req_t       orig_q           [$];  // originals sent, for the W driver
  req_t       check_q          [$];  // originals in order, for the piece check
  byte_t      exp_bytes        [$];  // expected bytes of the originals, in order
  piece_rec_t piece_q          [$];  // pieces taken by the intake stub
  u32         errors = 0;
  u32         pieces_seen = 0;
  u32         narrow_beats = 0;
  piece_rec_t cur_pieces       [$];  // pieces of the original being split

  task automatic fail(input string msg);
    $display("TEST FAILED: tx_wconv_w: %s", msg);
    errors++;
    $fatal(1, "tx_wconv_w check failed");
  endtask

  // AXI4 beat address i of a burst (full address arithmetic)
  function automatic u64 beat_address(u64 addr, u32 len, u32 size, logic [1:0] burst, u32 i);
    u64 aligned;
    u64 bytes;
    u64 wrap_bytes;
    u64 base;
    bytes   = u64'(1) << size;
    aligned = addr & ~(bytes - 1);
    if (i == 0) return addr;
    if (burst == AXI_BURST_FIXED) return addr;
    if (burst == AXI_BURST_WRAP) begin
      wrap_bytes = bytes * u64'(len + 1);
      base = addr & ~(wrap_bytes - 1);
      return base + ((aligned - base + u64'(i) * bytes) % wrap_bytes);
    end
    return aligned + u64'(i) * bytes;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Random legal originals
  // ---------------------------------------------------------------------------------------------
  function automatic req_t random_req(bit force_full, u32 full_size);
    req_t r;
    u32   bytes;
    u32   max_len;
    u32   page_off;
    r.id    = CFG.axi_id_w'($urandom);
    r.user  = CFG.axi_user_w'($urandom);
    r.lock  = ($urandom_range(9, 0) == 0);
    r.size  = force_full ? full_size : $urandom_range(LOG2W, 0);
    bytes   = 1 << r.size;
    r.burst = AXI_BURST_INCR;
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2: r.burst = AXI_BURST_WRAP;
      3, 4: r.burst = AXI_BURST_FIXED;
      default: r.burst = AXI_BURST_INCR;
    endcase
    if (force_full) r.burst = AXI_BURST_INCR;
    page_off = $urandom_range(4095, 0);
    case (r.burst)
      AXI_BURST_WRAP: begin
        r.len = (1 << $urandom_range(4, 1)) - 1;
        page_off = page_off & ~(bytes - 1);
      end
      AXI_BURST_FIXED: begin
        r.len = $urandom_range(15, 0);
      end
      default: begin
        if (force_full) begin
          page_off = 0;
          r.len    = 4096 / bytes - 1;
        end else begin
          // Bytes from the aligned start up to the page end bound the length.
          max_len = (4096 - (page_off & ~(bytes - 1))) / bytes - 1;
          if (max_len > 255) max_len = 255;
          r.len = ($urandom_range(3, 0) == 0) ? max_len : $urandom_range(max_len, 0);
        end
      end
    endcase
    r.addr = (CFG.axi_addr_w'($urandom) << 12) | CFG.axi_addr_w'(page_off);
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AW driver
  // ---------------------------------------------------------------------------------------------
  // Inputs change at the falling edge; a handshake is taken at the rising edge after a falling
  // edge that shows ready, and valid is dropped with that edge's nonblocking updates.
  task automatic send_aw(input req_t r);
    @(negedge clk);
    aw_valid = 1'b1;
    aw_id    = r.id;
    aw_addr  = r.addr;
    aw_len   = 8'(r.len);
    aw_size  = 3'(r.size);
    aw_burst = r.burst;
    aw_lock  = r.lock;
    aw_user  = r.user;
    orig_q.push_back(r);
    check_q.push_back(r);
    while (!aw_ready) @(negedge clk);
    @(posedge clk);
    aw_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // W driver: the beats of each original in AW order, random data and strobes; the expected
  // bytes (AXI4: the beat's bytes from its address up to the end of its size-aligned window)
  // ---------------------------------------------------------------------------------------------
  task automatic w_driver();
    forever begin
      req_t r;
      while (orig_q.size() == 0) @(posedge clk);
      r = orig_q.pop_front();
      for (u32 i = 0; i <= r.len; i++) begin
        u64 a;
        u64 aligned;
        logic [DW-1:0] d;
        logic [SW-1:0] s;
        a = beat_address(r.addr, r.len, r.size, r.burst, i);
        aligned = a & ~((u64'(1) << r.size) - 1);
        for (int k = 0; k < DW; k += 32) d[k+:32] = $urandom;
        case ($urandom_range(
            3, 0
        ))
          0: begin
            for (u32 k = 0; k < SW; k += 32) s[k+:32] = $urandom;
          end
          default: s = '1;
        endcase
        // AXI4: strobes only on the byte lanes of the beat
        for (u64 b = 0; b < SW; b++) begin
          u64 lane_addr;
          lane_addr = (a & ~u64'(SW - 1)) + b;
          if (lane_addr < a || lane_addr >= aligned + (u64'(1) << r.size)) s[b] = 1'b0;
        end
        for (u64 b = a; b < aligned + (u64'(1) << r.size); b++) begin
          byte_t e;
          e.page_off = u32'(b % 4096);
          e.data = d[8*(b%SW)+:8];
          e.strb = s[b%SW];
          exp_bytes.push_back(e);
        end
        while ($urandom_range(99, 0) >= w_pct) @(posedge clk);
        @(negedge clk);
        w_valid = 1'b1;
        w_data  = d;
        w_strb  = s;
        w_last  = (i == r.len);
        w_user  = CFG.axi_user_w'(u32'(i));
        while (!w_ready) @(negedge clk);
        @(posedge clk);
        w_valid <= 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Intake stub and piece check
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    p_ready    <= ($urandom_range(99, 0) < p_pct);
    fifo_ready <= ($urandom_range(99, 0) < fifo_pct);
  end

  // The stub takes a piece only while the W intake queue has space (the AW intake's side_ready).
  assign p_take = p_ready && wiq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (p_valid && p_take) begin
      piece_rec_t pr;
      pr.req.addr  = p_addr;
      pr.req.len   = u32'(p_len);
      pr.req.size  = u32'(p_size);
      pr.req.burst = p_burst;
      pr.req.lock  = p_lock;
      pr.req.id    = p_id;
      pr.req.user  = p_user;
      pr.tag       = tag_q;
      pr.last      = p_last;
      pr.lock      = p_lock;
      if (p_stale) fail("a piece is stale within one epoch and ratio");
      if (p_cache != 4'h3 || p_prot != 3'h2 || p_qos != 4'h5 || p_region != 4'h1) begin
        fail("AWCACHE, AWPROT, AWQOS or AWREGION not copied to the piece");
      end
      piece_q.push_back(pr);
      tag_q <= tag_q + 1'b1;
      // Pieces of each original against the rules of the specification
      cur_pieces.push_back(pr);
      if (pr.last) begin
        if (check_q.size() == 0) fail("a piece without an original");
        check_pieces(check_q.pop_front(), cur_pieces);
        cur_pieces.delete();
      end
    end
  end

  task automatic check_pieces(input req_t o, input piece_rec_t ps[$]);
    u32 p_log2;
    u32 k;
    bit split;
    p_log2 = u32'(LOG2W) - u32'(narrow_log2);
    split  = (o.size > p_log2);
    pieces_seen += u32'(ps.size());
    foreach (ps[i]) begin
      req_t q;
      u64   first_aligned;
      u64   last_byte;
      q = ps[i].req;
      if (ps[i].last != (i == ps.size() - 1)) fail("piece_last not on the last piece only");
      if (q.id != o.id || q.user != o.user) begin
        fail($sformatf(
             "AWID or AWUSER not copied to the piece: %0h %0h, %0h %0h", q.id, o.id, q.user, o.user
             ));
      end
      if (q.addr[CFG.axi_addr_w-1:12] != o.addr[CFG.axi_addr_w-1:12]) begin
        fail("piece outside the original's 4 KB page");
      end
      if (split) begin
        if (q.size != p_log2) fail($sformatf("piece AWSIZE %0d, partner %0d", q.size, p_log2));
        if (q.lock) fail("AWLOCK kept on a split piece");
        if (q.burst == AXI_BURST_FIXED) fail("FIXED piece");
        if (q.burst == AXI_BURST_WRAP && !(q.len inside {1, 3, 7, 15})) fail("WRAP piece length");
        first_aligned = q.addr & ~((u64'(1) << q.size) - 1);
        last_byte = first_aligned + (u64'(q.len) + 1) * (u64'(1) << q.size) - 1;
        if (q.burst == AXI_BURST_INCR && (first_aligned >> 12) != (last_byte >> 12)) begin
          fail("INCR piece crosses 4 KB");
        end
      end else if (q.addr != o.addr || q.len != o.len || q.size != o.size || q.burst != o.burst ||
                   q.lock != o.lock) begin
        fail("an unsplit request changed");
      end
    end
    if (!split && ps.size() != 1) fail("an unsplit request gave several pieces");
    if (split) begin
      case (o.burst)
        AXI_BURST_INCR: if (ps.size() != 1) fail("INCR split into several pieces");
        AXI_BURST_WRAP: begin
          k = (o.len + 1) << (o.size - p_log2);
          if (k <= 16 && (ps.size() != 1 || ps[0].req.burst != AXI_BURST_WRAP)) begin
            fail("WRAP of at most 16 narrow beats not kept as one WRAP");
          end
          if (k > 16 && (ps.size() > 2 || ps[0].req.burst != AXI_BURST_INCR)) begin
            fail("WRAP of more than 16 narrow beats not split into INCR");
          end
        end
        default: if (u32'(ps.size()) != o.len + 1) fail("FIXED not one piece per beat");
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // W messages against the expected bytes: each narrow beat of a piece writes the bytes of its
  // AXI4 window at the narrow width, in compact lanes (address mod the partner's beat bytes)
  // ---------------------------------------------------------------------------------------------
  piece_rec_t out_piece;
  bit         out_active = 1'b0;
  u32         out_beat = 0;

  always @(posedge clk) begin
    if (rst_n && fifo_valid && fifo_ready) begin
      w_hdr_t          hdr;
      u32              n;
      u32              pb;
      logic   [DW-1:0] data;
      logic   [SW-1:0] strb;
      u64              a;
      u64              aligned;
      n = u32'(narrow_log2);
      pb = SW >> n;
      hdr = w_hdr_t'(fifo_data[63:0]);
      data = fifo_data[64+:DW];
      strb = '1;
      if (hdr.strb_present) strb = fifo_data[64+8*pb+:SW];
      if (pb < SW) strb = strb & ((SW'(1'b1) << pb) - SW'(1'b1));
      narrow_beats++;
      if (!out_active) begin
        if (piece_q.size() == 0) fail("W message before its piece");
        out_piece  = piece_q.pop_front();
        out_active = 1'b1;
        out_beat   = 0;
      end
      if (hdr.msg_type != MSG_W) fail("not a W message");
      if (hdr.tag != TAG_FIELD_W'(out_piece.tag)) begin
        fail($sformatf("W tag %0d, piece tag %0d", hdr.tag, out_piece.tag));
      end
      if (hdr.last != (out_beat == out_piece.req.len)) fail("W last flag");
      // Nothing in the entry beyond the message's narrow length (data, then strobe units)
      if ((fifo_data[W_E_W-5:0] >> (64 * u32'(msg_units_narrow(
              CFG, fifo_data[63:0], int'(n)
          )))) != '0) begin
        fail("bits beyond the message's narrow length");
      end
      if (pb < SW) data = data & ((DW'(1'b1) << (8 * pb)) - DW'(1'b1));
      if (hdr.strb_present && (fifo_data[64+8*pb+:SW] >> pb) != '0) begin
        fail("strobes above the partner's width");
      end
      // Strobe units only when a partner-width strobe is clear
      if (hdr.strb_present &&
          ((strb | ~((SW'(1'b1) << pb) - SW'(1'b1))) == '1 || (pb == SW && &strb))) begin
        fail("strobe units with every strobe set");
      end
      a = beat_address(out_piece.req.addr, out_piece.req.len, out_piece.req.size,
                       out_piece.req.burst, out_beat);
      aligned = a & ~((u64'(1) << out_piece.req.size) - 1);
      for (u32 l = 0; l < pb; l++) begin
        u64 b;
        b = (a & ~u64'(pb - 1)) + u64'(l);
        if (b >= a && b < aligned + (u64'(1) << out_piece.req.size)) begin
          byte_t e;
          if (exp_bytes.size() == 0) fail("more bytes written than the originals hold");
          e = exp_bytes.pop_front();
          if (e.page_off != u32'(b % 4096)) begin
            fail($sformatf("byte at 0x%03h, expected 0x%03h next", b % 4096, e.page_off));
          end
          if (e.strb != strb[l]) fail($sformatf("strobe of byte 0x%03h", e.page_off));
          if (e.strb && e.data != data[8*l+:8]) fail($sformatf("data of byte 0x%03h", e.page_off));
        end else if (strb[l]) begin
          fail($sformatf("strobe set outside the beat at 0x%03h", b % 4096));
        end
      end
      if (hdr.last) out_active = 1'b0;
      out_beat++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  task automatic drain();
    u32 idle;
    idle = 0;
    while (idle < 200) begin
      @(posedge clk);
      idle = (orig_q.size() == 0 && !w_valid && !fifo_valid && exp_bytes.size() == 0) ? idle + 1 :
          0;
      if (cycle > 64'd20_000_000) fail("no progress");
    end
    if (piece_q.size() != 0 || out_active) fail("pieces left without W messages");
  endtask

  initial begin
    u64 t0;
    u64 t1;
    u32 beats0;
    rst_n       = 1'b0;
    narrow_log2 = '0;
    aw_valid    = 1'b0;
    w_valid     = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      w_driver();
    join_none
    for (u32 n = 0; n <= 2; n++) begin
      narrow_log2 <= dnb_pkg::NARROW_LOG2_W'(n);
      @(posedge clk);
      aw_pct   = 60;
      w_pct    = 70;
      p_pct    = 60;
      fifo_pct = 70;
      for (u32 i = 0; i < NUM_RANDOM; i++) begin
        while ($urandom_range(99, 0) >= aw_pct) @(posedge clk);
        send_aw(random_req(1'b0, 0));
      end
      drain();
      $display("tx_wconv_w: ratio code %0d: %0d random writes, %0d pieces, %0d narrow beats", n,
               NUM_RANDOM, pieces_seen, narrow_beats);
    end
    // Throughput: 4 KB writes of full beats at ratio 4, no backpressure
    aw_pct   = 100;
    w_pct    = 100;
    p_pct    = 100;
    fifo_pct = 100;
    repeat (10) @(posedge clk);
    beats0 = narrow_beats;
    fork
      for (u32 i = 0; i < NUM_PERF; i++) send_aw(random_req(1'b1, LOG2W));
    join_none
    while (narrow_beats == beats0) @(posedge clk);
    t0 = u64'(cycle);
    while (narrow_beats - beats0 < NUM_PERF * 4096 / (SW >> 2)) @(posedge clk);
    t1 = u64'(cycle);
    $display("PERF tx_wconv_w: %0d narrow beats in %0d cycles (%0.3f per cycle) at ratio 4",
             narrow_beats - beats0, t1 - t0 + 1, real'(narrow_beats - beats0) / real'(t1 - t0 + 1));
    if (real'(narrow_beats - beats0) < 0.95 * real'(t1 - t0 + 1)) begin
      fail("W conversion below 0.95 narrow beats per cycle");
    end
    drain();
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
