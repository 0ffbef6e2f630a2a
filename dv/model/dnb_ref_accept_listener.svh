// dnb_ref_accept_listener: connects the request listener of one die's AXI4 manager agent (called
// at each AW or AR handshake on the die's subordinate port) to the reference model.
class dnb_ref_accept_listener extends dnb_axi_listener;

  dnb_ref_model model;
  int die;

  function new(dnb_ref_model model, int die);
    this.model = model;
    this.die   = die;
  endfunction

  virtual function void write(dnb_axi_txn t);
    if (t.is_write) model.write_accepted(die, t);
    else model.read_accepted(die, t);
  endfunction

endclass
