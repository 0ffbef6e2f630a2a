// dnb_axi_mailbox_listener: an AXI4 listener that puts every published transaction into an
// unbounded mailbox (mb), for a consumer that prefers to wait in a thread of its own with
// mb.get(). The put never blocks.
class dnb_axi_mailbox_listener extends dnb_axi_listener;

  std::mailbox #(dnb_axi_txn) mb;

  function new();
    mb = new();
  endfunction

  virtual function void write(dnb_axi_txn t);
    void'(mb.try_put(t));
  endfunction

endclass
