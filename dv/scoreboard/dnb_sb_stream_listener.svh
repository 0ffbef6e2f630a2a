// dnb_sb_stream_listener: connects the listener of one die's AXI4-Stream sink (a transfer received
// on the die's m_axis, at its handshake) to the scoreboard.
class dnb_sb_stream_listener extends dnb_axis_listener;

  dnb_scoreboard sb;
  int die;

  function new(dnb_scoreboard sb, int die);
    this.sb  = sb;
    this.die = die;
  endfunction

  virtual function void write(dnb_axis_txn t);
    sb.stream_received(die, t);
  endfunction

endclass
