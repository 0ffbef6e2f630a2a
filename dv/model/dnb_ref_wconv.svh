// dnb_ref_wconv: the data-width conversion of a mixed pair as the reference model predicts it
// (chapter "Protocol layer", section "Data-width conversion"), written from the specification:
// an independent implementation of the splitting, placing, compacting, merging and packing rules,
// with no state of its own. Terms: W the wider die's bus bytes, P the narrower die's (the
// partner's), both powers of two. A chunk is the P-byte aligned block of memory that one beat of
// the narrow bus carries: every beat of a request is covered by one chunk (AxSIZE within P) or by
// nb / P chunks (AxSIZE above P; fewer for an unaligned first beat), in beat order.
//   - chunks(): the chunks of a request, in the order the narrow die's bus carries them;
//   - split_write(), split_read(): the bursts the narrower die's manager port sees for a request
//     of the wider die (INCR one INCR, WRAP one WRAP when its chunks number 16 or fewer, else the
//     two INCR bursts covering the same bytes in the same order, FIXED of L beats L INCR bursts;
//     a request within P passes with its attributes unchanged), W beats in compact form;
//   - place_write(), place_read_beat(): a request of the narrower die at the wider die's manager
//     port (attributes unchanged, data in the byte lanes of each beat's address) and the R beat
//     its requester must see (the P bytes of the beat's chunk);
//   - merge_read_beats(): the original R beats packed from the pieces' narrow beats;
//   - worst_resp(): the merged response (DECERR > SLVERR > OKAY, EXOKAY only if every piece
//     gave EXOKAY).
class dnb_ref_wconv;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int MAX_WRAP_BEATS = 16;

  // One chunk: its P-aligned address, the request's beat it belongs to, and its byte lane offset
  // on the wide bus (address modulo W).
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beat;
    int wide_lane;
  } chunk_t;

  // Whether two data widths (bits) can be converted: both 256, 512 or 1024 (ratio 1, 2 or 4 in
  // either direction, chapter "Parameters and configurations").
  static function bit convertible(int w1, int w2);
    return (w1 inside {256, 512, 1024}) && (w2 inside {256, 512, 1024});
  endfunction

  static function int log2_int(int v);
    int r;
    r = 0;
    while ((1 << (r + 1)) <= v) r++;
    return r;
  endfunction

  static function logic [AXI_ADDR_W-1:0] align(logic [AXI_ADDR_W-1:0] a, int bytes);
    return a & ~unsigned'(AXI_ADDR_W'(bytes - 1));
  endfunction

  // The chunks of request t (its beat addresses by the AXI4 formulas) on buses of w_bytes (wide)
  // and p_bytes (narrow), in order.
  static function void chunks(dnb_axi_txn t, int w_bytes, int p_bytes, ref chunk_t q[$]);
    int nb;
    q.delete();
    nb = t.bytes_per_beat();
    for (int k = 0; k < t.beats(); k++) begin
      logic [AXI_ADDR_W-1:0] a;
      logic [AXI_ADDR_W-1:0] first;
      logic [AXI_ADDR_W-1:0] stop;
      a = t.beat_addr(k);
      first = align(a, p_bytes);
      stop = (nb <= p_bytes) ? first + AXI_ADDR_W'(unsigned'(p_bytes)) :
          align(a, nb) + AXI_ADDR_W'(unsigned'(nb));
      for (logic [AXI_ADDR_W-1:0] c = first; c < stop; c += AXI_ADDR_W'(unsigned'(p_bytes))) begin
        chunk_t ch;
        ch.addr = c;
        ch.beat = k;
        ch.wide_lane = int'(c & AXI_ADDR_W'(unsigned'(w_bytes - 1)));
        q.push_back(ch);
      end
    end
  endfunction

  // Worst response of a set (DECERR > SLVERR > OKAY; EXOKAY only if every one is EXOKAY).
  static function logic [1:0] worst_resp(logic [1:0] r[$]);
    bit any_slverr;
    bit all_exokay;
    any_slverr = 1'b0;
    all_exokay = (r.size() != 0);
    foreach (r[i]) begin
      if (r[i] == RESP_DECERR) return RESP_DECERR;
      if (r[i] == RESP_SLVERR) any_slverr = 1'b1;
      if (r[i] != RESP_EXOKAY) all_exokay = 1'b0;
    end
    if (any_slverr) return RESP_SLVERR;
    return all_exokay ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  // The burst attributes of the pieces of request t: address, length and burst per piece, and the
  // number of chunks each piece carries. A request within p_bytes is one piece, unchanged.
  static function void pieces(dnb_axi_txn t, int w_bytes, int p_bytes,
                              ref logic [AXI_ADDR_W-1:0] p_addr[$], ref int p_chunks[$],
                              ref logic [1:0] p_burst[$]);
    chunk_t q[$];
    int n;
    p_addr.delete();
    p_chunks.delete();
    p_burst.delete();
    if (t.bytes_per_beat() <= p_bytes) begin
      p_addr.push_back(t.addr);
      p_chunks.push_back(t.beats());
      p_burst.push_back(t.burst);
      return;
    end
    chunks(t, w_bytes, p_bytes, q);
    n = q.size();
    case (t.burst)
      BURST_FIXED: begin
        for (int k = 0; k < t.beats(); k++) begin
          p_addr.push_back(t.addr);
          p_chunks.push_back(n / t.beats());
          p_burst.push_back(BURST_INCR);
        end
      end
      BURST_WRAP: begin
        logic [AXI_ADDR_W-1:0] total;
        logic [AXI_ADDR_W-1:0] lower;
        int first_n;
        total   = AXI_ADDR_W'(unsigned'(t.bytes_per_beat() * t.beats()));
        lower   = t.addr & ~(total - 1);
        first_n = int'((lower + total - t.addr) / AXI_ADDR_W'(unsigned'(p_bytes)));
        if (n <= MAX_WRAP_BEATS) begin
          p_addr.push_back(t.addr);
          p_chunks.push_back(n);
          p_burst.push_back(BURST_WRAP);
        end else if (first_n == n) begin
          p_addr.push_back(t.addr);
          p_chunks.push_back(n);
          p_burst.push_back(BURST_INCR);
        end else begin
          p_addr.push_back(t.addr);
          p_chunks.push_back(first_n);
          p_burst.push_back(BURST_INCR);
          p_addr.push_back(lower);
          p_chunks.push_back(n - first_n);
          p_burst.push_back(BURST_INCR);
        end
      end
      default: begin
        p_addr.push_back(t.addr);
        p_chunks.push_back(n);
        p_burst.push_back(BURST_INCR);
      end
    endcase
  endfunction

  // Common attributes of a piece (the original's, with the size and, for a split request, the
  // lock of the specification).
  static function void piece_attrs(dnb_axi_txn t, int p_bytes, int n_chunks, output logic [7:0] len,
                                   output logic [2:0] size, output logic lock);
    if (t.bytes_per_beat() <= p_bytes) begin
      len  = t.len;
      size = t.size;
      lock = t.lock;
    end else begin
      len  = 8'(unsigned'(n_chunks - 1));
      size = 3'(unsigned'(log2_int(p_bytes)));
      // A split exclusive access is not exclusive at the partner (its merged response can never
      // be EXOKAY): the pieces are normal accesses.
      lock = 1'b0;
    end
  endfunction

  // The writes the narrower die's manager port sees for write t of the wider die: one per piece,
  // beats in compact form (the chunk's P bytes of data and strobe, the beat's WUSER).
  static function void split_write(dnb_axi_txn t, int w_bytes, int p_bytes,
                                   ref dnb_ref_exp_write q[$]);
    chunk_t ch[$];
    logic [AXI_ADDR_W-1:0] p_addr[$];
    int p_chunks[$];
    logic [1:0] p_burst[$];
    int c;
    q.delete();
    chunks(t, w_bytes, p_bytes, ch);
    pieces(t, w_bytes, p_bytes, p_addr, p_chunks, p_burst);
    c = 0;
    foreach (p_addr[i]) begin
      dnb_ref_exp_write w;
      w = new();
      w.addr = p_addr[i];
      w.burst = p_burst[i];
      piece_attrs(t, p_bytes, p_chunks[i], w.len, w.size, w.lock);
      w.cache = t.cache;
      w.prot = t.prot;
      w.qos = t.qos;
      w.region = t.region;
      w.user = t.user;
      w.strobed_only = 1'b1;
      w.piece = i;
      w.num_pieces = p_addr.size();
      for (int j = 0; j < p_chunks[i]; j++) begin
        logic [  AXI_DATA_W-1:0] d;
        logic [AXI_DATA_W/8-1:0] s;
        d = (t.data[ch[c].beat] >> (8 * ch[c].wide_lane)) & narrow_data_mask(p_bytes);
        s = (t.strb[ch[c].beat] >> ch[c].wide_lane) & narrow_strb_mask(p_bytes);
        w.data.push_back(d);
        w.strb.push_back(s);
        w.wuser.push_back(t.wuser[ch[c].beat]);
        c++;
      end
      q.push_back(w);
    end
  endfunction

  // The reads the narrower die's manager port sees for read t of the wider die, one per piece.
  static function void split_read(dnb_axi_txn t, int w_bytes, int p_bytes,
                                  ref dnb_ref_exp_read q[$]);
    logic [AXI_ADDR_W-1:0] p_addr[$];
    int p_chunks[$];
    logic [1:0] p_burst[$];
    q.delete();
    pieces(t, w_bytes, p_bytes, p_addr, p_chunks, p_burst);
    foreach (p_addr[i]) begin
      dnb_ref_exp_read r;
      r = new();
      r.addr = p_addr[i];
      r.burst = p_burst[i];
      piece_attrs(t, p_bytes, p_chunks[i], r.len, r.size, r.lock);
      r.cache = t.cache;
      r.prot = t.prot;
      r.qos = t.qos;
      r.region = t.region;
      r.user = t.user;
      r.piece = i;
      r.num_pieces = p_addr.size();
      q.push_back(r);
    end
  endfunction

  // Write t of the narrower die (bus p_bytes) as the wider die's manager port (bus w_bytes) must
  // issue it: attributes unchanged, each beat's P bytes of data and strobe placed in the byte
  // lanes of its chunk on the wide bus, strobe 0 elsewhere.
  static function void place_write(dnb_axi_txn t, int w_bytes, int p_bytes, dnb_ref_exp_write w);
    chunk_t ch[$];
    chunks(t, w_bytes, p_bytes, ch);
    w.data.delete();
    w.strb.delete();
    w.wuser.delete();
    w.strobed_only = 1'b1;
    foreach (ch[k]) begin
      logic [  AXI_DATA_W-1:0] d;
      logic [AXI_DATA_W/8-1:0] s;
      d = (t.data[k] & narrow_data_mask(p_bytes)) << (8 * ch[k].wide_lane);
      s = (t.strb[k] & narrow_strb_mask(p_bytes)) << ch[k].wide_lane;
      w.data.push_back(d);
      w.strb.push_back(s);
      w.wuser.push_back(t.wuser[k]);
    end
  endfunction

  // R beat k of read t of the narrower die as its requester must see it: the P bytes of the
  // beat's chunk from the wide bus beat the wider die's memory returned.
  static function logic [AXI_DATA_W-1:0] place_read_beat(
      dnb_axi_txn t, int k, int w_bytes, int p_bytes, logic [AXI_DATA_W-1:0] wide_beat);
    int lane;
    lane = int'(align(t.beat_addr(k), p_bytes) & AXI_ADDR_W'(unsigned'(w_bytes - 1)));
    return (wide_beat >> (8 * lane)) & narrow_data_mask(p_bytes);
  endfunction

  // The R beats the wider die's requester must see for read t, packed from the narrow beats of
  // its pieces (nb[], rs[]: the pieces' beats in piece order, as the partner's memory returned
  // them): per original beat, the data of its chunks in their byte lanes and the worst RRESP of
  // them, RUSER the first one's (nu[]: the narrow beats' RUSER); lanes[k] the data mask of the
  // chunks of beat k (every other lane is 0); ok[k] is set when every chunk of beat k has been
  // returned. Returns 1 when all have.
  static function bit merge_read_beats(
      dnb_axi_txn t, int w_bytes, int p_bytes, logic [AXI_DATA_W-1:0] nb[$], logic [1:0] rs[$],
      logic [AXI_USER_W-1:0] nu[$], ref logic [AXI_DATA_W-1:0] data[$],
      ref logic [AXI_DATA_W-1:0] lanes[$], ref logic [1:0] resp[$],
      ref logic [AXI_USER_W-1:0] user[$], ref bit ok[$]);
    chunk_t ch[$];
    logic [1:0] beat_resp[$];
    bit beat_ok;
    chunks(t, w_bytes, p_bytes, ch);
    data.delete();
    lanes.delete();
    resp.delete();
    user.delete();
    ok.delete();
    for (int k = 0; k < t.beats(); k++) begin
      data.push_back('0);
      lanes.push_back('0);
      user.push_back('0);
    end
    beat_ok = 1'b1;
    foreach (ch[c]) begin
      lanes[ch[c].beat] |= narrow_data_mask(p_bytes) << (8 * ch[c].wide_lane);
      if (c < nb.size() && c < rs.size() && c < nu.size()) begin
        data[ch[c].beat] |= (nb[c] & narrow_data_mask(p_bytes)) << (8 * ch[c].wide_lane);
        if (beat_resp.size() == 0) user[ch[c].beat] = nu[c];
        beat_resp.push_back(rs[c]);
      end else begin
        beat_ok = 1'b0;
      end
      if (c == ch.size() - 1 || ch[c+1].beat != ch[c].beat) begin
        resp.push_back(worst_resp(beat_resp));
        ok.push_back(beat_ok);
        beat_resp.delete();
        beat_ok = 1'b1;
      end
    end
    return nb.size() >= ch.size() && rs.size() >= ch.size();
  endfunction

  static function logic [AXI_DATA_W-1:0] narrow_data_mask(int p_bytes);
    return (p_bytes * 8 >= AXI_DATA_W) ? '1 : (AXI_DATA_W'(1'b1) << (8 * p_bytes)) - 1;
  endfunction

  static function logic [AXI_DATA_W/8-1:0] narrow_strb_mask(int p_bytes);
    return (p_bytes >= AXI_DATA_W / 8) ? '1 : ((AXI_DATA_W / 8)'(1'b1) << p_bytes) - 1;
  endfunction

  // Data mask of the byte lanes of beat k of t on a bus of bus_bytes (the bytes compared).
  static function logic [AXI_DATA_W-1:0] lane_data_mask(dnb_axi_txn t, int k, int bus_bytes);
    logic [AXI_DATA_W/8-1:0] m;
    logic [  AXI_DATA_W-1:0] d;
    m = t.lane_mask(k, bus_bytes);
    d = '0;
    for (int i = 0; i < AXI_DATA_W / 8; i++) if (m[i]) d[8*i+:8] = 8'hFF;
    return d;
  endfunction

endclass
