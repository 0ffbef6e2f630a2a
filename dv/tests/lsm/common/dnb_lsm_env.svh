// dnb_lsm_env: drives one dnb_adapter_lsm (RF-control, through dnb_lsm_tb_if) as its partner die,
// logical PHY, retry engine and register block would. The sideband side queues the partner's
// LINKMGMT messages and presents the head until the LSM pops it, and logs every message the LSM
// sends (taken at once). The transmitter reports idle (tx_idle) from the cycle after tx_open
// drops. Each sampled error report goes to the error model (dnb_lsm_err_ref); the events are
// counted. tick() ends one cycle: it samples just before the rising edge and returns after the
// falling edge, where the test sets the inputs of the next cycle. Helpers wait for a message, a
// state or an RDI request with a bound, and bring the link up with the exchange of the chapter
// "Die-to-die adapter" (transition table, "Parameter exchange"), checking each message the LSM
// sends against the parameter-exchange model (dnb_lsm_px_ref).
class dnb_lsm_env;

  typedef struct {
    longint      cycle;
    logic [7:0]  code;
    logic [63:0] data;
  } msg_t;

  localparam cfg_t CFG = CFG_RF_CONTROL;
  // The partner's pools (WREQ_HDR, WREQ_DATA, RREQ_HDR, RSP_HDR, RSP_DATA, STRM_DATA)
  localparam logic [7:0] PARTNER_POOLS[6] = '{8'd5, 8'd21, 8'd6, 8'd7, 8'd22, 8'd23};

  virtual dnb_lsm_tb_if vif;
  dnb_lsm_err_ref       err;
  string                name;
  int unsigned          n_fail;
  bit                   keep_going;
  longint               now;
  sb_msg_t              rxq            [$];
  msg_t                 txlog          [$];
  int                   tx_rd;
  int unsigned          n_pm_entry;
  int unsigned          n_pm_exit;
  int unsigned          n_stale;
  int unsigned          n_pm_abort;
  int unsigned          n_pm_resend;
  int unsigned          n_credits_load;
  int unsigned          n_stall_ack;
  logic                 tx_open_q;
  // The LSM state and RDI request of the cycle last sampled
  lsm_state_e           state_s;
  rdi_req_e             req_s;

  function new(virtual dnb_lsm_tb_if vif, string name);
    this.vif   = vif;
    this.name  = name;
    err        = new();
    n_fail     = 0;
    keep_going = $test$plusargs("LSM_KEEP_GOING");
  endfunction

  // A failed check ends the test, or with +LSM_KEEP_GOING is counted and the test goes on
  // (finish() then ends it failed), so that one run shows every check that fails.
  function void fail(string msg);
    $display("TEST FAILED: %s: cycle %0d: %s", name, now, msg);
    n_fail++;
    if (!keep_going) $fatal(1, "%s check failed", name);
  endfunction

  function void finish(string summary);
    if (n_fail != 0) $fatal(1, "%s: %0d checks failed", name, n_fail);
    $display("TEST PASSED: %s: %s", name, summary);
    $finish;
  endfunction

  // The local offer: the format mask of the register block within the configuration (PX1).
  function logic [2:0] local_offer();
    return vif.link_ctrl.format_mask & CFG.formats;
  endfunction

  function logic [7:0] local_pool(int i);
    case (i)
      0: return 8'(CFG.pool_wreq_hdr);
      1: return 8'(CFG.pool_wreq_data);
      2: return 8'(CFG.pool_rreq_hdr);
      3: return 8'(CFG.pool_rsp_hdr);
      4: return 8'(CFG.pool_rsp_data);
      default: return 8'(CFG.pool_strm_data);
    endcase
  endfunction

  // The partner's LM_PARAM_REQ data: RF-control's FDI and RDI width, the given formats.
  function logic [63:0] partner_offer(logic [2:0] formats);
    return dnb_lsm_px_ref::param_data(formats, 1'b0, 1'b0, 1'b0, PARTNER_POOLS, 3'd0);
  endfunction

  function sb_msg_t lm_msg(logic [7:0] code, logic [63:0] data);
    sb_hdr_t hdr;
    sb_msg_t m;
    hdr           = '0;
    hdr.msg_class = SB_CLS_LINKMGMT;
    hdr.has_data  = sb_code_has_data(SB_CLS_LINKMGMT, code);
    hdr.code      = code;
    hdr.attempt   = vif.phy_attempt;
    m             = '0;
    m.hdr         = hdr;
    m.has_data    = hdr.has_data;
    m.data        = hdr.has_data ? data : '0;
    return m;
  endfunction

  // Inputs at their idle values: link disabled, PHY in RESET, drained, no traffic.
  function void defaults();
    vif.pl_state_sts          = RDI_STS_RESET;
    vif.pl_stall_req          = 1'b0;
    vif.mb_rx_valid           = 1'b0;
    vif.mb_rx_frame_err       = 1'b0;
    vif.sb_tx_ready           = 1'b1;
    vif.proto_down_req        = 1'b0;
    vif.retry_empty           = 1'b1;
    vif.rx_all_acked          = 1'b1;
    vif.escalate_retrain      = 1'b0;
    vif.escalate_linkerror    = 1'b0;
    vif.fdi_lp_valid          = 1'b0;
    vif.link_ctrl             = '0;
    vif.link_ctrl.format_mask = CFG.formats;
    vif.lsm_timeout           = TIMER_W'(200);
    vif.fec_req               = 1'b0;
    vif.resend_timeout        = '0;
    vif.resend_limit          = LIMIT_W'(2);
    vif.phy_partner           = '0;
    vif.phy_attempt           = '0;
    rxq.delete();
    drive();
  endfunction

  function void clear_logs();
    now = 0;
    txlog.delete();
    tx_rd          = 0;
    n_pm_entry     = 0;
    n_pm_exit      = 0;
    n_stale        = 0;
    n_pm_abort     = 0;
    n_pm_resend    = 0;
    n_credits_load = 0;
    n_stall_ack    = 0;
    err.clear();
  endfunction

  // The inputs that follow the LSM's outputs or the receive queue.
  function void drive();
    vif.sb_rx_valid = (rxq.size() != 0);
    vif.sb_rx_msg   = (rxq.size() != 0) ? rxq[0] : '0;
    vif.tx_idle     = !tx_open_q;
  endfunction

  function void sample ();
    sb_hdr_t hdr;
    msg_t    m;
    now++;
    if (vif.sb_rx_valid && vif.sb_rx_ready) void'(rxq.pop_front());
    if (vif.sb_tx_valid && vif.sb_tx_ready) begin
      hdr    = sb_hdr_t'(vif.sb_tx_msg.hdr);
      m.cycle = now;
      m.code = hdr.code;
      m.data = vif.sb_tx_msg.data;
      if (hdr.msg_class != SB_CLS_LINKMGMT) fail("a message of another class than LINKMGMT");
      txlog.push_back(m);
    end
    if (vif.err_report.valid) err.observe(vif.err_report, now);
    if (vif.evt_pm_entry) n_pm_entry++;
    if (vif.evt_pm_exit) n_pm_exit++;
    if (vif.evt_stale_msg) n_stale++;
    if (vif.evt_pm_abort) n_pm_abort++;
    if (vif.evt_pm_resend) n_pm_resend++;
    if (vif.credits_load) n_credits_load++;
    if (vif.lp_stall_ack) n_stall_ack++;
    tx_open_q = vif.tx_open;
    state_s   = vif.status.lsm_state;
    req_s     = vif.lp_state_req;
  endfunction

  task automatic tick();
    #900ps;
    sample ();
    @(negedge vif.clk);
    drive();
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  // Tick until the cycle before c: inputs set after this return are seen in cycle c.
  task automatic tick_until(longint c);
    if (now >= c) fail($sformatf("cycle %0d is already past", c));
    while (now < c - 1) tick();
  endtask

  task automatic reset_dut();
    @(negedge vif.clk);
    defaults();
    vif.rst_n = 1'b0;
    tx_open_q = 1'b0;
    ticks(4);
    vif.rst_n = 1'b1;
    clear_logs();
    drive();
  endtask

  function void send(logic [7:0] code, logic [63:0] data = '0);
    rxq.push_back(lm_msg(code, data));
    drive();
  endfunction

  // The next message the LSM sends must have this code, within max_cycles.
  task automatic wait_tx(logic [7:0] code, int max_cycles, output logic [63:0] data);
    for (int c = 0; c <= max_cycles; c++) begin
      if (tx_rd < txlog.size()) begin
        msg_t m = txlog[tx_rd];
        tx_rd++;
        if (m.code != code) fail($sformatf("sent code 0x%02h, expected 0x%02h", m.code, code));
        data = m.data;
        return;
      end
      tick();
    end
    fail($sformatf("no message 0x%02h within %0d cycles", code, max_cycles));
  endtask

  task automatic wait_tx_code(logic [7:0] code, int max_cycles);
    logic [63:0] data;
    wait_tx(code, max_cycles, data);
  endtask

  // No message sent for n cycles.
  task automatic quiet_tx(int n);
    repeat (n) begin
      tick();
      if (tx_rd < txlog.size()) fail($sformatf("unexpected message 0x%02h", txlog[tx_rd].code));
    end
  endtask

  function int unsigned tx_pending();
    return unsigned'(txlog.size() - tx_rd);
  endfunction

  // Messages with this code sent since the given index of the log.
  function int unsigned tx_count(logic [7:0] code, int from = 0);
    int unsigned n = 0;
    for (int i = from; i < txlog.size(); i++) if (txlog[i].code == code) n++;
    return n;
  endfunction

  task automatic wait_state(lsm_state_e st, int max_cycles);
    for (int c = 0; c <= max_cycles; c++) begin
      if (vif.status.lsm_state == st) return;
      tick();
    end
    fail($sformatf(
         "LSM state %s not reached within %0d cycles (is %s)",
         st.name(),
         max_cycles,
         vif.status.lsm_state.name()
         ));
  endtask

  task automatic wait_req(rdi_req_e req, int max_cycles);
    for (int c = 0; c <= max_cycles; c++) begin
      if (vif.lp_state_req == req) return;
      tick();
    end
    fail($sformatf(
         "lp_state_req %s not seen within %0d cycles (is %s)",
         req.name(),
         max_cycles,
         vif.lp_state_req.name()
         ));
  endtask

  // RESET.IDLE to ACTIVE.RUN: LINK_EN, the PHY trained, both parameter exchanges and both active
  // handshakes, the partner answering each of the LSM's messages in turn. Checked: the LSM's
  // offer (PX1), its selection (PX2), link_up with one credits_load pulse carrying the partner's
  // pools, the selected format on the link and no error.
  task automatic bring_up();
    logic [63:0] d;
    logic [2:0] sel;
    int unsigned loads;
    int unsigned errs;
    loads = n_credits_load;
    errs = unsigned'(err.obs_q.size());
    vif.link_ctrl.link_en = 1'b1;
    wait_req(RDI_REQ_ACTIVE, 10);
    if (vif.link_up) fail("link_up before the exchange");
    vif.pl_state_sts = RDI_STS_ACTIVE;
    wait_tx(LM_PARAM_REQ, 10, d);
    if (d[2:0] != local_offer() || d[5] != 1'b0 || d[58:56] != 3'd0 || d[63:59] != '0 ||
        d[7:6] != '0) begin
      fail($sformatf("LM_PARAM_REQ data %h", d));
    end
    for (int i = 0; i < 6; i++) begin
      if (d[8+8*i+:8] != local_pool(i))
        fail($sformatf("LM_PARAM_REQ pool %0d: %0d", i, d[8+8*i+:8]));
    end
    sel = dnb_lsm_px_ref::select(local_offer(), CFG.formats, 1'b1);
    send(LM_PARAM_REQ, partner_offer(CFG.formats));
    wait_tx(LM_PARAM_RSP, 10, d);
    if (d[2:0] != sel) fail($sformatf("LM_PARAM_RSP selects %b, expected %b", d[2:0], sel));
    send(LM_PARAM_RSP, dnb_lsm_px_ref::param_data(sel, 1'b0, 1'b0, 1'b0, PARTNER_POOLS, 3'd0));
    wait_tx_code(LM_ACTIVE_REQ, 10);
    if (vif.status.lsm_state != LSM_RESET) fail("left RESET before the active handshake");
    send(LM_ACTIVE_REQ);
    wait_tx_code(LM_ACTIVE_RSP, 10);
    send(LM_ACTIVE_RSP);
    wait_state(LSM_ACTIVE, 10);
    ticks(2);
    if (!vif.link_up) fail("link_up low in ACTIVE");
    if (n_credits_load != loads + 1) fail("credits_load did not pulse once at link up");
    for (int i = 0; i < 6; i++) begin
      if (vif.partner_pools[8*i+:8] != PARTNER_POOLS[i]) fail($sformatf("partner pool %0d", i));
    end
    if (vif.link_flit_fmt != ((sel == 3'b010) ? FMT_F68 : FMT_RAW)) fail("link format");
    if (unsigned'(err.obs_q.size()) != errs) fail("an error was reported during the bring-up");
  endtask

  // ACTIVE.RUN to L1 with this die the initiator: PM_REQ = L1 and an idle FDI, LM_PM_REQ (L1),
  // the partner's LM_PM_ACK, this die's LM_PM_ACK, the RDI request L1, the PHY in L1.
  task automatic enter_l1();
    logic [63:0] d;
    vif.link_ctrl.pm_req = PM_REQ_L1;
    wait_tx(LM_PM_REQ, 200, d);
    if (d[1:0] != 2'(PM_REQ_L1)) fail("LM_PM_REQ state");
    send(LM_PM_ACK, 64'(PM_REQ_L1));
    wait_tx(LM_PM_ACK, 20, d);
    if (d[1:0] != 2'(PM_REQ_L1)) fail("LM_PM_ACK state");
    wait_req(RDI_REQ_L1, 20);
    vif.pl_state_sts = RDI_STS_L1;
    wait_state(LSM_L1, 10);
  endtask

endclass
