// dnb_tb_rx_conv: unit test of the RX bridge's data-width conversion datapath (Baseband-DFE
// widths, ratios 2 and 4), against a byte-level model written from the chapter "Protocol layer",
// section "Data-width conversion".
//
// R packing (dnb_rx_r_pack): random original reads (INCR, WRAP, FIXED; split and narrow sizes;
// unaligned INCR and FIXED starts) are cut into pieces by the model's own reading of DW10, their
// narrow beats built in compact form from a byte memory with random RRESP and RUSER, and fed in
// with random gaps, mixed with bursts without conversion; s_axi R has random backpressure. Every
// returned beat is compared with the model's original beat: bytes of the beat's address range
// from memory, every other lane 0, RRESP the worst of its narrow beats, RUSER the first one's,
// RID, RLAST only on the original's last beat; beats without conversion pass unchanged; each tag
// is released once, in order; R payload holds while RVALID waits. Beat addresses: every narrow
// beat's address from dnb_rx_pkg::conv_next_addr equals the model's. W placement
// (dnb_rx_conv_place): random compact beats and addresses at every ratio against the model's
// chunk placement. Response merge: dnb_rx_pkg::resp_merge over all pairs against a rank model.
module dnb_tb_rx_conv;

  import dnb_pkg::*;

  localparam cfg_t CFG = CFG_BASEBAND_DFE;
  localparam int DW = CFG.axi_data_w;
  localparam int unsigned W = DW / 8;  // wide beat, bytes
  localparam int unsigned DWORDS = DW / 32;
  localparam int unsigned TAGS = CFG.rd_tags;
  localparam int UW = CFG.axi_user_w;
  localparam int IDW = CFG.axi_id_w;
  localparam int TW = clog2_min1(CFG.rd_tags);
  localparam int SLOT_DW = DW + 2 + UW;
  localparam int RATIOS = dnb_rx_pkg::conv_ratios(DW);
  localparam int unsigned ORIGINALS = 1500;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  typedef struct {
    logic [DW-1:0]       data;
    logic [1:0]          resp;
    logic [UW-1:0]       user;
    logic [IDW-1:0]      id;
    logic                last;
    logic [TW-1:0]       tag;
    dnb_rx_pkg::r_conv_t conv;
  } nbeat_t;

  typedef struct {
    logic [DW-1:0]  data;
    logic [1:0]     resp;
    logic [UW-1:0]  user;
    logic [IDW-1:0] id;
    logic           last;
  } obeat_t;

  logic                                              clk;
  logic                                              rst_n;

  // DUT: R packing
  logic                                              in_valid;
  logic                                              in_ready;
  logic                [                SLOT_DW-1:0] in_beat;
  logic                [                    IDW-1:0] in_id;
  logic                                              in_last;
  logic                [                     TW-1:0] in_tag;
  dnb_rx_pkg::r_conv_t                               in_conv;
  logic                                              release_valid;
  logic                [                     TW-1:0] release_tag;
  logic                                              r_valid;
  logic                                              r_ready;
  logic                [                    IDW-1:0] r_id;
  logic                [                     DW-1:0] r_data;
  logic                [                        1:0] r_resp;
  logic                                              r_last;
  logic                [                     UW-1:0] r_user;

  // DUT: W placement
  logic                [                     DW-1:0] pl_in_data;
  logic                [                      W-1:0] pl_in_strb;
  logic                [dnb_rx_pkg::CONV_ADDR_W-1:0] pl_addr;
  logic                [                 RATIOS-1:0] pl_sel;
  logic                [                     DW-1:0] pl_out_data;
  logic                [                      W-1:0] pl_out_strb;

  dnb_rx_r_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_beat      (in_beat),
      .in_id        (in_id),
      .in_last      (in_last),
      .in_tag       (in_tag),
      .in_conv      (in_conv),
      .release_valid(release_valid),
      .release_tag  (release_tag),
      .r_valid      (r_valid),
      .r_ready      (r_ready),
      .r_id         (r_id),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .r_last       (r_last),
      .r_user       (r_user)
  );

  dnb_rx_conv_place #(
      .DW    (DW),
      .RATIOS(RATIOS)
  ) u_place (
      .in_data  (pl_in_data),
      .in_strb  (pl_in_strb),
      .addr     (pl_addr),
      .ratio_sel(pl_sel),
      .out_data (pl_out_data),
      .out_strb (pl_out_strb)
  );

  nbeat_t      in_q        [$];
  obeat_t      exp_q       [$];
  int unsigned rel_q       [$];
  int unsigned errors;
  int unsigned salt;
  int unsigned next_tag;
  int unsigned beats_out;
  int unsigned packed_out;
  int unsigned addr_checks;

  // ---------------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------------
  function automatic logic [7:0] mem(int unsigned x);
    int unsigned h;
    h = (x * 32'd2654435761) ^ (salt * 32'd40503) ^ (x >> 5);
    return h[15:8];
  endfunction

  function automatic int unsigned align(int unsigned a, int unsigned size);
    return a & ~((32'd1 << size) - 1);
  endfunction

  // AXI4 address of beat i of a burst.
  function automatic int unsigned beat_addr(int unsigned a0, int unsigned size, logic [1:0] burst,
                                            int unsigned beats, int unsigned i);
    int unsigned base;
    int unsigned region;
    if (burst == AXI_BURST_FIXED) return a0;
    if (i == 0) return a0;
    if (burst == AXI_BURST_INCR) return align(a0, size) + i * (32'd1 << size);
    region = beats * (32'd1 << size);
    base   = a0 & ~(region - 1);
    return base + ((a0 - base + i * (32'd1 << size)) % region);
  endfunction

  function automatic int unsigned rank(logic [1:0] r);
    case (r)
      AXI_RESP_EXOKAY: return 0;
      AXI_RESP_OKAY:   return 1;
      AXI_RESP_SLVERR: return 2;
      default:         return 3;
    endcase
  endfunction

  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    return (rank(a) >= rank(b)) ? a : b;
  endfunction

  function automatic logic [1:0] random_resp();
    int unsigned v;
    v = $urandom_range(99);
    if (v < 70) return AXI_RESP_OKAY;
    if (v < 85) return AXI_RESP_EXOKAY;
    if (v < 95) return AXI_RESP_SLVERR;
    return AXI_RESP_DECERR;
  endfunction

  // One piece: narrow beats at the partner's size, pushed to the input queue. orig_of gives the
  // original beat each narrow beat belongs to.
  task automatic add_piece(int unsigned n, int unsigned a0, int unsigned ps, logic [1:0] pb,
                           int unsigned beats, int unsigned orig_size, logic piece_last,
                           logic [IDW-1:0] id, int unsigned fixed_index, logic [1:0] obur,
                           int unsigned oa0, int unsigned obeats, ref logic [1:0] oresp[],
                           ref logic [UW-1:0] ouser[], ref bit oseen[]);
    int unsigned p_bytes;
    int unsigned tag;
    int unsigned a;
    p_bytes = W >> n;
    tag = next_tag;
    next_tag = (next_tag + 1) % TAGS;
    rel_q.push_back(tag);
    for (int unsigned i = 0; i < beats; i++) begin
      nbeat_t b;
      int unsigned chunk;
      int unsigned hi;
      int unsigned oi;
      a = beat_addr(a0, ps, pb, beats, i);
      if (i + 1 < beats) begin
        logic [dnb_rx_pkg::CONV_ADDR_W-1:0] nxt;
        nxt = dnb_rx_pkg::conv_next_addr(7'(a), 3'(ps), pb, 4'(beats - 1));
        addr_checks++;
        if (nxt != 7'(beat_addr(a0, ps, pb, beats, i + 1))) begin
          errors++;
          $error(
              "conv_next_addr: beat %0d of a piece at 0x%0h size %0d burst %0d: 0x%0h, model 0x%0h",
              i, a0, ps, pb, nxt, 7'(beat_addr(a0, ps, pb, beats, i + 1)));
        end
      end
      chunk = a & ~(p_bytes - 1);
      hi = align(a, ps) + (32'd1 << ps);
      b.data = '0;
      for (int unsigned j = 0; j < p_bytes; j++) begin
        if ((chunk + j >= a) && (chunk + j < hi)) b.data[8*j+:8] = mem(chunk + j);
      end
      b.resp = random_resp();
      b.user = UW'($urandom);
      b.id = id;
      b.last = (i + 1 == beats);
      b.tag = TW'(tag);
      b.conv.ratio = 2'(n);
      b.conv.piece_last = piece_last;
      b.conv.size = 3'(ps);
      b.conv.orig_size = 3'(orig_size);
      b.conv.addr = 7'(a);
      in_q.push_back(b);
      // The original beat of this narrow beat: by address (INCR, WRAP), by piece (FIXED), by
      // order (narrow transfer).
      if (obur == AXI_BURST_FIXED) begin
        oi = fixed_index + ((ps == orig_size) ? i : 0);
      end else begin
        oi = obeats;
        for (int unsigned k = 0; k < obeats; k++) begin
          if (align(beat_addr(oa0, orig_size, obur, obeats, k), orig_size) == align(a, orig_size))
            oi = k;
        end
      end
      if (oi >= obeats) begin
        errors++;
        $error("model: narrow beat at 0x%0h of no original beat", a);
      end else if (!oseen[oi]) begin
        oseen[oi] = 1'b1;
        oresp[oi] = b.resp;
        ouser[oi] = b.user;
      end else begin
        oresp[oi] = worst(oresp[oi], b.resp);
      end
    end
  endtask

  // One original read, converted at ratio 2**n: pieces (DW10) and the expected original beats.
  task automatic add_original(int unsigned n);
    int unsigned p_bytes;
    int unsigned p;
    int unsigned s_size;
    int unsigned beats;
    int unsigned a0;
    int unsigned k;
    int unsigned sk;
    logic [1:0] burst;
    logic [IDW-1:0] id;
    logic [1:0] oresp[];
    logic [UW-1:0] ouser[];
    bit oseen[];
    p_bytes = W >> n;
    p = unsigned'($clog2(p_bytes));
    salt++;
    id = IDW'($urandom);
    case ($urandom_range(
        2
    ))
      0: burst = AXI_BURST_INCR;
      1: burst = AXI_BURST_WRAP;
      default: burst = AXI_BURST_FIXED;
    endcase
    // Split (wider than the partner's beat) or narrow transfer.
    if ($urandom_range(9) < 7) s_size = $urandom_range(7, p + 1);
    else s_size = $urandom_range(p, 0);
    if (burst == AXI_BURST_WRAP) begin
      beats = 2 << $urandom_range(3);
      a0 = align($urandom_range(4095), s_size);
    end else if (burst == AXI_BURST_FIXED) begin
      beats = $urandom_range(16, 1);
      a0 = $urandom_range(4095 - (32'd1 << s_size));
    end else begin
      beats = ($urandom_range(9) == 0) ? $urandom_range(32, 1) : $urandom_range(8, 1);
      while (beats * (32'd1 << s_size) > 4096) beats = beats / 2;
      a0 = $urandom_range(4096 - beats * (32'd1 << s_size));
    end
    oresp = new[beats];
    ouser = new[beats];
    oseen = new[beats];
    if (s_size <= p) begin
      // Narrow transfer: one piece, the original itself.
      add_piece(n, a0, s_size, burst, beats, s_size, 1'b1, id, 0, burst, a0, beats, oresp, ouser,
                oseen);
    end else begin
      k  = (32'd1 << s_size) / p_bytes;
      sk = (a0 % (32'd1 << s_size)) >> p;
      if (burst == AXI_BURST_INCR) begin
        add_piece(n, a0, p, AXI_BURST_INCR, beats * k - sk, s_size, 1'b1, id, 0, burst, a0, beats,
                  oresp, ouser, oseen);
      end else if (burst == AXI_BURST_WRAP) begin
        if (beats * k <= 16) begin
          add_piece(n, a0, p, AXI_BURST_WRAP, beats * k, s_size, 1'b1, id, 0, burst, a0, beats,
                    oresp, ouser, oseen);
        end else begin
          int unsigned region;
          int unsigned base;
          region = beats * (32'd1 << s_size);
          base   = a0 & ~(region - 1);
          add_piece(n, a0, p, AXI_BURST_INCR, (base + region - a0) / p_bytes, s_size, a0 == base,
                    id, 0, burst, a0, beats, oresp, ouser, oseen);
          if (a0 != base) begin
            add_piece(n, base, p, AXI_BURST_INCR, (a0 - base) / p_bytes, s_size, 1'b1, id, 0, burst,
                      a0, beats, oresp, ouser, oseen);
          end
        end
      end else begin
        for (int unsigned i = 0; i < beats; i++) begin
          add_piece(n, a0, p, AXI_BURST_INCR, k - sk, s_size, i + 1 == beats, id, i, burst, a0,
                    beats, oresp, ouser, oseen);
        end
      end
    end
    // Expected original beats: the bytes of each beat's address range, every other lane 0.
    for (int unsigned i = 0; i < beats; i++) begin
      obeat_t e;
      int unsigned a;
      int unsigned hi;
      int unsigned wbase;
      a = beat_addr(a0, s_size, burst, beats, i);
      hi = align(a, s_size) + (32'd1 << s_size);
      wbase = a & ~(W - 1);
      e.data = '0;
      for (int unsigned l = 0; l < W; l++) begin
        if ((wbase + l >= a) && (wbase + l < hi)) e.data[8*l+:8] = mem(wbase + l);
      end
      if (!oseen[i]) begin
        errors++;
        $error("model: original beat %0d covered by no narrow beat", i);
      end
      e.resp = oresp[i];
      e.user = ouser[i];
      e.id   = id;
      e.last = (i + 1 == beats);
      exp_q.push_back(e);
    end
  endtask

  // A read without conversion: its beats pass unchanged.
  task automatic add_plain();
    int unsigned beats;
    int unsigned tag;
    logic [IDW-1:0] id;
    beats = $urandom_range(8, 1);
    id = IDW'($urandom);
    tag = next_tag;
    next_tag = (next_tag + 1) % TAGS;
    rel_q.push_back(tag);
    for (int unsigned i = 0; i < beats; i++) begin
      nbeat_t b;
      obeat_t e;
      for (int unsigned w = 0; w < DWORDS; w++) b.data[32*w+:32] = $urandom;
      b.resp = random_resp();
      b.user = UW'($urandom);
      b.id = id;
      b.last = (i + 1 == beats);
      b.tag = TW'(tag);
      b.conv = '0;
      b.conv.addr = 7'($urandom);
      b.conv.size = 3'($urandom);
      b.conv.orig_size = 3'($urandom);
      in_q.push_back(b);
      e.data = b.data;
      e.resp = b.resp;
      e.user = b.user;
      e.id   = id;
      e.last = b.last;
      exp_q.push_back(e);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Static checks: W placement and the response merge
  // ---------------------------------------------------------------------------------------------
  task automatic check_place();
    for (int unsigned t = 0; t < 3000; t++) begin
      int unsigned n;
      int unsigned p_bytes;
      int unsigned slot;
      logic [DW-1:0] exp_data;
      logic [W-1:0] exp_strb;
      n = $urandom_range(RATIOS - 1);
      p_bytes = W >> n;
      for (int unsigned w = 0; w < DWORDS; w++) pl_in_data[32*w+:32] = $urandom;
      for (int unsigned w = 0; w < W / 32'd32; w++) pl_in_strb[32*w+:32] = $urandom;
      // Compact form: lanes above the partner's beat are 0.
      for (int unsigned l = p_bytes; l < W; l++) begin
        pl_in_data[8*l+:8] = '0;
        pl_in_strb[l] = 1'b0;
      end
      pl_addr = 7'($urandom);
      pl_sel = '0;
      pl_sel[n] = 1'b1;
      slot = (32'(pl_addr) % W) / p_bytes;
      exp_data = '0;
      exp_strb = '0;
      for (int unsigned l = 0; l < p_bytes; l++) begin
        exp_data[8*(slot*p_bytes+l)+:8] = pl_in_data[8*l+:8];
        exp_strb[slot*p_bytes+l] = pl_in_strb[l];
      end
      #1;
      if ((pl_out_data != exp_data) || (pl_out_strb != exp_strb)) begin
        errors++;
        $error("W placement: ratio %0d address 0x%0h: wrong lanes", 1 << n, pl_addr);
      end
    end
  endtask

  task automatic check_merge();
    for (int unsigned a = 0; a < 4; a++) begin
      for (int unsigned b = 0; b < 4; b++) begin
        if (dnb_rx_pkg::resp_merge(2'(a), 2'(b)) != worst(2'(a), 2'(b))) begin
          errors++;
          $error("resp_merge(%0d, %0d) = %0d, model %0d", a, b, dnb_rx_pkg::resp_merge(2'(a), 2'(b)
                 ), worst(2'(a), 2'(b)));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Driver, monitor
  // ---------------------------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic hold_q;
  logic [IDW+DW+2+1+UW-1:0] r_payload_q;

  always @(posedge clk) begin
    if (rst_n) begin
      // A source that has shown a beat keeps it until it is taken (a queue head).
      if (in_valid && in_ready) void'(in_q.pop_front());
      if (!(in_valid && !in_ready)) begin
        if ((in_q.size() != 0) && ($urandom_range(9) < 7)) begin
          in_valid <= 1'b1;
          in_beat  <= {in_q[0].data, in_q[0].resp, in_q[0].user};
          in_id    <= in_q[0].id;
          in_last  <= in_q[0].last;
          in_tag   <= in_q[0].tag;
          in_conv  <= in_q[0].conv;
        end else begin
          in_valid <= 1'b0;
        end
      end
      if (r_valid && r_ready) begin
        obeat_t e;
        beats_out++;
        if (exp_q.size() == 0) begin
          errors++;
          $error("R beat without an expected beat");
        end else begin
          e = exp_q.pop_front();
          if (u_pack.ob_valid_q) packed_out++;
          if ((r_data != e.data) || (r_resp != e.resp) || (r_user != e.user) || (r_id != e.id) ||
              (r_last != e.last)) begin
            errors++;
            $error("R beat %0d: resp %0d user %0h id %0d last %0d, expected %0d %0h %0d %0d%s",
                   beats_out, r_resp, r_user, r_id, r_last, e.resp, e.user, e.id, e.last,
                   (r_data != e.data) ? ", data differs" : "");
          end
        end
      end
      if (release_valid) begin
        if ((rel_q.size() == 0) || (32'(release_tag) != rel_q[0])) begin
          errors++;
          $error("release of tag %0d out of order", release_tag);
        end else begin
          void'(rel_q.pop_front());
        end
      end
      if (hold_q && (!r_valid || ({r_id, r_data, r_resp, r_last, r_user} != r_payload_q))) begin
        errors++;
        $error("R changed while waiting for RREADY");
      end
      hold_q <= r_valid && !r_ready;
      r_payload_q <= {r_id, r_data, r_resp, r_last, r_user};
      r_ready <= ($urandom_range(9) < 6);
    end
  end

  initial begin
    int unsigned cycles;
    errors = 0;
    salt = 0;
    next_tag = 0;
    beats_out = 0;
    packed_out = 0;
    addr_checks = 0;
    rst_n = 1'b0;
    r_ready = 1'b0;
    in_valid = 1'b0;
    hold_q = 1'b0;
    check_merge();
    check_place();
    for (int unsigned i = 0; i < ORIGINALS; i++) begin
      if ($urandom_range(9) == 0) add_plain();
      else add_original($urandom_range(RATIOS - 1, 1));
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    while (((exp_q.size() != 0) || (in_q.size() != 0) || (rel_q.size() != 0)) &&
           (cycles < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG_CYCLES) begin
      errors++;
      $error("watchdog: %0d beats still expected", exp_q.size());
    end
    $display("INFO %0d R beats returned (%0d packed), %0d beat addresses checked", beats_out,
             packed_out, addr_checks);
    if (errors == 0 && packed_out > 1000) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
