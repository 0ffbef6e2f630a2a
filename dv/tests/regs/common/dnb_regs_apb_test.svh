// dnb_regs_apb_test: unit test of the register block over APB (and the remote host), every
// expected value from the reference model dnb_regs_model. Sections, in order:
//   reset values of every mapped register, ctrl and irq after reset (the status registers read
//   against the register map's reset values, with the units' reset status on the input);
//   RW registers: all-ones and all-zeros, then random writes with random strobes, read back;
//   RO registers refuse writes with PSLVERR and keep their value; W1S and W1C writes without
//   strobes do nothing; PSLVERR (PRDATA 0) on unmapped holes, misaligned addresses and
//   PADDR[15:12] not zero, with no effect;
//   effective ctrl values: timers with TEST_TIMERS 0 and 1, LINK_CFG clipping, PM_REQ, presets,
//   weights, lane select; LINK_CMD and CNT_CTRL.CLEAR_LANE one-cycle pulses;
//   status fields from the status input; LANE_ERR of the selected lane;
//   counters under random events, CNT_CTRL.CLEAR idle and while counting, CRC threshold;
//   first-error capture (code, source, context, time, state, MORE, re-arm);
//   interrupts: every cause, W1C, IRQ_SET, IRQ_ENABLE, IRQ_PENDING, the irq level and its fall;
//   margin region: command pulses, control fields and test-length timers, status words, events
//   into MARGIN_DONE, LINK_HEALTH, counters 28 to 31 and the AUTO_RETRAIN retrain request;
//   mailbox: mbox_go and its request, BUSY refusals, completion, status, data, interrupts;
//   remote host: the same rules, the mailbox range refused, accesses interleaved with APB, atomic
//   32-bit reads across hosts;
//   an lclk reset during an APB access (PSLVERR, PRDATA 0, registers reset) and a pclk reset
//   alone (registers kept, irq low while the crossing is reset).
class dnb_regs_apb_test;

  virtual dnb_regs_tb_apb_if        pif;
  virtual dnb_regs_tb_lclk_if       lif;
  dnb_regs_model                    model;
  dnb_regs_apb_master               apb;
  dnb_regs_remote_host              rem;
  dnb_regs_unit_agent               agent;
  bit                               rf;
  string                            phase;
  // Spec error codes (table "Error codes")
  bit                         [7:0] codes [$];

  function new(virtual dnb_regs_tb_apb_if pif_i, virtual dnb_regs_tb_lclk_if lif_i,
               virtual dnb_reg_if rif_i, bit rf_i);
    pif = pif_i;
    lif = lif_i;
    rf = rf_i;
    model = new(rf);
    apb = new(pif, lif);
    rem = new(rif_i, lif);
    agent = new(lif, model);
    apb.idle();
    rem.idle();
    for (int unsigned c = 'h10; c <= 'h16; c++) codes.push_back(8'(c));
    for (int unsigned c = 'h20; c <= 'h24; c++) codes.push_back(8'(c));
    for (int unsigned c = 'h30; c <= 'h3B; c++) codes.push_back(8'(c));
    for (int unsigned c = 'h50; c <= 'h56; c++) codes.push_back(8'(c));
    for (int unsigned c = 'h60; c <= 'h67; c++) codes.push_back(8'(c));
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Access helpers
  // ----------------------------------------------------------------------------------------------

  // One access by APB (remote = 0) or the remote host, checked against the model: the error
  // response, PRDATA 0 on a refused APB read, the read value; an accepted write updates the model.
  task automatic acc(input bit remote, input bit write, input bit [15:0] a, input bit [31:0] d,
                     input bit [3:0] s, output bit [31:0] rdata, output bit err);
    bit exp_err;
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    bit [31:0] lo;
    bit [31:0] hi;
    string host = remote ? "remote" : "APB";
    string what;
    exp_err = model.refused(a, write, d, s, remote);
    if (remote) begin
      rem.access(write, a, d, s, rdata, err, t0, t1, ok);
    end else begin
      apb.access(write, a, d, s, rdata, err, t0, t1, ok);
    end
    what = write ? $sformatf("%s write 0x%04h (%s) data 0x%08h strb %04b", host, a, model.name(a),
                             d, s) : $sformatf("%s read 0x%04h (%s)", host, a, model.name(a));
    if (!dnb_regs_log::pass(ok, $sformatf("%s: %s: no completion", phase, what))) begin
      return;
    end
    if (!dnb_regs_log::pass(
            err == exp_err,
            $sformatf(
                "%s: %s: error response %0d, expected %0d", phase, what, err, exp_err)
        )) begin
      return;
    end
    if (!write && err && !remote) begin
      dnb_regs_log::check(rdata == 0, $sformatf(
                          "%s: %s: PRDATA 0x%08h with PSLVERR, expected 0", phase, what, rdata));
    end
    if (!write && !err) begin
      model.exp_read(a, t0, t1, lo, hi);
      if (lo == hi) begin
        dnb_regs_log::check(rdata == lo, $sformatf(
                            "%s: %s: read 0x%08h, expected 0x%08h", phase, what, rdata, lo));
      end else begin
        dnb_regs_log::check(
            rdata >= lo && rdata <= hi, $sformatf(
            "%s: %s: read 0x%08h, expected within [0x%08h, 0x%08h]", phase, what, rdata, lo, hi));
      end
    end
    if (write && !err) begin
      model.write(a, d, s);
    end
  endtask

  task automatic rd(bit [15:0] a, bit remote = 0);
    bit [31:0] v;
    bit e;
    acc(remote, 0, a, 0, 0, v, e);
  endtask

  task automatic wr(bit [15:0] a, bit [31:0] d, bit [3:0] s = 4'hF, bit remote = 0);
    bit [31:0] v;
    bit e;
    acc(remote, 1, a, d, s, v, e);
  endtask

  // Reads every mapped register (by APB, or by the remote host outside the mailbox range).
  task automatic check_all(bit remote = 0);
    foreach (model.addrs[i]) begin
      rd(model.addrs[i], remote);
    end
  endtask

  task automatic check_field(string field, longint unsigned got, longint unsigned exp);
    dnb_regs_log::check(got == exp, $sformatf(
                        "%s: ctrl.%s = 0x%0h, expected 0x%0h", phase, field, got, exp));
  endtask

  // Compares the ctrl record with the model's effective values (pulse fields excluded).
  task automatic check_ctrl();
    dnb_reg_pkg::ctrl_t g;
    dnb_reg_pkg::ctrl_t e;
    agent.wait_cycles(6);
    g = lif.ctrl;
    e = model.exp_ctrl();
    check_field("link.link_en", 64'(g.link.link_en), 64'(e.link.link_en));
    check_field("link.pm_req", 64'(g.link.pm_req), 64'(e.link.pm_req));
    check_field("link.loopback", 64'(g.link.loopback), 64'(e.link.loopback));
    check_field("link.format_mask", 64'(g.link.format_mask), 64'(e.link.format_mask));
    check_field("link.max_rate", 64'(g.link.max_rate), 64'(e.link.max_rate));
    check_field("link.max_modules", 64'(g.link.max_modules), 64'(e.link.max_modules));
    check_field("link.max_width", 64'(g.link.max_width), 64'(e.link.max_width));
    check_field("link.local_stack_id", 64'(g.link.local_stack_id), 64'(e.link.local_stack_id));
    check_field("ltsm.sbinit_timeout", 64'(g.ltsm.sbinit_timeout), 64'(e.ltsm.sbinit_timeout));
    check_field("ltsm.mbinit_timeout", 64'(g.ltsm.mbinit_timeout), 64'(e.ltsm.mbinit_timeout));
    check_field("ltsm.mbtrain_timeout", 64'(g.ltsm.mbtrain_timeout), 64'(e.ltsm.mbtrain_timeout));
    check_field("ltsm.linkinit_timeout", 64'(g.ltsm.linkinit_timeout),
                64'(e.ltsm.linkinit_timeout));
    check_field("ltsm.resend_timeout", 64'(g.ltsm.resend_timeout), 64'(e.ltsm.resend_timeout));
    check_field("ltsm.resend_limit", 64'(g.ltsm.resend_limit), 64'(e.ltsm.resend_limit));
    check_field("ltsm.pll_relock", 64'(g.ltsm.pll_relock), 64'(e.ltsm.pll_relock));
    check_field("ltsm.compare_length", 64'(g.ltsm.compare_length), 64'(e.ltsm.compare_length));
    check_field("ltsm.lane_err_limit", 64'(g.ltsm.lane_err_limit), 64'(e.ltsm.lane_err_limit));
    for (int m = 0; m < 4; m++) begin
      for (int r = 0; r < 3; r++) begin
        check_field($sformatf("eq.tx_preset[%0d][%0d]", m, r), 64'(g.eq.tx_preset[m][r]),
                    64'(e.eq.tx_preset[m][r]));
        check_field($sformatf("eq.rx_preset[%0d][%0d]", m, r), 64'(g.eq.rx_preset[m][r]),
                    64'(e.eq.rx_preset[m][r]));
      end
    end
    check_field("lane.sel_module", 64'(g.lane.sel_module), 64'(e.lane.sel_module));
    check_field("lane.sel_lane", 64'(g.lane.sel_lane), 64'(e.lane.sel_lane));
    check_field("adapter.ack_interval", 64'(g.adapter.ack_interval), 64'(e.adapter.ack_interval));
    check_field("adapter.nak_timer", 64'(g.adapter.nak_timer), 64'(e.adapter.nak_timer));
    check_field("adapter.replay_timer", 64'(g.adapter.replay_timer), 64'(e.adapter.replay_timer));
    check_field("adapter.escalation_limit", 64'(g.adapter.escalation_limit),
                64'(e.adapter.escalation_limit));
    check_field("adapter.lsm_timeout", 64'(g.adapter.lsm_timeout), 64'(e.adapter.lsm_timeout));
    check_field("adapter.fec_req", 64'(g.adapter.fec_req), 64'(e.adapter.fec_req));
    for (int k = 0; k < 4; k++) begin
      check_field($sformatf("proto.weight[%0d]", k), 64'(g.proto.weight[k]),
                  64'(e.proto.weight[k]));
    end
    check_field("proto.partial_flit_timeout", 64'(g.proto.partial_flit_timeout),
                64'(e.proto.partial_flit_timeout));
    check_field("proto.credit_return_timer", 64'(g.proto.credit_return_timer),
                64'(e.proto.credit_return_timer));
    check_field("proto.credit_return_threshold", 64'(g.proto.credit_return_threshold),
                64'(e.proto.credit_return_threshold));
    check_field("sb.remote_timeout", 64'(g.sb.remote_timeout), 64'(e.sb.remote_timeout));
  endtask

  // Command pulses seen on ctrl against the commands written.
  task automatic check_pulses();
    agent.wait_cycles(8);
    dnb_regs_log::check(agent.n_retrain == model.exp_retrain, $sformatf(
                        "%s: %0d ctrl.link.retrain_req pulses, expected %0d (LINK_CMD.RETRAIN)",
                        phase,
                        agent.n_retrain,
                        model.exp_retrain
                        ));
    dnb_regs_log::check(agent.n_link_error == model.exp_link_error, $sformatf(
                        "%s: %0d ctrl.link.link_error_req pulses, expected %0d (LINK_ERROR)",
                        phase,
                        agent.n_link_error,
                        model.exp_link_error
                        ));
    dnb_regs_log::check(agent.n_lane_clear == model.exp_lane_clear, $sformatf(
                        "%s: %0d ctrl.lane.err_clear pulses, expected %0d (CNT_CTRL.CLEAR_LANE)",
                        phase,
                        agent.n_lane_clear,
                        model.exp_lane_clear
                        ));
    dnb_regs_log::check(agent.n_go == model.mbox_starts, $sformatf(
                        "%s: %0d mbox_go pulses, expected %0d (MBOX_CMD accepted)",
                        phase,
                        agent.n_go,
                        model.mbox_starts
                        ));
  endtask

  // The irq output against the model, once the level has had time to cross.
  task automatic check_irq_pin(string where = "");
    repeat (6) @(negedge pif.pclk);
    dnb_regs_log::check(pif.irq === model.irq_level(), $sformatf(
                        "%s%s: irq %b, expected %b (IRQ_STATUS 0x%03h, IRQ_ENABLE 0x%03h)",
                        phase,
                        where,
                        pif.irq,
                        model.irq_level(),
                        model.irq_status,
                        model.rw[16'h0604][15:0]
                        ));
  endtask

  function bit [3:0] rand_strb();
    return ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  function bit [31:0] rand_data();
    case ($urandom_range(
        0, 5
    ))
      0: return 32'hFFFF_FFFF;
      1: return 32'h0;
      2: return 32'h1 << $urandom_range(0, 31);
      default: return $urandom;
    endcase
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Resets
  // ----------------------------------------------------------------------------------------------

  task automatic wait_out_of_reset();
    int n = 0;
    while (!(pif.p_rst_n === 1'b1 && pif.px_rst_n === 1'b1 && lif.rst_n === 1'b1 &&
             lif.lx_rst_n === 1'b1) && n < 1000) begin
      @(negedge pif.pclk);
      n++;
    end
    repeat (10) @(negedge pif.pclk);
  endtask

  task automatic power_up();
    pif.p_rst_pin = 1'b0;
    lif.l_rst_pin = 1'b0;
    repeat (12) @(negedge pif.pclk);
    // The resets may be released in any order (chapter "Clocks, resets and crossings").
    if ($urandom_range(0, 1) == 0) begin
      pif.p_rst_pin = 1'b1;
      repeat ($urandom_range(0, 6)) @(negedge pif.pclk);
      lif.l_rst_pin = 1'b1;
    end else begin
      lif.l_rst_pin = 1'b1;
      repeat ($urandom_range(0, 6)) @(negedge pif.pclk);
      pif.p_rst_pin = 1'b1;
    end
    wait_out_of_reset();
  endtask

  // ----------------------------------------------------------------------------------------------
  // Sections
  // ----------------------------------------------------------------------------------------------

  // Reads one register by APB and compares it with its reset value of the register map (not the
  // value the model derives from the status input).
  task automatic check_reset_value(bit [15:0] a);
    bit [31:0] v;
    bit e;
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    string reg_name;
    reg_name = model.name(a);
    apb.access(0, a, 0, 0, v, e, t0, t1, ok);
    dnb_regs_log::check(ok && !e && v == model.map[a].rst, $sformatf(
                        "%s: %s read 0x%08h (PSLVERR %0d), reset value 0x%08h",
                        phase,
                        reg_name,
                        v,
                        e,
                        model.map[a].rst
                        ));
  endtask

  task automatic t_reset_values();
    phase = "reset values";
    dnb_regs_log::info("=== reset values ===");
    // The status registers, before the bench drives any status but the units' reset values
    for (int unsigned a = 'h300; a <= 'h32C; a += 4) begin
      if (model.is_mapped(16'(a))) check_reset_value(16'(a));
    end
    check_reset_value(16'h0A00);
    check_reset_value(16'h0A04);
    check_all();
    check_ctrl();
    check_irq_pin();
    check_pulses();
  endtask

  task automatic t_rw();
    bit [15:0] q[$];
    phase = "RW";
    dnb_regs_log::info("=== RW registers ===");
    model.addrs_of(ACC_RW, q);
    foreach (q[i]) begin
      wr(q[i], 32'hFFFF_FFFF);
      rd(q[i]);
      wr(q[i], 32'h0);
      rd(q[i]);
      wr(q[i], $urandom, 4'h0);  // no strobes: no change
      rd(q[i]);
    end
    repeat (160) begin
      bit [15:0] a = q[$urandom_range(0, unsigned'(q.size()-1))];
      wr(a, rand_data(), 4'($urandom));
      rd(a);
    end
    check_all();
    check_ctrl();
    check_irq_pin();
  endtask

  task automatic t_ro_and_holes();
    bit [15:0] q[$];
    bit [15:0] holes[$];
    bit [15:0] fixed[$] = '{
        16'h028,
        16'h03C,
        16'h058,
        16'h078,
        16'h080,
        16'h0FC,
        16'h120,
        16'h13C,
        16'h154,
        16'h15C,
        16'h16C,
        16'h17C,
        16'h184,
        16'h1BC,
        16'h1C4,
        16'h210,
        16'h2FC,
        16'h338,
        16'h3FC,
        16'h488,
        16'h4FC,
        16'h51C,
        16'h5FC,
        16'h610,
        16'h6FC,
        16'h714,
        16'h7FC,
        16'h80C,
        16'h8FC,
        16'h928,
        16'h93C,
        16'h944,
        16'h9FC,
        16'hA0C,
        16'hA3C,
        16'hFFC
    };
    phase = "RO writes";
    dnb_regs_log::info("=== RO writes, unmapped, misaligned ===");
    model.addrs_of(ACC_RO, q);
    foreach (q[i]) begin
      wr(q[i], rand_data(), 4'($urandom));
      rd(q[i]);
    end
    // W1S and W1C without strobes
    model.addrs_of(ACC_W1S, q);
    foreach (q[i]) wr(q[i], 32'hFFFF_FFFF, 4'h0);
    model.addrs_of(ACC_W1C, q);
    foreach (q[i]) wr(q[i], 32'hFFFF_FFFF, 4'h0);
    check_pulses();
    phase = "unmapped";
    for (int unsigned a = 0; a < 'h1000; a += 4) begin
      if (!model.is_mapped(16'(a))) holes.push_back(16'(a));
    end
    // Absent per-module slots are unmapped (RF-control: modules 1 to 3)
    for (int m = model.nm; m < 4; m++) begin
      fixed.push_back(16'('h200 + 4 * unsigned'(m)));
      fixed.push_back(16'('h310 + 4 * unsigned'(m)));
    end
    repeat (60) fixed.push_back(holes[$urandom_range(0, unsigned'(holes.size()-1))]);
    foreach (fixed[i]) begin
      dnb_regs_log::check(!model.is_mapped(fixed[i]), "testbench: hole list holds a register");
      rd(fixed[i]);
      wr(fixed[i], $urandom, 4'hF);
    end
    phase = "misaligned";
    repeat (30) begin
      bit [15:0] a = model.addrs[$urandom_range(0, unsigned'(model.addrs.size()-1))];
      a = a + 16'($urandom_range(1, 3));
      rd(a);
      wr(a, 32'hFFFF_FFFF, 4'hF);
    end
    phase = "PADDR[15:12] not zero";
    repeat (30) begin
      bit [15:0] a = model.addrs[$urandom_range(0, unsigned'(model.addrs.size()-1))];
      a[15:12] = 4'($urandom_range(1, 15));
      rd(a);
      wr(a, 32'hFFFF_FFFF, 4'hF);
    end
    // Aliases of command registers must not act
    wr(16'h1044, 32'h3);
    wr(16'h8608, IRQ_ALL);
    wr(16'h3054, 32'h3);
    phase = "after refused accesses";
    check_all();
    check_pulses();
    check_irq_pin();
  endtask

  task automatic t_ctrl();
    bit [31:0] d;
    phase = "ctrl timers";
    dnb_regs_log::info("=== effective ctrl values ===");
    for (int it = 0; it < 3; it++) begin
      foreach (model.tmr_addrs[i]) begin
        wr(model.tmr_addrs[i], ($urandom_range(0, 7) == 0) ? 32'h0 : $urandom);
      end
      wr(16'h0040, $urandom & ~32'h2);  // TEST_TIMERS = 0
      check_ctrl();
      wr(16'h0040, $urandom | 32'h2);  // TEST_TIMERS = 1
      check_ctrl();
      foreach (model.tmr_addrs[i]) rd(model.tmr_addrs[i]);
      // Writes while TEST_TIMERS is 1 are stored and read back; ctrl keeps the test values
      repeat (4) begin
        wr(model.tmr_addrs[$urandom_range(0, unsigned'(model.tmr_addrs.size()-1))], $urandom,
           rand_strb());
      end
      check_ctrl();
      foreach (model.tmr_addrs[i]) rd(model.tmr_addrs[i]);
      wr(16'h0040, $urandom & ~32'h2);
      check_ctrl();
    end
    phase = "ctrl LINK_CFG";
    for (int v = 0; v < 8; v++) begin
      d = $urandom;
      d[10:8] = 3'(unsigned'(v));  // MAX_MODULES
      wr(16'h0048, d);
      check_ctrl();
    end
    for (int v = 0; v < 4; v++) begin
      d = $urandom;
      d[5:4] = 2'(unsigned'(v));  // MAX_RATE
      d[13:12] = 2'(unsigned'(v));  // MAX_WIDTH
      wr(16'h0048, d);
      check_ctrl();
    end
    for (int v = 0; v < 8; v++) begin
      d = $urandom;
      d[2:0] = 3'(unsigned'(v));  // FORMAT_MASK
      wr(16'h0048, d);
      check_ctrl();
    end
    repeat (12) begin
      wr(16'h0048, $urandom, rand_strb());
      check_ctrl();
    end
    phase = "ctrl LINK_CTRL";
    for (int v = 0; v < 4; v++) begin
      d = $urandom;
      d[5:4] = 2'(unsigned'(v));  // PM_REQ
      wr(16'h0040, d);
      check_ctrl();
    end
    phase = "ctrl presets weights lane";
    repeat (6) begin
      for (int m = 0; m < model.nm; m++) wr(16'('h200 + 4 * unsigned'(m)), $urandom, rand_strb());
      d = $urandom;
      if ($urandom_range(0, 1) != 0) d[8*$urandom_range(0, 3)+:8] = 8'h0;
      wr(16'h01C0, d, rand_strb());
      wr(16'h0480, $urandom, rand_strb());
      wr(16'h004C, $urandom, rand_strb());
      check_ctrl();
    end
  endtask

  task automatic t_link_cmd();
    phase = "LINK_CMD and CNT_CTRL pulses";
    dnb_regs_log::info("=== command pulses ===");
    repeat (30) begin
      bit [15:0] a = ($urandom_range(0, 1) != 0) ? 16'h0044 : 16'h0054;
      wr(a, $urandom, 4'($urandom));
      rd(a);
      check_pulses();
    end
  endtask

  function dnb_reg_pkg::status_t rand_status();
    bit [$bits(dnb_reg_pkg::status_t)-1:0] v;
    dnb_reg_pkg::status_t s;
    foreach (v[i]) v[i] = 1'($urandom);
    s = v;
    // Slots of modules the configuration lacks stay 0 (the chapter defines no value for them)
    for (int m = model.nm; m < 4; m++) begin
      s.phy.repaired[m] = 0;
      s.phy.reversed[m] = 0;
      s.phy.module_mask[m] = 0;
      for (int k = 0; k < 4; k++) s.phy.repair_map[m][k] = '0;
    end
    return s;
  endfunction

  function dnb_reg_pkg::status_t quiet_status();
    dnb_reg_pkg::status_t s = rand_status();
    s.adapter.link_up = 0;
    s.adapter.width_mismatch = 0;
    return s;
  endfunction

  task automatic read_status_regs();
    for (int unsigned a = 'h300; a <= 'h32C; a += 4) begin
      if (model.is_mapped(16'(a))) rd(16'(a));
    end
    rd(16'h0A00);
    rd(16'h0A04);
    rd(16'h0600);
    rd(16'h060C);
  endtask

  task automatic t_status();
    phase = "status";
    dnb_regs_log::info("=== status fields ===");
    wr(16'h0604, $urandom);
    repeat (24) begin
      agent.set_status(rand_status());
      agent.settle();
      read_status_regs();
      if ($urandom_range(0, 2) == 0) wr(16'h0600, $urandom, rand_strb());
    end
    check_irq_pin();
    agent.set_status(quiet_status());
    agent.settle();
    read_status_regs();
    wr(16'h0600, IRQ_ALL);
    check_irq_pin();
  endtask

  task automatic t_lane_err();
    phase = "LANE_ERR";
    dnb_regs_log::info("=== per-lane error counter read ===");
    for (int m = 0; m < 4; m++) begin
      for (int l = 0; l < 128; l++) model.lane_tab[m][l] = 16'($urandom_range(1, 65535));
    end
    repeat (40) begin
      bit [31:0] d = $urandom;
      if ($urandom_range(0, 2) != 0) begin
        d[9:8] = 2'($urandom_range(0, unsigned'(model.nm - 1)));
        d[6:0] = 7'($urandom_range(0, unsigned'(model.lanes + model.spares - 1)));
      end else if ($urandom_range(0, 1) != 0) begin
        d[6:0] =
            7'(unsigned'(model.lanes + model.spares - 1 + int'($urandom_range(0, 1))));  // edge
      end
      wr(16'h0480, d);
      rd(16'h0484);
    end
    check_ctrl();
  endtask

  task automatic t_counters();
    bit [31:0] v;
    bit e;
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    dnb_reg_pkg::events_t ev;
    phase = "counters";
    dnb_regs_log::info("=== link counters ===");
    wr(16'h0050, $urandom_range(30, 300));
    wr(16'h0600, IRQ_ALL);
    wr(16'h0604, $urandom);
    agent.random_pct = 50;
    agent.random_on  = 1;
    agent.wait_cycles(3000);
    agent.random_on = 0;
    agent.settle();
    check_all();
    check_irq_pin();
    // Clear while idle
    phase = "counters clear";
    wr(16'h0054, 32'h1, 4'h1);
    for (int i = 0; i < NUM_CNT; i++) rd(16'('h400 + 4 * unsigned'(i)));
    // CRC threshold: directed steps (prev < threshold <= current)
    phase = "CRC threshold";
    wr(16'h0600, IRQ_ALL);
    wr(16'h0050, 12);
    ev = '0;
    ev.adapter.crc_error = 3;
    repeat (3) agent.pulse(ev);  // 3, 6, 9
    agent.settle();
    rd(16'h0408);
    rd(16'h0600);
    agent.pulse(ev);  // 12: reaches the threshold
    agent.settle();
    rd(16'h0408);
    rd(16'h0600);
    wr(16'h0600, 32'h10);
    agent.pulse(ev);  // 15: already above, no new step
    agent.settle();
    rd(16'h0600);
    // Threshold written at or below the count: no interrupt (only a step of the counter sets it)
    wr(16'h0050, 5);
    rd(16'h0600);
    wr(16'h0050, 20);
    ev.adapter.crc_error = 4;
    agent.pulse(ev);  // 19
    agent.settle();
    rd(16'h0600);
    ev.adapter.crc_error = 1;
    agent.pulse(ev);  // 20: exactly the threshold
    agent.settle();
    rd(16'h0600);
    // Threshold 0 disables
    wr(16'h0600, 32'h10);
    wr(16'h0054, 32'h1, 4'h1);
    wr(16'h0050, 0);
    ev.adapter.crc_error = 4;
    repeat (5) agent.pulse(ev);
    agent.settle();
    rd(16'h0408);
    rd(16'h0600);
    // Clear while counting: the count after the clear lies between the events after the access
    // and the events after its start
    phase = "counters clear while counting";
    agent.hist_cyc.delete();
    agent.hist_inc.delete();
    agent.hist_on   = 1;
    agent.random_on = 1;
    agent.wait_cycles(200);
    apb.access(1, 16'h0054, 32'h1, 4'h1, v, e, t0, t1, ok);
    dnb_regs_log::check(ok && !e, $sformatf(
                        "%s: CNT_CTRL write failed (ok %0d err %0d)", phase, ok, e));
    agent.wait_cycles(200);
    agent.random_on = 0;
    agent.settle();
    agent.hist_on = 0;
    for (int i = 0; i < NUM_CNT; i++) begin
      longint unsigned lo = 0;
      longint unsigned hi = 0;
      bit [31:0] got;
      longint unsigned ta;
      longint unsigned tb;
      foreach (agent.hist_cyc[k]) begin
        if (agent.hist_cyc[k] > t1) lo += 64'(unsigned'(agent.hist_inc[k][i]));
        if (agent.hist_cyc[k] >= t0) hi += 64'(unsigned'(agent.hist_inc[k][i]));
      end
      apb.access(0, 16'('h400 + 4 * unsigned'(i)), 0, 0, got, e, ta, tb, ok);
      dnb_regs_log::check(
          ok && !e && 64'(got) >= lo && 64'(got) <= hi, $sformatf(
          "%s: %s = %0d, expected within [%0d, %0d]", phase, model.cnt_name(i), got, lo, hi));
      model.cnt[i] = 64'(got);
    end
    phase = "counters";
    wr(16'h0054, 32'h1, 4'h1);
    check_all();
    wr(16'h0600, IRQ_ALL);
    check_irq_pin();
  endtask

  function dnb_reg_pkg::err_reports_t rand_reports(int unsigned nsrc);
    dnb_reg_pkg::err_reports_t r = '0;
    int unsigned picked = 0;
    while (picked < nsrc) begin
      int unsigned s = $urandom_range(0, 3);
      if (!r[s].valid) begin
        r[s].valid = 1;
        r[s].code = dnb_reg_pkg::err_code_e'(codes[$urandom_range(0, unsigned'(codes.size()-1))]);
        r[s].err_context = $urandom;
        // Further errors merged into the report: mostly none, sometimes a few, rarely up to 255.
        case ($urandom_range(
            0, 7
        ))
          0, 1: r[s].more = dnb_reg_pkg::ERR_MORE_W'($urandom_range(1, 3));
          2: r[s].more = dnb_reg_pkg::ERR_MORE_W'($urandom_range(4, 255));
          default: r[s].more = '0;
        endcase
        picked++;
      end
    end
    return r;
  endfunction

  task automatic read_ferr();
    for (int unsigned a = 'h500; a <= 'h518; a += 4) rd(16'(a));
    rd(16'h0600);
  endtask

  task automatic t_ferr();
    phase = "first error";
    dnb_regs_log::info("=== first-error capture ===");
    agent.set_status(quiet_status());
    agent.settle();
    wr(16'h0500, 32'h3);
    wr(16'h0600, IRQ_ALL);
    read_ferr();
    for (int it = 0; it < 16; it++) begin
      // The first report (one to four sources in one cycle: the lowest source is captured)
      agent.report(rand_reports($urandom_range(1, 4)), 4'($urandom));
      agent.settle();
      read_ferr();
      // Later reports only set MORE and count
      if ($urandom_range(0, 2) != 0) begin
        agent.report(rand_reports($urandom_range(1, 4)), 4'($urandom));
        agent.settle();
        read_ferr();
      end
      // The captured state does not follow later status changes
      agent.set_status(quiet_status());
      agent.settle();
      rd(16'h0514);
      case ($urandom_range(
          0, 3
      ))
        0: wr(16'h0500, 32'h2);  // MORE only
        1: wr(16'h0500, 32'h1);  // re-arm
        2: wr(16'h0500, $urandom, 4'($urandom));
        default: wr(16'h0500, 32'h3);
      endcase
      read_ferr();
      if (model.ferr_valid && $urandom_range(0, 1) != 0) begin
        wr(16'h0500, 32'h1);
        read_ferr();
      end
      if ($urandom_range(0, 1) != 0) wr(16'h0600, 32'h400);
    end
    wr(16'h0500, 32'h3);
    wr(16'h0600, IRQ_ALL);
  endtask

  // Produces interrupt cause b by its source (table "Interrupt causes").
  task automatic trigger(int b);
    dnb_reg_pkg::events_t ev = '0;
    dnb_reg_pkg::status_t s = model.st;
    case (b)
      0, 1: begin
        s.adapter.link_up = (b == 1);
        agent.set_status(s);
        agent.settle();
        s.adapter.link_up = (b == 0);
        agent.set_status(s);
      end
      11: begin
        s.adapter.width_mismatch = 0;
        agent.set_status(s);
        agent.settle();
        s.adapter.width_mismatch = 1;
        agent.set_status(s);
      end
      2: ev.phy.train_error = 1;
      3: ev.phy.retrain = 1;
      5: ev.adapter.escalation = 1;
      8: ev.adapter.pm_entry = 1;
      9: ev.adapter.pm_exit = 1;
      15: ev.phy.module_failover = 1;
      4: begin
        wr(16'h0054, 32'h1, 4'h1);
        wr(16'h0050, 5);
        ev.adapter.crc_error = 4;
        agent.pulse(ev);  // 4: below the threshold
        agent.pulse(ev);  // 8: the step across it
      end
      6, 7: begin
        wr(16'h0708, 32'h1, 4'h1);
        agent.wait_cycles(4);
        agent.complete((b == 7) ? 2'($urandom_range(1, 3)) : 2'd0, $urandom);
      end
      10: begin
        wr(16'h0500, 32'h1);
        agent.report(rand_reports(1));
      end
      12: begin
        wr(16'h0054, 32'h1, 4'h1);
        wr(16'h0808, 5);
        ev.adapter.fec_corr_sym = 3;
        agent.pulse(ev);  // 3: below the threshold
        agent.pulse(ev);  // 6: the step across it
      end
      default: ;
    endcase
    if (b inside {2, 3, 5, 8, 9, 15}) agent.pulse(ev);
    agent.settle();
  endtask

  task automatic t_irq();
    int order[$];
    bit [31:0] v;
    bit e;
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    phase = "interrupts";
    dnb_regs_log::info("=== interrupts ===");
    agent.set_status(quiet_status());
    agent.settle();
    wr(16'h0600, IRQ_ALL);
    wr(16'h0604, 0);
    check_irq_pin(" (all clear)");
    for (int b = 0; b < 13; b++) order.push_back(b);
    order.push_back(15);  // MODULE_FAILOVER (13 and 14 are driven by the margin region test)
    order.shuffle();
    foreach (order[i]) begin
      int b = order[i];
      phase = $sformatf("interrupt cause %0d", b);
      wr(16'h0604, $urandom);
      trigger(b);
      rd(16'h0600);
      rd(16'h060C);
      check_irq_pin(" (after the cause)");
      wr(16'h0604, 32'h1 << b);  // only this cause enabled
      check_irq_pin(" (cause enabled)");
      wr(16'h0600, $urandom | (32'h1 << b), rand_strb());
      rd(16'h0600);
      rd(16'h060C);
      check_irq_pin(" (after W1C)");
      wr(16'h0600, IRQ_ALL);
      check_irq_pin(" (all cleared)");
    end
    phase = "IRQ_SET";
    repeat (16) begin
      wr(16'h0604, $urandom, rand_strb());
      wr(16'h0608, $urandom, rand_strb());
      rd(16'h0600);
      rd(16'h0608);
      rd(16'h060C);
      check_irq_pin();
      wr(16'h0600, $urandom, rand_strb());
      rd(16'h0600);
      rd(16'h060C);
      check_irq_pin();
    end
    // irq falls within 3 pclk cycles after the write that clears the last pending bit completes
    phase = "irq fall";
    repeat (4) begin
      wr(16'h0608, IRQ_ALL);
      wr(16'h0604, 32'h1 << $urandom_range(0, 11));
      check_irq_pin(" (before the clearing write)");
      apb.access(1, 16'h0600, IRQ_ALL, 4'hF, v, e, t0, t1, ok);
      dnb_regs_log::check(ok && !e, "irq fall: IRQ_STATUS write failed");
      model.write(16'h0600, IRQ_ALL, 4'hF);
      repeat (3) @(negedge pif.pclk);
      dnb_regs_log::check(
          pif.irq === 1'b0, $sformatf(
          "irq fall: irq %b 3 pclk cycles after the clearing write, expected 0", pif.irq));
    end
    // Set wins: a cause that keeps occurring across a clearing write leaves the bit set
    phase = "cause across a clear";
    begin
      dnb_reg_pkg::events_t ev = '0;
      ev.adapter.pm_entry = 1;
      repeat (150) agent.pulse(ev);
      agent.wait_cycles(4);
      wr(16'h0600, 32'h100);
      agent.settle();
      rd(16'h0600);
    end
    wr(16'h0600, IRQ_ALL);
    wr(16'h0604, $urandom);
    check_irq_pin();
  endtask

  task automatic check_go();
    dnb_reg_pkg::mbox_req_t g;
    agent.wait_cycles(6);
    check_pulses();
    if (agent.go_req.size() != 0) begin
      g = agent.go_req[$];
      agent.go_req.delete();
      dnb_regs_log::check(g == model.mbox_exp_req, $sformatf(
                          "%s: mbox_req %0d %04h %08h %04b, expected %0d %04h %08h %04b",
                          phase,
                          g.write,
                          g.addr,
                          g.wdata,
                          g.strb,
                          model.mbox_exp_req.write,
                          model.mbox_exp_req.addr,
                          model.mbox_exp_req.wdata,
                          model.mbox_exp_req.strb
                          ));
    end
  endtask

  task automatic t_mbox();
    phase = "mailbox";
    dnb_regs_log::info("=== mailbox ===");
    wr(16'h070C, 32'h6);
    wr(16'h0600, IRQ_ALL);
    wr(16'h0604, $urandom);
    for (int it = 0; it < 10; it++) begin
      bit write = 1'($urandom);
      bit [1:0] status;
      rd(16'h070C);
      wr(16'h0700, $urandom, rand_strb());
      wr(16'h0704, $urandom, rand_strb());
      rd(16'h0700);
      rd(16'h0704);
      wr(16'h0708, ($urandom & ~32'h3) | (write ? 32'h2 : 32'h1), 4'($urandom) | 4'h1);
      check_go();
      rd(16'h070C);
      // While BUSY: writes of ADDR, WDATA and CMD are refused, whatever their strobes
      wr(16'h0700, $urandom, 4'($urandom));
      wr(16'h0704, $urandom, 4'($urandom));
      wr(16'h0708, 32'h1, 4'($urandom));
      wr(16'h0708, 32'h2, 4'h0);
      wr(16'h070C, 32'h6);  // W1C of DONE and ERROR is allowed
      wr(16'h0700, $urandom, 4'hF, 1);  // remote: the mailbox range is refused
      rd(16'h0700);
      rd(16'h0704);
      rd(16'h070C);
      check_pulses();
      status = ($urandom_range(0, 2) != 0) ? 2'd0 : 2'($urandom_range(1, 3));
      agent.wait_cycles(int'($urandom_range(1, 200)));
      agent.complete(status, $urandom);
      agent.settle();
      rd(16'h070C);
      rd(16'h0710);
      rd(16'h0600);
      check_irq_pin();
      if ($urandom_range(0, 1) != 0) begin
        wr(16'h070C, $urandom, rand_strb());
        rd(16'h070C);
      end
      if ($urandom_range(0, 1) != 0) wr(16'h0600, 32'hC0);
    end
    phase = "mailbox refusals";
    wr(16'h0708, 32'h3, 4'h1);  // READ and WRITE both: refused
    wr(16'h0708, 32'h3, 4'hE);  // lane 0 not strobed: no command, no error
    wr(16'h0708, 32'h0, 4'hF);  // no command bit
    wr(16'h0708, 32'hFFFF_FFFC, 4'hF);  // reserved bits only
    check_pulses();
    rd(16'h070C);
    wr(16'h070C, 32'h6);
    wr(16'h0600, IRQ_ALL);
  endtask

  task automatic t_remote();
    bit [15:0] set_a[$] = '{
        16'h0048,
        16'h004C,
        16'h0100,
        16'h0104,
        16'h0108,
        16'h010C,
        16'h0110,
        16'h0114,
        16'h0118,
        16'h011C,
        16'h0480,
        16'h0700,
        16'h0704,
        16'h0604
    };
    bit [15:0] set_b[$] = '{
        16'h0040,
        16'h0050,
        16'h0140,
        16'h0144,
        16'h0148,
        16'h014C,
        16'h0150,
        16'h0160,
        16'h0164,
        16'h0168,
        16'h0180,
        16'h01C0,
        16'h0044,
        16'h0054,
        16'h0600,
        16'h0608
    };
    bit [15:0] consts[$];
    bit [31:0] written[$];
    bit [31:0] v;
    bit e;
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    phase = "remote";
    dnb_regs_log::info("=== remote host ===");
    for (int m = 0; m < model.nm; m++) set_b.push_back(16'('h200 + 4 * unsigned'(m)));
    // Registers that do not change during the interleaved phase (capabilities, status, counters)
    for (int unsigned a = 'h000; a <= 'h024; a += 4) consts.push_back(16'(a));
    for (int unsigned a = 'h300; a <= 'h32C; a += 4) begin
      if (model.is_mapped(16'(a))) consts.push_back(16'(a));
    end
    for (int unsigned a = 'h400; a < 'h400 + 4 * NUM_CNT; a += 4) consts.push_back(16'(a));
    // Every register read by the remote host; the mailbox range is refused
    check_all(1);
    for (int unsigned a = 'h700; a <= 'h7FC; a += 4) begin
      if ($urandom_range(0, 3) == 0 || model.is_mapped(16'(a))) begin
        rd(16'(a), 1);
        wr(16'(a), 32'h3, 4'hF, 1);
      end
    end
    // The same refusal rules as APB
    repeat (20) begin
      bit [15:0] a = model.addrs[$urandom_range(0, unsigned'(model.addrs.size()-1))];
      case ($urandom_range(
          0, 2
      ))
        0: a = a + 16'($urandom_range(1, 3));
        1: a[15:12] = 4'($urandom_range(1, 15));
        default: ;
      endcase
      wr(a, $urandom, 4'($urandom), 1);
      rd(a, 1);
    end
    check_pulses();
    // Interleaved: APB owns set_a, the remote host set_b; both read the constant registers
    phase = "remote and APB interleaved";
    wr(16'h0054, 32'h1, 4'h1);  // counters 0: the remote host may clear them meanwhile
    fork
      begin
        repeat (70) begin
          if ($urandom_range(0, 2) == 0) begin
            rd(consts[$urandom_range(0, unsigned'(consts.size()-1))]);
          end else begin
            bit [15:0] a = set_a[$urandom_range(0, unsigned'(set_a.size()-1))];
            wr(a, rand_data(), rand_strb());
            rd(a);
          end
        end
      end
      begin
        repeat (140) begin
          int unsigned k = $urandom_range(0, 5);
          if (k == 0) begin
            rd(consts[$urandom_range(0, unsigned'(consts.size()-1))], 1);
          end else if (k == 1) begin
            rd(16'('h700 + 4 * $urandom_range(0, 63)), 1);
          end else begin
            bit [15:0] a = set_b[$urandom_range(0, unsigned'(set_b.size()-1))];
            wr(a, rand_data(), rand_strb(), 1);
            rd(a, 1);
          end
        end
      end
    join
    phase = "after interleaving";
    check_all();
    check_ctrl();
    check_pulses();
    check_irq_pin();
    // Atomic reads across hosts: every read of SCRATCH returns one whole written value
    phase = "atomic SCRATCH";
    for (int dir = 0; dir < 2; dir++) begin
      bit done = 0;
      written.delete();
      written.push_back(model.rw[16'h007C]);
      fork
        begin
          repeat (60) begin
            bit [31:0] d = {4{8'($urandom)}};
            written.push_back(d);
            if (dir == 0) rem.access(1, 16'h007C, d, 4'hF, v, e, t0, t1, ok);
            else apb.access(1, 16'h007C, d, 4'hF, v, e, t0, t1, ok);
            dnb_regs_log::check(ok && !e, "atomic SCRATCH: write failed");
            model.rw[16'h007C] = d;
          end
          done = 1;
        end
        begin
          bit [31:0] r;
          bit found;
          while (!done) begin
            if (dir == 0) apb.access(0, 16'h007C, 0, 0, r, e, t0, t1, ok);
            else rem.access(0, 16'h007C, 0, 0, r, e, t0, t1, ok);
            found = 0;
            foreach (written[k]) found |= (written[k] == r);
            dnb_regs_log::check(ok && !e && found, $sformatf(
                                "atomic SCRATCH (%s reads): 0x%08h is no value written",
                                (dir == 0) ? "APB" : "remote",
                                r
                                ));
          end
        end
      join
    end
    rd(16'h007C);
    rd(16'h007C, 1);
  endtask

  // Samples irq for n pclk cycles: it must be 0 once px_rst_n has been low for two pclk edges
  // (the synchronizer stages reset synchronously).
  task automatic watch_irq_low(int n, output bit low);
    int in_reset = 0;
    low = 1;
    repeat (n) begin
      @(negedge pif.pclk);
      in_reset = (pif.px_rst_n === 1'b0) ? in_reset + 1 : 0;
      if (in_reset >= 2 && pif.irq !== 1'b0) low = 0;
    end
  endtask

  task automatic t_resets();
    bit [31:0] v;
    bit e;
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    bit irq_low;
    phase = "lclk reset during an access";
    dnb_regs_log::info("=== resets ===");
    agent.set_status(quiet_status());
    agent.settle();
    wr(16'h007C, $urandom | 32'h1);
    wr(16'h0608, IRQ_ALL);
    wr(16'h0604, IRQ_ALL);
    check_irq_pin(" (before the reset)");
    for (int it = 0; it < 2; it++) begin
      bit write = (it == 1);
      fork
        apb.access(write, 16'h007C, 32'h5A5A_5A5A, 4'hF, v, e, t0, t1, ok);
        begin
          wait (pif.psel === 1'b1 && pif.penable === 1'b1);
          #(1ns * realtime'($urandom_range(1, 15)));
          lif.l_rst_pin = 1'b0;
          watch_irq_low(10, irq_low);
          lif.l_rst_pin = 1'b1;
        end
      join
      dnb_regs_log::check(ok && e && (write || v == 0), $sformatf(
                          "%s: %s ended with PSLVERR %0d PRDATA 0x%08h, expected 1 and 0",
                          phase,
                          write ? "write" : "read",
                          e,
                          v
                          ));
      wait_out_of_reset();
      model.reset();
      dnb_regs_log::check(irq_low, $sformatf("%s: irq high while the crossing is reset", phase));
      check_all();
      check_ctrl();
      check_irq_pin(" (after the reset)");
      wr(16'h007C, $urandom);
      wr(16'h0608, IRQ_ALL);
      wr(16'h0604, IRQ_ALL);
    end
    phase = "pclk reset alone";
    wr(16'h0048, $urandom);
    check_irq_pin(" (before the reset)");
    pif.p_rst_pin = 1'b0;
    watch_irq_low(12, irq_low);
    pif.p_rst_pin = 1'b1;
    dnb_regs_log::check(irq_low, $sformatf("%s: irq high while the crossing is reset", phase));
    wait_out_of_reset();
    check_all();
    check_ctrl();
    check_irq_pin(" (after the reset)");
  endtask

  // Margin region toward the logical PHY (chapter "Register map", "Margin region"): the command
  // pulses on margin_ctrl, its fields and the test-length timer values, the status words from
  // margin_status, and the events into IRQ_STATUS (MARGIN_DONE, LINK_HEALTH), the counters 28 to
  // 31 and, with HEALTH_CTRL.AUTO_RETRAIN, one retrain request.
  int n_mstart;
  int n_mabort;
  int n_mres_rd;
  int n_hclear;
  bit count_margin_pulses;

  task automatic count_margin();
    logic p_start = 0;
    logic p_abort = 0;
    logic p_res = 0;
    logic p_clear = 0;
    while (count_margin_pulses) begin
      @(negedge lif.clk);
      if (lif.margin_ctrl.start === 1'b1 && !p_start) n_mstart++;
      if (lif.margin_ctrl.sweep_abort === 1'b1 && !p_abort) n_mabort++;
      if (lif.margin_ctrl.res_rd === 1'b1 && !p_res) n_mres_rd++;
      if (lif.margin_ctrl.health_clear === 1'b1 && !p_clear) n_hclear++;
      p_start = lif.margin_ctrl.start;
      p_abort = lif.margin_ctrl.sweep_abort;
      p_res   = lif.margin_ctrl.res_rd;
      p_clear = lif.margin_ctrl.health_clear;
    end
  endtask

  task automatic raw_read(bit [15:0] a, output bit [31:0] v);
    bit e;
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    apb.access(0, a, 0, 4'hF, v, e, t0, t1, ok);
    dnb_regs_log::check(ok && !e, $sformatf("%s: read of 0x%03h failed", phase, a));
  endtask

  // One cycle of a margin event (after a falling edge), then the model's expected effects.
  task automatic margin_event(int kind);
    @(negedge lif.clk);
    lif.margin_events = '0;
    case (kind)
      0: lif.margin_events.sweep_done = 1'b1;
      1: lif.margin_events.sweep_aborted = 1'b1;
      default: lif.margin_events.lane_degraded = 1'b1;
    endcase
    @(negedge lif.clk);
    lif.margin_events = '0;
    agent.wait_cycles(4);
    case (kind)
      0: begin
        model.irq_status[14] = 1'b1;
        model.cnt_add(28, 1);
      end
      1: begin
        model.irq_status[14] = 1'b1;
        model.cnt_add(29, 1);
      end
      default: begin
        model.irq_status[13] = 1'b1;
        model.cnt_add(30, 1);
        if (model.rw[16'h0930][1]) begin
          model.cnt_add(31, 1);
          model.exp_retrain++;
        end
      end
    endcase
  endtask

  task automatic t_margin();
    bit [31:0] v;
    dnb_margin_pkg::margin_status_t ms;
    phase = "margin region pulses";
    n_mstart = 0;
    n_mabort = 0;
    n_mres_rd = 0;
    n_hclear = 0;
    count_margin_pulses = 1;
    fork
      count_margin();
    join_none
    wr(16'h0918, 32'h1);
    wr(16'h0918, 32'h2);
    wr(16'h0918, 32'h3);
    wr(16'h0918, 32'h3, 4'h0);  // no strobe: no pulse
    wr(16'h0920, 32'h0000_2A05);
    wr(16'h0940, 32'h1);
    wr(16'h0940, 32'h0);
    agent.wait_cycles(6);
    count_margin_pulses = 0;
    agent.wait_cycles(2);
    dnb_regs_log::check(n_mstart == 2 && n_mabort == 2 && n_mres_rd == 1 && n_hclear == 1,
                        $sformatf(
                        "%s: start %0d abort %0d res_rd %0d clear %0d, expected 2 2 1 1",
                        phase,
                        n_mstart,
                        n_mabort,
                        n_mres_rd,
                        n_hclear
                        ));
    phase = "margin region controls";
    wr(16'h0900, 32'h1234_A70F);
    wr(16'h0904, 32'hDEAD_BEEF);
    wr(16'h0908, 32'h0123_4567);
    wr(16'h090C, 32'h89AB_CDEF);
    wr(16'h0910, 32'h00AB_CDEF);
    wr(16'h0914, 32'h0000_4321);
    wr(16'h0930, 32'h0000_0703);
    wr(16'h0934, 32'h0012_3456);
    wr(16'h0938, 32'h0000_0077);
    agent.wait_cycles(4);
    check_field("margin mode", 64'(lif.margin_ctrl.mode), 1);
    check_field("margin tx_prbs", 64'(lif.margin_ctrl.tx_prbs), 1);
    check_field("margin module_sel", 64'(lif.margin_ctrl.module_sel), 3);
    check_field("margin phase_steps", 64'(lif.margin_ctrl.phase_steps), 7);
    check_field("margin vref_steps", 64'(lif.margin_ctrl.vref_steps), 'hA);
    check_field("margin err_limit", 64'(lif.margin_ctrl.err_limit), 'h1234);
    check_field("margin lane_mask", 64'(lif.margin_ctrl.lane_mask[63:0]), 64'h0123_4567_DEAD_BEEF);
    check_field("margin lane_mask hi", 64'(lif.margin_ctrl.lane_mask[95:64]), 'h89AB_CDEF);
    check_field("margin res_lane", 64'(lif.margin_ctrl.res_lane), 5);
    check_field("margin res_dir", 64'(lif.margin_ctrl.res_dir), 2);
    check_field("margin res_step", 64'(lif.margin_ctrl.res_step), 'hA);
    check_field("health_en", 64'(lif.margin_ctrl.health_en), 1);
    check_field("min_margin", 64'(lif.margin_ctrl.min_margin), 7);
    check_field("health_threshold", 64'(lif.margin_ctrl.health_threshold), 'h77);
    // Timer values: the register's while TEST_TIMERS is 0, the test length while it is 1
    check_field("margin words", 64'(lif.margin_ctrl.words), model.rw[16'h0040][1] ? 64 : 'hAB_CDEF);
    check_field("margin settle", 64'(lif.margin_ctrl.settle), model.rw[16'h0040][1] ? 8 : 'h4321);
    check_field("health_window", 64'(lif.margin_ctrl.health_window),
                model.rw[16'h0040][1] ? 1024 : 'h12_3456);
    phase = "margin region status";
    ms = dnb_margin_pkg::margin_status_t'({$urandom, $urandom, $urandom});
    @(negedge lif.clk);
    lif.margin_status = ms;
    agent.wait_cycles(4);
    raw_read(16'h091C, v);
    dnb_regs_log::check(
        v == (32'(ms.busy) | (32'(ms.done) << 1) | (32'(ms.aborted) << 2) | (32'(ms.refused) << 3) |
              (32'(ms.lane) << 8)),
        $sformatf("%s: MARGIN_STATUS 0x%08h for %p", phase, v, ms));
    raw_read(16'h0924, v);
    dnb_regs_log::check(v == 32'(ms.res_data), $sformatf(
                        "%s: MARGIN_RES 0x%08h, expected 0x%04h", phase, v, ms.res_data));
    raw_read(16'h0940, v);
    dnb_regs_log::check(
        v == (32'(ms.degraded) | (32'(ms.deg_module) << 8) | (32'(ms.deg_lane) << 16)), $sformatf(
        "%s: HEALTH_STATUS 0x%08h for %p", phase, v, ms));
    @(negedge lif.clk);
    lif.margin_status = '0;
    agent.wait_cycles(4);
    phase = "margin region events";
    wr(16'h0600, IRQ_ALL);
    margin_event(0);
    margin_event(1);
    margin_event(2);  // AUTO_RETRAIN is 1: one retrain request
    wr(16'h0930, 32'h0000_0201);
    margin_event(2);  // AUTO_RETRAIN 0: no retrain request
    rd(16'h0600);
    for (int unsigned i = 28; i < 32; i++) rd(16'('h400 + 4 * i));
    check_pulses();
    check_all();
  endtask

  task automatic run();
    agent.start();
    power_up();
    dnb_regs_log::info($sformatf("configuration %s", rf ? "RF-control" : "Baseband-DFE"));
    t_reset_values();
    t_rw();
    t_ro_and_holes();
    t_ctrl();
    t_link_cmd();
    t_status();
    t_lane_err();
    t_counters();
    t_ferr();
    t_irq();
    t_margin();
    t_mbox();
    t_remote();
    t_resets();
    phase = "final";
    check_all();
    check_all(1);
    check_pulses();
    dnb_regs_log::info($sformatf("%0d APB and %0d remote accesses", apb.accesses, rem.accesses));
    dnb_regs_log::summary();
  endtask

endclass
