// dnb_ref_stream_listener: connects the listener of one die's AXI4-Stream source (called at each
// s_axis handshake) to the reference model.
class dnb_ref_stream_listener extends dnb_axis_listener;

  dnb_ref_model model;
  int die;

  function new(dnb_ref_model model, int die);
    this.model = model;
    this.die   = die;
  endfunction

  virtual function void write(dnb_axis_txn t);
    model.stream_accepted(die, t);
  endfunction

endclass
