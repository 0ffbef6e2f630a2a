// dnb_sb_done_listener: connects the completion listener of one die's AXI4 manager agent (a
// request completed on the die's subordinate port, with its response) to the scoreboard.
class dnb_sb_done_listener extends dnb_axi_listener;

  dnb_scoreboard sb;
  int die;

  function new(dnb_scoreboard sb, int die);
    this.sb  = sb;
    this.die = die;
  endfunction

  virtual function void write(dnb_axi_txn t);
    sb.completed(die, t);
  endfunction

endclass
