// train_late_reset_rfctl: one die released from reset late. Die A is programmed and enabled and
// enters SBINIT while every reset of die B is held for another 6,000 link-clock cycles (inside the
// test-length SBINIT timeout of 20,000); then die B is released, programmed and enabled. Die A's
// sideband alignment and handshake messages reach die B before it is in SBINIT and are not acted
// on; the pair trains to 4 GT/s, full width, F68, and random AXI4 writes then pass the
// scoreboard.
class dnb_train_late_reset_rfctl_test extends dnb_train_test_base;

  localparam int HOLD_CYCLES = 6000;

  virtual function string name();
    return "train_late_reset_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
  endtask

  virtual task bring_up();
    die[DIE_B].wait_reset_done();
    for (int dom = 0; dom < 4; dom++) die[DIE_B].clk.set_reset(dom, 1'b0);
    die[DIE_A].wait_reset_done();
    program_die(die[DIE_A]);
    enable_link(die[DIE_A]);
    info("die A enabled, die B held in reset", 0);
    die[DIE_A].wait_lclk(HOLD_CYCLES);
    for (int dom = 0; dom < 4; dom++) die[DIE_B].clk.set_reset(dom, 1'b1);
    die[DIE_B].wait_lclk(20);
    program_die(die[DIE_B]);
    enable_link(die[DIE_B]);
    enable_cycle = die[DIE_A].cycles();
    wait_dies_up();
    model.set_link_view(dnb_ref_model::LINK_USABLE);
  endtask

endclass
