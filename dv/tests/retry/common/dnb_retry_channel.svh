// dnb_retry_channel: one direction of the lossy link between two adapters, at flit level: a fixed
// latency in cycles, at most one flit per cycle, no backpressure. Each flit can be corrupted at
// push: random bit errors at a rate (1 to 3 flipped bits anywhere in the flit, or a burst of up to
// 32 bits), a framing-error flag with the data intact, or corruption forced by the caller
// (directed). blackout drops every flit pushed; flush() drops the flits on the wire (retrain, link
// down). pop() returns the flit due in the current cycle with its corrupted flag, which only the
// checkers use: receivers judge a flit by its CRC and framing flag alone.
class dnb_retry_channel;

  localparam int unsigned FLIT_W = 2048;

  typedef struct {
    longint unsigned   due;
    logic [FLIT_W-1:0] flit;
    bit                err;
    bit                corrupted;
  } entry_t;

  string       name;
  int unsigned latency;
  int unsigned bit_err_ppm;  // probability per flit of bit errors, parts per million
  int unsigned frame_err_ppm;  // probability per flit of a framing-error flag
  bit          blackout;
  entry_t      wire_q                                                                [$];
  int unsigned n_pushed;
  int unsigned n_corrupted;
  int unsigned n_framed;
  int unsigned n_dropped;

  function new(string name, int unsigned latency);
    this.name = name;
    this.latency = latency;
    bit_err_ppm = 0;
    frame_err_ppm = 0;
    blackout = 1'b0;
  endfunction

  // 1 to 3 flipped bits at distinct positions, or a burst of 2 to 32 bits (first and last bit
  // flipped, the bits between at random): always a change the CRC-32C detects.
  static function logic [FLIT_W-1:0] damage(logic [FLIT_W-1:0] f);
    int unsigned pos [3];
    int unsigned len;
    if ($urandom_range(3) == 0) begin
      len = $urandom_range(32, 2);
      pos[0] = $urandom_range(FLIT_W - len);
      f[pos[0]] = !f[pos[0]];
      f[pos[0]+len-1] = !f[pos[0]+len-1];
      for (int unsigned i = 1; i < len - 1; i++) begin
        if ($urandom_range(1) == 1) f[pos[0]+i] = !f[pos[0]+i];
      end
    end else begin
      len = $urandom_range(3, 1);
      pos[0] = $urandom_range(FLIT_W - 1);
      pos[1] = (pos[0] + $urandom_range(FLIT_W / 2, 1)) % FLIT_W;
      pos[2] = (pos[1] + $urandom_range(FLIT_W / 4, 1)) % FLIT_W;
      if (pos[2] == pos[0]) pos[2] = (pos[2] + 1) % FLIT_W;
      for (int unsigned i = 0; i < len; i++) f[pos[i]] = !f[pos[i]];
    end
    return f;
  endfunction

  // Push the flit sent in cycle now; force_corrupt damages it, force_frame flags it.
  function void push(longint unsigned now, logic [FLIT_W-1:0] flit, bit force_corrupt = 1'b0,
                     bit force_frame = 1'b0);
    entry_t e;
    n_pushed++;
    if (blackout) begin
      n_dropped++;
      return;
    end
    e.due = now + 64'(latency);
    e.flit = flit;
    e.err = 1'b0;
    e.corrupted = 1'b0;
    if (force_corrupt || ($urandom_range(999_999) < bit_err_ppm)) begin
      e.flit = damage(flit);
      e.corrupted = (e.flit != flit);
    end
    if (force_frame || ($urandom_range(999_999) < frame_err_ppm)) e.err = 1'b1;
    if (e.corrupted) n_corrupted++;
    if (e.err) n_framed++;
    wire_q.push_back(e);
  endfunction

  // The flit due in cycle now, if any.
  function bit pop(longint unsigned now, output entry_t e);
    if (wire_q.size() > 0 && wire_q[0].due <= now) begin
      e = wire_q.pop_front();
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void flush();
    n_dropped += unsigned'(wire_q.size());
    wire_q.delete();
  endfunction

  function bit empty();
    return wire_q.size() == 0;
  endfunction

endclass
