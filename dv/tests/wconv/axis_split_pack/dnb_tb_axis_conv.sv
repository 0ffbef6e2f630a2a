// dnb_tb_axis_conv: unit test of the stream width converters of the protocol bridges.
//
// DUTs: dnb_tx_strm_intake (s_axis split and stream message build, with dnb_tx_axis_split) and
// dnb_rx_strm_out (m_axis pack, with dnb_rx_axis_pack), each driven on its own: random s_axis
// transfers (TKEEP and TSTRB random, per 32-byte group or whole, TLAST, TID, TDEST, TUSER) into
// the intake, whose stream messages are decoded by the message format (chapter "Flit and message
// formats", section "Stream beat", with the narrow lengths of rule DW5) and compared with the
// split model; random narrow transfers of the partner (compact form, higher lanes filled with
// garbage as the restore of absent masks may leave them) into the output, whose m_axis transfers
// are compared with the pack model. Every ratio of the width (1, 2, 4 at 1024 bits), with queue
// and m_axis backpressure, link losses, epoch changes under a held transfer, stale queue entries,
// then a full-rate phase per ratio that must keep one piece per cycle (the throughput figures are
// printed and enforced). Per cycle the test also checks TREADY and the drop events of the intake
// against the rules of its unit chapter, and at ratio 1 that neither side adds a cycle.
// Parameter CFG_SEL: 0 Baseband-DFE, 1 RF-control (ratio 1 only).
module dnb_tb_axis_conv #(
    parameter int CFG_SEL = 0
);
  import dnb_axis_conv_tb_pkg::*;

  localparam
      dnb_pkg::cfg_t CFG = (CFG_SEL == 1) ? dnb_pkg::CFG_RF_CONTROL : dnb_pkg::CFG_BASEBAND_DFE;
  localparam int DW = CFG.axi_data_w;
  localparam int SB = DW / 8;
  localparam int UW = dnb_pkg::UNIT_W;
  localparam int MAX_LOG2 = $clog2(DW / 256);
  localparam int EW = dnb_tx_pkg::EPOCH_W;
  localparam int S_UNITS = dnb_tx_pkg::s_units(DW);
  localparam int E_W = dnb_tx_pkg::entry_w(S_UNITS);
  localparam int MW = dnb_rx_pkg::S_META_W;
  localparam int Q_W = EW + dnb_rx_pkg::s_entry_w(DW);
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam int TP_XFERS = 64;  // transfers of a full-rate phase

  typedef struct packed {
    xfer_t         x;
    logic [EW-1:0] epoch;
  } q_item_t;

  // ---------------------------------------------------------------------------------------------
  // Clock, reset, DUT signals
  // ---------------------------------------------------------------------------------------------
  logic                                clk;
  logic                                rst_n;
  longint                              cycle;

  logic                                run;
  logic                                send_ok;
  logic   [                    EW-1:0] s_epoch;
  logic   [dnb_pkg::NARROW_LOG2_W-1:0] s_log2;
  logic                                s_tvalid;
  logic                                s_tready;
  logic   [                    DW-1:0] s_tdata;
  logic   [                    SB-1:0] s_tstrb;
  logic   [                    SB-1:0] s_tkeep;
  logic                                s_tlast;
  logic   [         CFG.axis_id_w-1:0] s_tid;
  logic   [       CFG.axis_dest_w-1:0] s_tdest;
  logic   [       CFG.axis_user_w-1:0] s_tuser;
  logic                                fifo_ready;
  logic                                fifo_valid;
  logic   [                   E_W-1:0] fifo_data;
  logic                                drop;

  logic                                usable;
  logic                                link_lost;
  logic   [                    EW-1:0] r_epoch;
  logic   [dnb_pkg::NARROW_LOG2_W-1:0] r_log2;
  logic                                q_valid;
  logic                                q_ready;
  logic   [                   Q_W-1:0] q_data;
  logic                                t_valid;
  logic                                t_ready;
  logic   [                    DW-1:0] t_data;
  logic   [                    SB-1:0] t_strb;
  logic   [                    SB-1:0] t_keep;
  logic                                t_last;
  logic   [         CFG.axis_id_w-1:0] t_id;
  logic   [       CFG.axis_dest_w-1:0] t_dest;
  logic   [       CFG.axis_user_w-1:0] t_user;

  dnb_tx_strm_intake #(
      .CFG(CFG)
  ) u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .send_ok      (send_ok),
      .epoch        (s_epoch),
      .narrow_log2  (s_log2),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tdata (s_tdata),
      .s_axis_tstrb (s_tstrb),
      .s_axis_tkeep (s_tkeep),
      .s_axis_tlast (s_tlast),
      .s_axis_tid   (s_tid),
      .s_axis_tdest (s_tdest),
      .s_axis_tuser (s_tuser),
      .fifo_ready   (fifo_ready),
      .fifo_valid   (fifo_valid),
      .fifo_data    (fifo_data),
      .drop         (drop)
  );

  dnb_rx_strm_out #(
      .CFG(CFG)
  ) u_strm_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .usable     (usable),
      .epoch      (r_epoch),
      .link_lost  (link_lost),
      .narrow_log2(r_log2),
      .q_valid    (q_valid),
      .q_ready    (q_ready),
      .q_data     (q_data),
      .t_valid    (t_valid),
      .t_ready    (t_ready),
      .t_data     (t_data),
      .t_strb     (t_strb),
      .t_keep     (t_keep),
      .t_last     (t_last),
      .t_id       (t_id),
      .t_dest     (t_dest),
      .t_user     (t_user)
  );

  // ---------------------------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------------------------
  dnb_axis_split_model          split_m;
  dnb_axis_pack_model           pack_m;

  int                           s_valid_pct;
  int                           fifo_ready_pct;
  int                           q_valid_pct;
  int                           t_ready_pct;
  xfer_t                        s_src           [$];
  q_item_t                      q_src           [$];

  // Intake monitor
  xfer_t                        pend            [$];  // expected pieces, oldest first
  logic                [EW-1:0] pend_epoch;
  int                           s_accepted;
  int                           s_dropped;
  int                           discards;
  int                           msgs_checked;
  int                           msgs_ratio      [3];
  // Output monitor
  xfer_t                        exp_out         [$];
  int                           pieces_in;
  int                           stale_dropped;
  int                           outs_checked;
  int                           outs_ratio      [3];
  // Full-rate measurement
  bit                           tp_on;
  longint                       tp_s_first_fire;
  longint                       tp_s_last_fire;
  longint                       tp_s_last_write;
  int                           tp_s_fires;
  int                           tp_s_writes;
  longint                       tp_q_first;
  longint                       tp_q_last;
  longint                       tp_t_last;
  int                           tp_q_takes;
  int                           tp_t_outs;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "dnb_tb_axis_conv failed");
  endtask

  function automatic string xfer_str(input xfer_t x);
    return $sformatf(
        "{last %0b id %0h dest %0h user %0h keep %h strb %h}",
        x.last,
        x.id,
        x.dest,
        x.user,
        x.keep[SB-1:0],
        x.strb[SB-1:0]
    );
  endfunction

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
    end
  end

  always @(posedge clk) begin
    run <= rst_n;
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus generation
  // ---------------------------------------------------------------------------------------------
  // A random number in [0, max].
  function automatic int urand(input int max);
    return int'($urandom_range(unsigned'(max)));
  endfunction

  function automatic logic [7:0] pick_small(input int values);
    return 8'(unsigned'(urand(values - 1)));
  endfunction

  // Keep bits of one span: all, none, random, or a prefix.
  function automatic void fill_keep(ref xfer_t x, input int lo, input int len);
    int mode;
    int cut;
    mode = urand(99);
    cut  = urand(len);
    for (int b = 0; b < len; b++) begin
      if (mode < 45) x.keep[lo+b] = 1'b1;
      else if (mode < 65) x.keep[lo+b] = 1'b0;
      else if (mode < 85) x.keep[lo+b] = (urand(1) == 1);
      else x.keep[lo+b] = (b < cut);
    end
  endfunction

  function automatic void fill_strb(ref xfer_t x, input int len);
    bit all;
    all = (urand(99) < 65);
    for (int b = 0; b < len; b++) begin
      x.strb[b] = x.keep[b] && (all || (urand(1) == 1));
    end
  endfunction

  function automatic xfer_t gen_xfer();
    xfer_t x;
    x = '0;
    for (int w = 0; w < DW / 32; w++) begin
      x.data[32*w+:32] = $urandom();
    end
    if (urand(99) < 25) begin
      fill_keep(x, 0, SB);
    end else begin
      for (int g = 0; g < SB / 32; g++) begin
        fill_keep(x, 32 * g, 32);
      end
    end
    fill_strb(x, SB);
    x.last = (urand(99) < 30);
    x.id   = pick_small(4);
    x.dest = pick_small(4);
    x.user = $urandom();
    return x;
  endfunction

  // A transfer of the partner (P bytes) in compact form; the lanes above P hold garbage or zero.
  logic [7:0] cur_id;
  logic [7:0] cur_dest;
  function automatic xfer_t gen_piece(input int n);
    xfer_t x;
    int    p_bytes;
    p_bytes = SB >> n;
    x = '0;
    for (int w = 0; w < DW / 32; w++) begin
      x.data[32*w+:32] = $urandom();
    end
    fill_keep(x, 0, p_bytes);
    fill_strb(x, p_bytes);
    if (urand(99) < 15) begin
      cur_id   = pick_small(3);
      cur_dest = pick_small(2);
    end
    x.id   = cur_id;
    x.dest = cur_dest;
    x.user = $urandom();
    x.last = (urand(99) < 20);
    for (int b = p_bytes; b < SB; b++) begin
      if (urand(1) == 0) begin
        x.data[8*b+:8] = 8'h00;
      end else begin
        x.keep[b] = 1'b1;
        x.strb[b] = 1'b1;
      end
    end
    return x;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // s_axis driver and queue-ready source
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s_tvalid <= 1'b0;
    end else begin
      if (!s_tvalid || s_tready) begin
        if (s_src.size() > 0 && urand(99) < s_valid_pct) begin
          xfer_t x;
          x = s_src.pop_front();
          s_tvalid <= 1'b1;
          s_tdata  <= x.data[DW-1:0];
          s_tkeep  <= x.keep[SB-1:0];
          s_tstrb  <= x.strb[SB-1:0];
          s_tlast  <= x.last;
          s_tid    <= x.id[CFG.axis_id_w-1:0];
          s_tdest  <= x.dest[CFG.axis_dest_w-1:0];
          s_tuser  <= x.user[CFG.axis_user_w-1:0];
        end else begin
          s_tvalid <= 1'b0;
        end
      end
    end
    fifo_ready <= (urand(99) < fifo_ready_pct);
  end

  // Stream crossing queue head toward the output: held until read.
  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      if (!q_valid || q_ready) begin
        if (q_src.size() > 0 && urand(99) < q_valid_pct) begin
          q_item_t             it;
          dnb_rx_pkg::s_meta_t meta;
          it = q_src.pop_front();
          meta = '0;
          meta.last = it.x.last;
          meta.tid = it.x.id;
          meta.tdest = it.x.dest;
          meta.tuser = it.x.user;
          q_valid <= 1'b1;
          q_data  <= {it.epoch, it.x.strb[SB-1:0], it.x.keep[SB-1:0], it.x.data[DW-1:0], meta};
        end else begin
          q_valid <= 1'b0;
        end
      end
    end
    t_ready <= (urand(99) < t_ready_pct);
  end

  // ---------------------------------------------------------------------------------------------
  // Stream message decode (format chapter, rule DW5): returns "" or the first violation
  // ---------------------------------------------------------------------------------------------
  function automatic string decode_msg(input logic [E_W-1:0] e, input int n, output xfer_t pc);
    logic [UW-1:0] u        [S_UNITS];
    logic [UW-1:0] hdr;
    int            d;
    int            m;
    int            p_bytes;
    int            pos;
    bit            all_ones;
    d       = (DW >> n) / UW;
    m       = ((DW >> n) / 8 + UW - 1) / UW;
    p_bytes = SB >> n;
    for (int i = 0; i < S_UNITS; i++) begin
      u[i] = e[i*UW+:UW];
    end
    hdr = u[0];
    pc  = '0;
    if (hdr[3:0] != 4'(dnb_pkg::MSG_STREAM)) return "message type is not stream";
    if (hdr[7] || hdr[63:56] != '0) return "reserved header bits set";
    pc.last = hdr[4];
    pc.id   = hdr[15:8];
    pc.dest = hdr[23:16];
    pc.user = hdr[55:24];
    for (int b = 0; b < p_bytes; b++) begin
      pc.data[8*b+:8] = u[1+b/8][8*(b%8)+:8];
    end
    pos = 1 + d;
    if (hdr[5]) begin
      all_ones = 1'b1;
      for (int b = 0; b < m * UW; b++) begin
        if (b < p_bytes) begin
          pc.keep[b] = u[pos+b/UW][b%UW];
          all_ones   = all_ones && pc.keep[b];
        end else if (u[pos+b/UW][b%UW]) begin
          return "keep unit bits above the partner's width";
        end
      end
      if (all_ones) return "keep units present with TKEEP all ones";
      pos += m;
    end else begin
      for (int b = 0; b < p_bytes; b++) pc.keep[b] = 1'b1;
    end
    if (hdr[6]) begin
      all_ones = 1'b1;
      for (int b = 0; b < m * UW; b++) begin
        if (b < p_bytes) begin
          pc.strb[b] = u[pos+b/UW][b%UW];
          all_ones   = all_ones && pc.strb[b];
        end else if (u[pos+b/UW][b%UW]) begin
          return "strobe unit bits above the partner's width";
        end
      end
      if (all_ones) return "strobe units present with TSTRB all ones";
      pos += m;
    end else begin
      for (int b = 0; b < p_bytes; b++) pc.strb[b] = 1'b1;
    end
    for (int i = pos; i < S_UNITS; i++) begin
      if (u[i] != '0) return $sformatf("unit %0d beyond the message is not zero", i);
    end
    if (e[E_W-1-:EW] != s_epoch) return "entry epoch is not the current epoch";
    return "";
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Intake monitor: TREADY and drop by the handshake rules, messages against the split model
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && run) begin
      bit    fire;
      bit    wr;
      bit    disc;
      bit    exp_tready;
      int    n;
      int    held;
      xfer_t x;
      xfer_t got;
      string err;
      fire = s_tvalid && s_tready;
      wr   = fifo_valid && fifo_ready;
      n    = int'(s_log2);
      held = pend.size();
      // A held transfer is discarded when the link stops being usable or the epoch changes.
      disc = (held > 0) && (!send_ok || (s_epoch != pend_epoch));
      if (n == 0) begin
        exp_tready = !disc && (fifo_ready || !send_ok);
      end else begin
        // The next transfer is taken in the cycle of the held transfer's last piece.
        exp_tready = !disc && ((held == 0) || (held == 1 && fifo_ready));
      end
      if (s_tready !== exp_tready) begin
        fail($sformatf(
             "s_axis_tready %0b, expected %0b (ratio %0d, %0d pieces held)",
             s_tready,
             exp_tready,
             1 << n,
             held
             ));
      end
      if (drop !== ((fire && !send_ok) || disc)) begin
        fail($sformatf("drop %0b, expected %0b", drop, (fire && !send_ok) || disc));
      end
      if (disc) begin
        if (wr) fail("a piece of a discarded transfer was written");
        pend.delete();
        discards++;
      end
      if (n > 0 && held > 0 && !disc && fifo_ready && !wr) begin
        fail("the intake held a piece back with the queue ready");
      end
      if (fire) begin
        if (send_ok) begin
          x      = '0;
          x.data = MAX_DW'(s_tdata);
          x.keep = MAX_SB'(s_tkeep);
          x.strb = MAX_SB'(s_tstrb);
          x.last = s_tlast;
          x.id   = 8'(s_tid);
          x.dest = 8'(s_tdest);
          x.user = 32'(s_tuser);
          split_m.split(x, n, pend);
          pend_epoch = s_epoch;
          s_accepted++;
        end else begin
          s_dropped++;
        end
      end
      if (n == 0 && (wr != (fire && send_ok))) begin
        fail("ratio 1: the message is not written in the cycle of the s_axis handshake");
      end
      if (wr) begin
        if (pend.size() == 0) fail("stream message written with no piece expected");
        err = decode_msg(fifo_data, n, got);
        if (err != "") fail($sformatf("stream message: %s", err));
        if (got !== pend[0]) begin
          fail({"piece differs: got ", xfer_str(got), ", expected ", xfer_str(pend[0])});
        end
        void'(pend.pop_front());
        msgs_checked++;
        msgs_ratio[n]++;
      end
      if (tp_on) begin
        if (fire) begin
          if (tp_s_fires == 0) tp_s_first_fire = longint'(cycle);
          tp_s_last_fire = longint'(cycle);
          tp_s_fires++;
        end
        if (wr) begin
          tp_s_last_write = longint'(cycle);
          tp_s_writes++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output monitor: queue reads by the epoch rule, m_axis transfers against the pack model
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      bit                  take;
      bit                  ok;
      int                  n;
      xfer_t               pc;
      xfer_t               got;
      dnb_rx_pkg::s_meta_t meta;
      n    = int'(r_log2);
      take = q_valid && q_ready;
      ok   = usable && !link_lost && (q_data[Q_W-1-:EW] == r_epoch);
      if (q_valid && !ok && !q_ready) fail("a queue head of an ended epoch was not dropped");
      if (n == 0 && q_valid && ok && (!t_valid || t_ready) && !q_ready) begin
        fail("ratio 1: a current head was not loaded into a free output register");
      end
      if (!usable || link_lost) begin
        pack_m.close(exp_out);
      end
      if (take && ok) begin
        meta    = dnb_rx_pkg::s_meta_t'(q_data[MW-1:0]);
        pc      = '0;
        pc.data = MAX_DW'(q_data[MW+:DW]);
        pc.keep = MAX_SB'(q_data[MW+DW+:SB]);
        pc.strb = MAX_SB'(q_data[MW+DW+SB+:SB]);
        pc.last = meta.last;
        pc.id   = meta.tid;
        pc.dest = meta.tdest;
        pc.user = meta.tuser;
        pack_m.push(pc, n, exp_out);
        pieces_in++;
      end else if (take) begin
        stale_dropped++;
      end
      if (t_valid && t_ready) begin
        got      = '0;
        got.data = MAX_DW'(t_data);
        got.keep = MAX_SB'(t_keep);
        got.strb = MAX_SB'(t_strb);
        got.last = t_last;
        got.id   = 8'(t_id);
        got.dest = 8'(t_dest);
        got.user = 32'(t_user);
        if (exp_out.size() == 0) fail("m_axis transfer with none expected");
        if (got !== exp_out[0]) begin
          fail({"m_axis transfer differs: got ", xfer_str(got), ", expected ", xfer_str(exp_out[0])
               });
        end
        void'(exp_out.pop_front());
        outs_checked++;
        outs_ratio[n]++;
      end
      if (tp_on) begin
        if (take) begin
          if (tp_q_takes == 0) tp_q_first = longint'(cycle);
          tp_q_last = longint'(cycle);
          tp_q_takes++;
        end
        if (t_valid && t_ready) begin
          tp_t_last = longint'(cycle);
          tp_t_outs++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  // Link change on both sides: down (a loss), the new ratio, a new epoch, up.
  task automatic link_change(input int n);
    @(negedge clk);
    send_ok   = 1'b0;
    usable    = 1'b0;
    link_lost = 1'b1;
    @(negedge clk);
    link_lost = 1'b0;
    repeat (3) @(negedge clk);
    s_log2  = dnb_pkg::NARROW_LOG2_W'(unsigned'(n));
    r_log2  = dnb_pkg::NARROW_LOG2_W'(unsigned'(n));
    s_epoch = s_epoch + 1'b1;
    r_epoch = r_epoch + 1'b1;
    repeat (2) @(negedge clk);
    send_ok = 1'b1;
    usable  = 1'b1;
  endtask

  task automatic random_phase(input int n, input int xfers, input int pieces, input bit events);
    int made_s;
    int made_q;
    int s_down;
    int r_down;
    made_s = 0;
    made_q = 0;
    s_down = 0;
    r_down = 0;
    while (made_s < xfers || made_q < pieces || s_down != 0 || r_down != 0) begin
      @(negedge clk);
      link_lost = 1'b0;
      if (s_src.size() < 4 && made_s < xfers) begin
        s_src.push_back(gen_xfer());
        made_s++;
      end
      if (q_src.size() < 4 && made_q < pieces) begin
        q_src.push_back('{gen_piece(n), r_epoch});
        made_q++;
      end
      // Intake: a link loss (send_ok low, then a new epoch), or an epoch change alone
      if (s_down != 0) begin
        s_down--;
        if (s_down == 0) begin
          s_epoch = s_epoch + 1'b1;
          send_ok = 1'b1;
        end
      end else if (events && urand(999) < 6) begin
        if (urand(1) == 0) begin
          send_ok = 1'b0;
          s_down  = 1 + urand(5);
        end else begin
          s_epoch = s_epoch + 1'b1;
        end
      end
      // Output: a link loss (usable low, link_lost in its first cycle), or a quick bounce (new
      // epoch, link_lost for one cycle); queue entries of the old epoch become stale
      if (r_down != 0) begin
        r_down--;
        if (r_down == 0) begin
          r_epoch = r_epoch + 1'b1;
          usable  = 1'b1;
        end
      end else if (events && urand(999) < 6) begin
        link_lost = 1'b1;
        if (urand(1) == 0) begin
          usable = 1'b0;
          r_down = 1 + urand(5);
        end else begin
          r_epoch = r_epoch + 1'b1;
        end
      end
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (s_src.size() != 0 || pend.size() != 0 || s_tvalid || q_src.size() != 0 || q_valid ||
           exp_out.size() != 0) begin
      @(negedge clk);
      link_lost = 1'b0;
      waited++;
      if (waited > 20000) begin
        fail($sformatf(
             "drain: %0d pieces and %0d transfers still expected", pend.size(), exp_out.size()));
      end
    end
    // A partial packed transfer waits for its stream: close it with a link loss.
    repeat (4) @(negedge clk);
  endtask

  // Full rate: whole transfers into the intake, whole pieces of one stream into the output.
  task automatic full_rate(input int n);
    xfer_t x;
    int    pieces;
    real   s_rate;
    real   p_rate;
    real   q_rate;
    pieces = 1 << n;
    @(negedge clk);
    s_valid_pct    = 100;
    fifo_ready_pct = 100;
    q_valid_pct    = 100;
    t_ready_pct    = 100;
    tp_s_fires     = 0;
    tp_s_writes    = 0;
    tp_q_takes     = 0;
    tp_t_outs      = 0;
    cur_id         = 8'h5;
    cur_dest       = 8'h1;
    repeat (4) @(negedge clk);
    tp_on = 1'b1;
    for (int i = 0; i < TP_XFERS; i++) begin
      x      = gen_xfer();
      x.keep = '1;
      x.strb = '1;
      s_src.push_back(x);
    end
    for (int i = 0; i < TP_XFERS * pieces; i++) begin
      x      = gen_piece(n);
      x.keep = '1;
      x.strb = '1;
      x.id   = 8'h5;
      x.dest = 8'h1;
      x.last = (i % 8 == 7);
      q_src.push_back('{x, r_epoch});
    end
    drain();
    tp_on  = 1'b0;
    s_rate = real'(tp_s_writes) / real'(tp_s_last_write - tp_s_first_fire + 1);
    q_rate = real'(tp_q_takes) / real'(tp_q_last - tp_q_first + 1);
    p_rate = real'(tp_s_fires) / real'(tp_s_last_fire - tp_s_first_fire + 1);
    $display({$sformatf("THROUGHPUT ratio %0d: intake %0.3f pieces and %0.3f s_axis transfers per ",
                        pieces, s_rate, p_rate),
              $sformatf("cycle, output %0.3f pieces per cycle (%0d m_axis transfers)", q_rate,
                        tp_t_outs)});
    if (tp_s_writes != TP_XFERS * pieces || tp_s_fires != TP_XFERS) begin
      fail("full rate: wrong number of pieces or transfers");
    end
    // One piece per cycle; at ratio 1 written in the handshake cycle, else one cycle later.
    if (tp_s_last_write - tp_s_first_fire + 1 !=
        longint'(TP_XFERS * pieces + (n > 0 ? 1 : 0))) begin
      fail($sformatf(
           "full rate: intake took %0d cycles for %0d pieces",
           tp_s_last_write - tp_s_first_fire + 1,
           TP_XFERS * pieces
           ));
    end
    if (tp_q_takes != TP_XFERS * pieces || tp_q_last - tp_q_first + 1 != longint'(tp_q_takes)) begin
      fail(
          $sformatf(
          "full rate: output took %0d cycles for %0d pieces", tp_q_last - tp_q_first + 1, tp_q_takes
          ));
    end
    if (tp_t_last - tp_q_last != 1) begin
      fail("full rate: the last m_axis transfer is not one cycle after its last piece");
    end
  endtask

  initial begin
    int ratios[$];
    split_m        = new(SB);
    pack_m         = new(SB);
    cycle          = 0;
    rst_n          = 1'b0;
    send_ok        = 1'b0;
    usable         = 1'b0;
    link_lost      = 1'b0;
    s_epoch        = '0;
    r_epoch        = '0;
    s_log2         = '0;
    r_log2         = '0;
    s_valid_pct    = 0;
    fifo_ready_pct = 100;
    q_valid_pct    = 0;
    t_ready_pct    = 100;
    tp_on          = 1'b0;
    cur_id         = '0;
    cur_dest       = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (MAX_LOG2 == 2) ratios = {0, 2, 1, 0, 2, 1};
    else if (MAX_LOG2 == 1) ratios = {0, 1, 0, 1};
    else ratios = {0, 0};
    foreach (ratios[i]) begin
      link_change(ratios[i]);
      // Random traffic: moderate, then heavy backpressure, then none, with link events.
      s_valid_pct    = 80;
      fifo_ready_pct = 70;
      q_valid_pct    = 80;
      t_ready_pct    = 60;
      random_phase(ratios[i], 300, 500, 1'b1);
      s_valid_pct    = 95;
      fifo_ready_pct = 25;
      q_valid_pct    = 95;
      t_ready_pct    = 20;
      random_phase(ratios[i], 150, 300, 1'b1);
      s_valid_pct    = 100;
      fifo_ready_pct = 100;
      q_valid_pct    = 100;
      t_ready_pct    = 100;
      random_phase(ratios[i], 150, 300, 1'b0);
      drain();
      link_change(ratios[i]);
      drain();
      full_rate(ratios[i]);
      link_change(ratios[i]);
      drain();
    end
    $display("intake: %0d transfers accepted, %0d dropped, %0d held transfers discarded",
             s_accepted, s_dropped, discards);
    $display("intake: %0d messages checked (ratio 1: %0d, 2: %0d, 4: %0d)", msgs_checked,
             msgs_ratio[0], msgs_ratio[1], msgs_ratio[2]);
    $display("intake: %0d empty pieces skipped, %0d TLAST carriers, %0d null transfers",
             split_m.skipped_pieces, split_m.empty_carriers, split_m.null_transfers);
    $display("output: %0d pieces, %0d stale entries dropped, %0d transfers checked", pieces_in,
             stale_dropped, outs_checked);
    $display("output: transfers at ratio 1: %0d, 2: %0d, 4: %0d", outs_ratio[0], outs_ratio[1],
             outs_ratio[2]);
    $display("output: %0d flushes by another stream, %0d by a link loss, %0d full transfers",
             pack_m.flushes_other, pack_m.flushes_loss, pack_m.full_transfers);
    // A held transfer exists only at a ratio above 1.
    if (s_dropped == 0 || stale_dropped == 0 || (MAX_LOG2 > 0 && discards == 0)) begin
      fail("no link event met traffic");
    end
    for (int n = 0; n <= MAX_LOG2; n++) begin
      if (msgs_ratio[n] < 500 || outs_ratio[n] < 300) begin
        fail($sformatf("too little traffic at ratio %0d", 1 << n));
      end
    end
    if (MAX_LOG2 > 0) begin
      if (split_m.skipped_pieces == 0 || split_m.empty_carriers == 0 ||
          split_m.null_transfers == 0) begin
        fail("the empty-piece cases of the split were not all met");
      end
      if (pack_m.flushes_other == 0 || pack_m.flushes_loss == 0 || pack_m.full_transfers == 0) begin
        fail("the flush cases of the pack were not all met");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
