// dnb_pack_env: the components of the packer and unpacker test (message generator, four class
// sources, FDI channel, reference model, scoreboard) and the cycle loop that runs them. Each
// cycle: after the falling clock edge the control requests of the test are applied and every
// input is driven; 200 ps later every signal is sampled (the values the units see at the next
// rising edge), the handshakes are recorded and the checks run. Control changes (link up,
// partial timeout, weights) are requested by the test and applied here, between two cycles.
class dnb_pack_env;

  virtual dnb_pack_tb_if vif;
  dnb_pack_cfg           cfg;
  dnb_pack_msg_gen       gen;
  dnb_pack_msg_src       src          [4];
  dnb_pack_fdi_chan      chan;
  dnb_pack_ref_model     model;
  dnb_pack_scoreboard    sb;
  longint                cycle;
  bit                    stats_on;
  bit                    link_req;
  int                    timeout_req;
  int                    weight_req   [4];
  int                    type_count   [8];
  int                    w_strb_count;
  int                    s_keep_count;
  int                    s_strb_count;
  bit                    prev_xfer;
  bit                    prev_pad;

  function new(virtual dnb_pack_tb_if tb_vif, dnb_pack_cfg test_cfg);
    vif = tb_vif;
    cfg = test_cfg;
    gen = new(cfg);
    for (int c = 0; c < 4; c++) src[c] = new(vif, gen, c);
    chan         = new(vif, cfg);
    model        = new(cfg);
    sb           = new(vif);
    cycle        = 0;
    stats_on     = 1'b0;
    link_req     = 1'b0;
    timeout_req  = 0;
    weight_req   = '{1, 1, 1, 1};
    type_count   = '{0, 0, 0, 0, 0, 0, 0, 0};
    w_strb_count = 0;
    s_keep_count = 0;
    s_strb_count = 0;
    prev_xfer    = 1'b0;
    prev_pad     = 1'b0;
  endfunction

  // evt_flit_sent and evt_partial_flit pulse one cycle after each transfer (of a flit that ends
  // in PAD); the unit's port list gives this timing.
  function void check_events(bit xfer);
    if (vif.evt_flit_sent !== prev_xfer) begin
      dnb_pack_log::error($sformatf(
                          "evt_flit_sent is %b, flit sent in the cycle before: %0s",
                          vif.evt_flit_sent,
                          prev_xfer ? "yes" : "no"
                          ), "events");
    end
    if (vif.evt_partial_flit !== (prev_xfer && prev_pad)) begin
      dnb_pack_log::error($sformatf(
                          "evt_partial_flit is %b, flit before ended in PAD: %b",
                          vif.evt_partial_flit,
                          prev_xfer && prev_pad
                          ), "events");
    end
    prev_xfer = xfer;
    prev_pad  = xfer && model.last_flit_pad;
  endfunction

  function void count_type(dnb_pack_msg m);
    type_count[m.mtype]++;
    if (m.mtype == 3 && m.unit_q[0][5]) w_strb_count++;
    if (m.mtype == 6 && m.unit_q[0][5]) s_keep_count++;
    if (m.mtype == 6 && m.unit_q[0][6]) s_strb_count++;
  endfunction

  function void apply_control();
    if (vif.link_up === 1'b1 && !link_req) begin
      chan.flush();
      model.reset_stream();
    end
    vif.link_up         = link_req;
    cfg.partial_timeout = timeout_req;
    vif.partial_timeout = unsigned'(dnb_reg_pkg::TIMER_W'(timeout_req));
    for (int c = 0; c < 4; c++) begin
      cfg.weight[c]       = weight_req[c];
      vif.class_weight[c] = unsigned'(8'(weight_req[c]));
    end
  endfunction

  function void drive();
    apply_control();
    for (int c = 0; c < 4; c++) src[c].drive();
    chan.drive(cycle);
  endfunction

  function void sample ();
    dnb_pack_ref_model::hist_t                                     h;
    dnb_pack_msg                                                   m;
    logic                      [dnb_pack_tb_defs_pkg::FDIU*64-1:0] beat;
    h = '0;
    for (int c = 0; c < 4; c++) begin
      h.valid[c] = (vif.msg_valid[c] === 1'b1);
      h.len[c]   = unsigned'(5'(src[c].cur_len()));
      m          = src[c].sample();
      if (m != null) begin
        h.taken[c]     = 1'b1;
        m.accept_cycle = cycle;
        model.accept(m);
        sb.add(m);
        count_type(m);
      end
    end
    h.xfer  = chan.sample(cycle, beat);
    h.trdy  = chan.trdy_now;
    h.stats = stats_on;
    h.run   = (vif.link_up === 1'b1);
    model.add_cycle(cycle, h);
    if (h.xfer) model.parse_flit(cycle, beat);
    check_events(h.xfer);
    sb.sample(cycle);
    model.tick(cycle);
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      cycle++;
      dnb_pack_log::cycle = cycle;
      drive();
      #200ps;
      sample ();
    end
  endtask

  task wait_cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  function bit idle();
    for (int c = 0; c < 4; c++) if (!src[c].idle()) return 1'b0;
    return model.idle() && sb.empty() && chan.idle();
  endfunction

  // Stop the sources and wait until every message taken has been delivered.
  task drain(int max_cycles);
    int n;
    for (int c = 0; c < 4; c++) src[c].enable = 1'b0;
    n = 0;
    while (!idle()) begin
      wait_cycles(1);
      n++;
      if (n > max_cycles) begin
        dnb_pack_log::error(
            $sformatf(
            "drain: %0d messages still outstanding after %0d cycles", sb.outstanding(), max_cycles
            ));
        return;
      end
    end
    wait_cycles(4);
  endtask

  function void set_sources(int rate_req, int rate_rsp, int rate_strm, int rate_cred, bit sat,
                            bit sat_cred = 1'b0);
    int rate[4];
    rate = '{rate_req, rate_rsp, rate_strm, rate_cred};
    for (int c = 0; c < 4; c++) begin
      src[c].rate_pct = rate[c];
      src[c].saturate = sat && (c != dnb_pack_cfg::CLS_CRED || sat_cred);
      src[c].enable   = 1'b1;
    end
  endfunction

endclass
