// dnb_regs_unit_agent: the units around the register block, in lclk. Once per cycle, after the
// falling edge of clk, it samples the block's outputs and drives its inputs:
//   status: the level set by set_status(), with lane_err_count answered by a logical PHY model
//     from the lane that ctrl.lane selects (one cycle of latency, inside the 4 cycles the chapter
//     allows);
//   events: one-cycle vectors queued by pulse(), or random events while random_on is set;
//   err_reports: one-cycle report vectors queued by report();
//   mbox_done and mbox_rsp: one-cycle completion queued by complete().
// Every input applied outside reset is also applied to the reference model, in the same cycle.
// Monitored: ctrl.link.retrain_req, ctrl.link.link_error_req and ctrl.lane.err_clear are counted
// and must be one-cycle pulses; mbox_go must be a one-cycle pulse, its request is recorded, and
// mbox_req must stay unchanged from mbox_go until the completion. While hist_on is set, the counter
// increments of every cycle are kept with the cycle count (for the clear-while-counting bounds).
class dnb_regs_unit_agent;

  virtual dnb_regs_tb_lclk_if        vif;
  dnb_regs_model                     model;
  dnb_reg_pkg::status_t              cur_status;
  dnb_reg_pkg::status_t              next_status;
  bit                                status_pending;
  dnb_reg_pkg::events_t              ev_q                                             [$];
  dnb_reg_pkg::err_reports_t         rep_q                                            [$];
  bit                         [ 3:0] rep_extra_q                                      [$];
  bit                         [ 1:0] done_status_q                                    [$];
  bit                         [31:0] done_rdata_q                                     [$];
  bit                                random_on;
  int unsigned                       random_pct;  // percent of cycles with any event
  bit                                hist_on;
  longint unsigned                   hist_cyc                                         [$];
  int                                hist_inc                                         [$] [NUM_CNT];
  // Monitor
  int                                n_retrain;
  int                                n_link_error;
  int                                n_lane_clear;
  int                                n_go;
  dnb_reg_pkg::mbox_req_t            go_req                                           [$];
  bit                                in_flight;  // between mbox_go and the completion
  dnb_reg_pkg::mbox_req_t            flight_req;
  logic                              prev_retrain;
  logic                              prev_link_error;
  logic                              prev_lane_clear;
  logic                              prev_go;
  bit                         [ 1:0] sel_module_q;
  bit                         [ 6:0] sel_lane_q;
  longint unsigned                   cycles;

  function new(virtual dnb_regs_tb_lclk_if vif_i, dnb_regs_model model_i);
    vif = vif_i;
    model = model_i;
    cur_status = model.st;
    status_pending = 0;
    random_on = 0;
    random_pct = 30;
    hist_on = 0;
    n_retrain = 0;
    n_link_error = 0;
    n_lane_clear = 0;
    n_go = 0;
    in_flight = 0;
    prev_retrain = 0;
    prev_link_error = 0;
    prev_lane_clear = 0;
    prev_go = 0;
    sel_module_q = 0;
    sel_lane_q = 0;
    cycles = 0;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.status = cur_status;
    vif.events = '0;
    vif.margin_status = '0;
    vif.margin_events = '0;
    vif.err_reports = '0;
    vif.err_coincident = '0;
    vif.mbox_done = 1'b0;
    vif.mbox_rsp = dnb_reg_pkg::mbox_rsp_t'({$urandom, $urandom});
  endfunction

  task automatic start();
    fork
      forever begin
        @(negedge vif.clk);
        step();
      end
    join_none
  endtask

  // ----------------------------------------------------------------------------------------------
  // Test interface
  // ----------------------------------------------------------------------------------------------

  function void set_status(dnb_reg_pkg::status_t s);
    next_status = s;
    status_pending = 1;
  endfunction

  function void pulse(dnb_reg_pkg::events_t e);
    ev_q.push_back(e);
  endfunction

  // extra[s]: a second report of source group s in the same cycle (only with r[s].valid)
  function void report(dnb_reg_pkg::err_reports_t r, bit [3:0] extra = '0);
    rep_q.push_back(r);
    rep_extra_q.push_back(extra);
  endfunction

  function void complete(bit [1:0] status, bit [31:0] rdata);
    done_status_q.push_back(status);
    done_rdata_q.push_back(rdata);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  // Waits until every queued stimulus has been applied, then n more cycles.
  task automatic settle(int n = 6);
    while (status_pending || ev_q.size() != 0 || rep_q.size() != 0 ||
           done_status_q.size() != 0) begin
      @(negedge vif.clk);
    end
    wait_cycles(n);
  endtask

  function dnb_reg_pkg::events_t random_events();
    dnb_reg_pkg::events_t e = '0;
    e.adapter.flit_tx = 3'($urandom_range(0, 7));
    e.adapter.flit_rx = 3'($urandom_range(0, 7));
    e.adapter.crc_error = ($urandom_range(0, 3) == 0) ? 3'($urandom_range(0, 4)) : 3'd0;
    e.adapter.nak_tx = 1'($urandom);
    e.adapter.nak_rx = 1'($urandom);
    e.adapter.replay = 1'($urandom);
    e.adapter.escalation = ($urandom_range(0, 7) == 0);
    e.adapter.pm_entry = ($urandom_range(0, 7) == 0);
    e.adapter.pm_exit = ($urandom_range(0, 7) == 0);
    e.adapter.stale_msg = 1'($urandom);
    e.adapter.pm_abort = ($urandom_range(0, 7) == 0);
    e.adapter.pm_resend = ($urandom_range(0, 7) == 0);
    e.adapter.fec_corr_sym = ($urandom_range(0, 3) == 0) ? 3'($urandom_range(0, 4)) : 3'd0;
    e.adapter.fec_corr_flit = 1'($urandom);
    e.adapter.fec_uncorr = ($urandom_range(0, 7) == 0);
    e.phy.framing_error = 1'($urandom);
    e.phy.retrain = ($urandom_range(0, 7) == 0);
    e.phy.train_error = ($urandom_range(0, 7) == 0);
    e.phy.stale_msg = 1'($urandom);
    e.phy.partner_reset = ($urandom_range(0, 7) == 0);
    e.phy.module_failover = ($urandom_range(0, 7) == 0);
    e.sb.crc_drop = 1'($urandom);
    e.proto.id_drop = 1'($urandom);
    e.proto.msg_error = 1'($urandom);
    e.proto.credit_error = 1'($urandom);
    e.proto.slverr_wr = 1'($urandom);
    e.proto.slverr_rd = 1'($urandom);
    e.proto.axi_rule_error = 1'($urandom);
    e.proto.stream_drop = 1'($urandom);
    return e;
  endfunction

  // Counter increments of one event vector (as the chapter's counter table assigns events)
  static function void increments(dnb_reg_pkg::events_t e, ref int inc[NUM_CNT]);
    inc[0]  = int'(e.adapter.flit_tx);
    inc[1]  = int'(e.adapter.flit_rx);
    inc[2]  = int'(e.adapter.crc_error);
    inc[3]  = int'(e.adapter.nak_tx);
    inc[4]  = int'(e.adapter.nak_rx);
    inc[5]  = int'(e.adapter.replay);
    inc[6]  = int'(e.adapter.escalation);
    inc[7]  = int'(e.phy.framing_error);
    inc[8]  = int'(e.sb.crc_drop);
    inc[9]  = int'(e.phy.stale_msg) + int'(e.adapter.stale_msg);
    inc[10] = int'(e.proto.id_drop);
    inc[11] = int'(e.proto.msg_error);
    inc[12] = int'(e.proto.credit_error);
    inc[13] = int'(e.phy.retrain);
    inc[14] = int'(e.proto.slverr_wr) + int'(e.proto.slverr_rd);
    inc[15] = int'(e.proto.axi_rule_error);
    inc[16] = int'(e.proto.stream_drop);
    inc[17] = int'(e.adapter.pm_abort);
    inc[18] = int'(e.adapter.pm_resend);
    inc[19] = 0;  // index 19 counts no event in this release
    inc[20] = int'(e.phy.partner_reset);
    inc[21] = int'(e.adapter.fec_corr_sym);
    inc[22] = int'(e.adapter.fec_corr_flit);
    inc[23] = int'(e.adapter.fec_uncorr);
    inc[24] = int'(e.phy.module_failover);
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Per-cycle work
  // ----------------------------------------------------------------------------------------------

  function void monitor();
    logic rt = vif.ctrl.link.retrain_req;
    logic le = vif.ctrl.link.link_error_req;
    logic lc = vif.ctrl.lane.err_clear;
    logic go = vif.mbox_go;
    if (vif.rst_n !== 1'b1) begin
      prev_retrain = 0;
      prev_link_error = 0;
      prev_lane_clear = 0;
      prev_go = 0;
      in_flight = 0;
      return;
    end
    if (rt === 1'b1 && prev_retrain !== 1'b1) n_retrain++;
    if (le === 1'b1 && prev_link_error !== 1'b1) n_link_error++;
    if (lc === 1'b1 && prev_lane_clear !== 1'b1) n_lane_clear++;
    dnb_regs_log::check(!(rt === 1'b1 && prev_retrain === 1'b1),
                        "ctrl.link.retrain_req high for more than one lclk cycle");
    dnb_regs_log::check(!(le === 1'b1 && prev_link_error === 1'b1),
                        "ctrl.link.link_error_req high for more than one lclk cycle");
    dnb_regs_log::check(!(lc === 1'b1 && prev_lane_clear === 1'b1),
                        "ctrl.lane.err_clear high for more than one lclk cycle");
    dnb_regs_log::check(!(go === 1'b1 && prev_go === 1'b1),
                        "mbox_go high for more than one lclk cycle");
    if (go === 1'b1 && prev_go !== 1'b1) begin
      n_go++;
      go_req.push_back(vif.mbox_req);
      dnb_regs_log::check(!in_flight, "mbox_go while a mailbox access is in flight");
      in_flight  = 1;
      flight_req = vif.mbox_req;
    end else if (in_flight) begin
      dnb_regs_log::check(
          vif.mbox_req === flight_req, $sformatf(
          "mbox_req changed while the access is in flight: %h, was %h", vif.mbox_req, flight_req));
    end
    prev_retrain = rt;
    prev_link_error = le;
    prev_lane_clear = lc;
    prev_go = go;
  endfunction

  function void step();
    dnb_reg_pkg::events_t e = '0;
    dnb_reg_pkg::err_reports_t r = '0;
    bit [3:0] rx = '0;
    bit done = 0;
    bit [1:0] dst = 0;
    bit [31:0] drd = $urandom;
    bit run = (vif.rst_n === 1'b1);
    int inc[NUM_CNT];
    cycles++;
    monitor();
    if (run && status_pending) begin
      cur_status = next_status;
      status_pending = 0;
      model.apply_status(cur_status);
    end
    // Logical PHY model: the counter of the lane selected in the previous cycle
    cur_status.phy.lane_err_count = model.lane_tab[sel_module_q][sel_lane_q];
    sel_module_q = vif.ctrl.lane.sel_module;
    sel_lane_q = vif.ctrl.lane.sel_lane;
    if (run) begin
      if (ev_q.size() != 0) begin
        e = ev_q.pop_front();
      end else if (random_on && $urandom_range(0, 99) < random_pct) begin
        e = random_events();
      end
      if (rep_q.size() != 0) begin
        r  = rep_q.pop_front();
        rx = rep_extra_q.pop_front();
      end
      if (done_status_q.size() != 0) begin
        done = 1;
        dst  = done_status_q.pop_front();
        drd  = done_rdata_q.pop_front();
      end
      model.apply_events(e);
      model.apply_reports(r, rx, vif.lcyc);
      if (done) begin
        dnb_regs_log::check(in_flight, "testbench: mailbox completion without an access");
        in_flight = 0;
        model.mbox_complete(dst, drd);
      end
      if (hist_on) begin
        increments(e, inc);
        hist_cyc.push_back(vif.lcyc);
        hist_inc.push_back(inc);
      end
    end
    vif.status = cur_status;
    vif.events = e;
    vif.err_reports = r;
    vif.err_coincident = rx;
    vif.mbox_done = done;
    vif.mbox_rsp.status = dnb_reg_pkg::mbox_status_e'(dst);
    vif.mbox_rsp.rdata = drd;
  endfunction
endclass
