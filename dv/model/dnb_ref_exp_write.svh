// dnb_ref_exp_write: one write the reference model expects at the partner's AXI4 manager port for a
// write forwarded from a die's subordinate port (chapter "Protocol layer", sections "Write path",
// "Completer side" and "Bursts"): the same address, burst, length, size, lock, cache, protection,
// QoS, region and user attributes, the same data, strobe and WUSER beats, and an ID that is a tag
// below tag_limit. It also holds what the scoreboard observed for it at the manager port: the AWID,
// the beats, and the memory's B (time, BRESP, BUSER).
// at_risk: the link was lost while the write was outstanding ("Link loss and epochs"): the write
// may be absent, or complete with a tail of beats whose WSTRB, WDATA and WUSER are zero.
// On a mixed pair (section "Data-width conversion") a write of the wider die may reach the partner
// as several pieces (piece of num_pieces, each its own write here), and a converted write's data
// are compared on its strobed bytes only (strobed_only): the other bytes of a compacted or placed
// beat carry nothing.
class dnb_ref_exp_write;

  int src_die;  // die whose subordinate port accepted the write
  int dst_die;  // die whose manager port must replay it
  longint seq;  // acceptance number at the source port, from 0
  int src_id;  // original AWID (never visible at the manager port)
  int tag_limit;  // the manager port's AWID must be below this (source's write tags)
  bit at_risk = 1'b0;
  bit strobed_only = 1'b0;
  int piece = 0;
  int num_pieces = 1;

  // Attributes and beats as they must appear at the manager port
  logic [AXI_ADDR_W-1:0] addr;
  logic [7:0] len;
  logic [2:0] size;
  logic [1:0] burst;
  logic lock;
  logic [3:0] cache;
  logic [2:0] prot;
  logic [3:0] qos;
  logic [3:0] region;
  logic [AXI_USER_W-1:0] user;
  logic [AXI_DATA_W-1:0] data[$];
  logic [AXI_DATA_W/8-1:0] strb[$];
  logic [AXI_USER_W-1:0] wuser[$];

  // Observation (set by the scoreboard)
  bit aw_seen = 1'b0;  // its AW handshake was seen at the manager port, in order
  int obs_id = -1;  // the AWID it was issued with
  bit seen = 1'b0;  // its complete write (all beats) was reported by the memory, matching
  bit b_seen = 1'b0;  // the memory's B handshake was seen at the manager port
  realtime b_time = 0;
  logic [1:0] obs_resp = 2'b00;  // the memory's BRESP
  logic [AXI_USER_W-1:0] obs_buser = '0;  // the memory's BUSER

  static function string die_name(int d);
    string s;
    s = (d == DIE_A) ? "A" : "B";
    return s;
  endfunction

  // Text of the attributes, for messages.
  function string aw_text();
    return $sformatf(
        "addr 0x%0h len %0d size %0d burst %0d lock %0d cache %0h prot %0h qos %0h %s",
        addr,
        len,
        size,
        burst,
        lock,
        cache,
        prot,
        qos,
        $sformatf(
            "region %0h user %0h", region, user
        )
    );
  endfunction

  function string text();
    return $sformatf(
        "write #%0d%s %s->%s (AWID %0h): %s",
        seq,
        (num_pieces > 1) ? $sformatf(
            " piece %0d of %0d", piece, num_pieces
        ) : "",
        die_name(
            src_die
        ),
        die_name(
            dst_die
        ),
        src_id,
        aw_text()
    );
  endfunction

  // True when beat i is a beat the completer side issues in place of a beat lost at link loss
  // (completer side at an epoch change): WSTRB, WDATA and WUSER all zero.
  static function bit is_filler(logic [AXI_DATA_W-1:0] o_data, logic [AXI_DATA_W/8-1:0] o_strb,
                                logic [AXI_USER_W-1:0] o_wuser);
    return o_data === '0 && o_strb === '0 && o_wuser === '0;
  endfunction

  // "" when the AW attributes equal the given ones, otherwise the differences.
  function string aw_diff(logic [AXI_ADDR_W-1:0] o_addr, logic [7:0] o_len, logic [2:0] o_size,
                          logic [1:0] o_burst, logic o_lock, logic [3:0] o_cache,
                          logic [2:0] o_prot, logic [3:0] o_qos, logic [3:0] o_region,
                          logic [AXI_USER_W-1:0] o_user);
    string s;
    s = "";
    if (o_addr !== addr) s = {s, $sformatf(" addr 0x%0h/0x%0h", o_addr, addr)};
    if (o_len !== len) s = {s, $sformatf(" len %0d/%0d", o_len, len)};
    if (o_size !== size) s = {s, $sformatf(" size %0d/%0d", o_size, size)};
    if (o_burst !== burst) s = {s, $sformatf(" burst %0d/%0d", o_burst, burst)};
    if (o_lock !== lock) s = {s, $sformatf(" lock %0d/%0d", o_lock, lock)};
    if (o_cache !== cache) s = {s, $sformatf(" cache %0h/%0h", o_cache, cache)};
    if (o_prot !== prot) s = {s, $sformatf(" prot %0h/%0h", o_prot, prot)};
    if (o_qos !== qos) s = {s, $sformatf(" qos %0h/%0h", o_qos, qos)};
    if (o_region !== region) s = {s, $sformatf(" region %0h/%0h", o_region, region)};
    if (o_user !== user) s = {s, $sformatf(" user %0h/%0h", o_user, user)};
    return s;
  endfunction

  // The data bits of the strobed bytes.
  static function logic [AXI_DATA_W-1:0] strobe_bits(logic [AXI_DATA_W/8-1:0] st);
    logic [AXI_DATA_W-1:0] m;
    m = '0;
    for (int b = 0; b < AXI_DATA_W / 8; b++) if (st[b]) m[8*b+:8] = 8'hFF;
    return m;
  endfunction

  // "" when beat i (observed data, strobe, WUSER) is as expected, otherwise the differences.
  function string beat_diff(int i, logic [AXI_DATA_W-1:0] o_data, logic [AXI_DATA_W/8-1:0] o_strb,
                            logic [AXI_USER_W-1:0] o_wuser);
    string s;
    s = "";
    if (o_strb !== strb[i]) s = {s, $sformatf(" strobe %0h/%0h", o_strb, strb[i])};
    if (o_data !== data[i] && !(strobed_only && ((o_data ^ data[i]) & strobe_bits(
            strb[i]
        )) == 0)) begin
      logic [AXI_DATA_W-1:0] x;
      int first;
      int strobed;
      x = o_data ^ data[i];
      if (strobed_only) x &= strobe_bits(strb[i]);
      first   = -1;
      strobed = 0;
      for (int b = 0; b < AXI_DATA_W; b++) begin
        if (x[b] !== 1'b0) begin
          if (first < 0) first = b;
          if (strb[i][b/8]) strobed++;
        end
      end
      s = {
        s,
        $sformatf(
            " data differs (first bit %0d, byte %0d; %0d differing bits in strobed %s",
            first,
            first / 8,
            strobed,
            "bytes)"
        )
      };
    end
    if (o_wuser !== wuser[i]) s = {s, $sformatf(" wuser %0h/%0h", o_wuser, wuser[i])};
    return s;
  endfunction

endclass
