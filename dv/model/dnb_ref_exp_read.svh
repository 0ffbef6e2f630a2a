// dnb_ref_exp_read: one read the reference model expects at the partner's AXI4 manager port for a
// read forwarded from a die's subordinate port (chapter "Protocol layer", sections "Read path",
// "Completer side" and "Bursts"): the same address, burst, length, size, lock, cache, protection,
// QoS, region and user attributes, and an ARID that is a tag below tag_limit. It also holds what
// the scoreboard observed for it at the manager port: the ARID, and per R beat the data, RRESP and
// RUSER the partner's memory returned. Those observed beats are what the requester's subordinate
// port must return (RDATA, RRESP, RUSER per beat unchanged, section "R return").
// at_risk: the link was lost while the read was outstanding ("Link loss and epochs"): the read may
// be absent at the manager port, and its response on the subordinate port may be a prefix of real
// beats followed by SLVERR beats with RDATA and RUSER zero.
// On a mixed pair (section "Data-width conversion") a read of the wider die may reach the partner
// as several pieces (piece of num_pieces, each its own read here); the requester's beats are then
// packed from the pieces' beats (dnb_ref_wconv), which the scoreboard does for the whole request.
class dnb_ref_exp_read;

  int src_die;  // die whose subordinate port accepted the read
  int dst_die;  // die whose manager port must replay it
  longint seq;  // acceptance number of the read at the source port, from 0
  int src_id;  // original ARID
  int tag_limit;  // the manager port's ARID must be below this (source's read tags)
  bit at_risk = 1'b0;
  int piece = 0;
  int num_pieces = 1;

  // Attributes as they must appear at the manager port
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

  // Observation (set by the scoreboard)
  bit ar_seen = 1'b0;  // its AR handshake was seen at the manager port, in order
  int obs_id = -1;  // the ARID it was issued with
  logic [AXI_DATA_W-1:0] obs_data[$];  // R beats returned by the partner's memory
  logic [1:0] obs_resp[$];
  logic [AXI_USER_W-1:0] obs_ruser[$];
  bit r_done = 1'b0;  // the beat with RLAST was seen at the manager port

  function int beats();
    return int'(len) + 1;
  endfunction

  function string text();
    return $sformatf(
        "read #%0d%s %s->%s (ARID %0h): addr 0x%0h len %0d size %0d burst %0d",
        seq,
        (num_pieces > 1) ? $sformatf(
            " piece %0d of %0d", piece, num_pieces
        ) : "",
        dnb_ref_exp_write::die_name(
            src_die
        ),
        dnb_ref_exp_write::die_name(
            dst_die
        ),
        src_id,
        addr,
        len,
        size,
        burst
    );
  endfunction

  // "" when the AR attributes equal the given ones, otherwise the differences.
  function string ar_diff(logic [AXI_ADDR_W-1:0] o_addr, logic [7:0] o_len, logic [2:0] o_size,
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

  // "" when R beat i returned on the subordinate port equals observed beat i, else the
  // differences (RDATA on the whole bus, RRESP, RUSER).
  function string beat_diff(int i, logic [AXI_DATA_W-1:0] o_data, logic [1:0] o_resp,
                            logic [AXI_USER_W-1:0] o_ruser);
    string s;
    s = "";
    if (i >= obs_data.size()) return " beat not returned by the partner's memory";
    if (o_resp !== obs_resp[i]) s = {s, $sformatf(" rresp %0d/%0d", o_resp, obs_resp[i])};
    if (o_ruser !== obs_ruser[i]) s = {s, $sformatf(" ruser %0h/%0h", o_ruser, obs_ruser[i])};
    if (o_data !== obs_data[i]) begin
      int first;
      first = -1;
      for (int b = 0; b < AXI_DATA_W && first < 0; b++) begin
        if (o_data[b] !== obs_data[i][b]) first = b;
      end
      s = {s, $sformatf(" rdata differs (first bit %0d, byte %0d)", first, first / 8)};
    end
    return s;
  endfunction

endclass
