// dnb_regs_model: independent reference model of the register block, written from the chapter
// "Register map" (addresses, fields, access types, reset values, test-length timer values, the
// effective ctrl values and LINK_CFG clipping, counters and their events, first-error capture,
// interrupts, mailbox) and the chapter "Parameters and configurations" (the Baseband-DFE and
// RF-control values). No constant is taken from the RTL packages or the C header: every address,
// mask and value below is typed from the specification text.
//
// The testbench calls write() for every access the block accepted, apply_events(),
// apply_status(), apply_reports() and mbox_complete() for every stimulus of the units, and
// exp_read() gives the value a read must return (a range for the free-running TIME counter and
// its captured copy, whose sampling cycle within an access the chapter does not fix).
class dnb_regs_model;

  // Configuration values of the chapter "Parameters and configurations"
  bit rf;
  int nm;  // modules
  int lanes;
  int spares;
  bit [2:0] cap_formats;
  bit [1:0] cap_rate;

  // Register map: descriptor per address, list of mapped addresses
  reg_desc_t map[bit [15:0]];
  bit [15:0] addrs[$];
  bit [31:0] tmr_test[bit [15:0]];  // test-length value per timer register
  bit [15:0] tmr_addrs[$];

  // State
  bit [31:0] rw[bit [15:0]];  // RW registers
  longint unsigned cnt[NUM_CNT];
  bit [15:0] irq_status;
  bit ferr_any;  // a capture happened since reset
  bit ferr_valid;
  bit ferr_more;
  int ferr_more_cnt;  // FERR_MORE_COUNT, saturating at FERR_MORE_MAX
  localparam int FERR_MORE_MAX = 'hFFFF;
  bit [7:0] ferr_code;
  bit [1:0] ferr_src;
  bit [31:0] ferr_ctx;
  longint unsigned ferr_time;  // lclk cycle count of the report
  bit [31:0] ferr_state;
  bit mbox_busy;
  bit mbox_done;
  bit mbox_error;
  bit [1:0] mbox_err_code;
  bit [31:0] mbox_rdata;
  dnb_reg_pkg::mbox_req_t mbox_exp_req;  // request of the access in flight
  int mbox_starts;  // accesses started (each must pulse mbox_go once)
  int exp_retrain;  // LINK_CMD.RETRAIN written as 1
  int exp_link_error;  // LINK_CMD.LINK_ERROR written as 1
  int exp_lane_clear;  // CNT_CTRL.CLEAR_LANE written as 1
  dnb_reg_pkg::status_t st;  // status input as last driven
  bit [15:0] lane_tab[4][128];  // per-lane error counters of the PHY model
  // Tolerance (lclk cycles) between the testbench cycle count and the TIME counter
  longint unsigned time_tol = 6;

  function new(bit rf_cfg);
    rf = rf_cfg;
    nm = rf ? 1 : 2;
    lanes = rf ? 16 : 64;
    spares = rf ? 2 : 4;
    cap_formats = rf ? 3'h3 : 3'h7;
    cap_rate = rf ? 2'd1 : 2'd2;
    st = reset_status();
    build_map();
    reset();
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Map
  // ----------------------------------------------------------------------------------------------

  function void add(string reg_name, bit [15:0] a, acc_e kind, bit [31:0] rst, bit [31:0] mask);
    reg_desc_t d;
    d.name = reg_name;
    d.addr = a;
    d.acc  = kind;
    d.rst  = rst;
    d.mask = mask;
    map[a] = d;
    addrs.push_back(a);
  endfunction

  function void add_tmr(string reg_name, bit [15:0] a, int width, bit [31:0] rst, bit [31:0] tst);
    add(reg_name, a, ACC_RW, rst, (width == 24) ? 32'h00FF_FFFF : 32'h0000_00FF);
    tmr_test[a] = tst;
    tmr_addrs.push_back(a);
  endfunction

  function bit [31:0] put(int value, int lsb);
    return unsigned'(value) << lsb;
  endfunction

  function void build_map();
    // Capabilities: values of the table "Capability registers" (Baseband-DFE / RF-control)
    add("VERSION", 'h000, ACC_RO, 32'hD2DB_0100, 0);
    add("CAP_PHY", 'h004, ACC_RO, rf ? (put(1, 0) | put(16, 4) | put(2, 12) | put(16, 16) | put(
        1, 24) | put(0, 28)) : (put(2, 0) | put(64, 4) | put(4, 12) | put(16, 16) | put(2, 24
        ) | put(1, 28)), 0);
    add("CAP_ADAPTER", 'h008, ACC_RO, rf ? (put(3, 0) | put(64, 4) | put(32, 16)) : (put(7, 0
        ) | put(256, 4) | put(256, 16)), 0);
    add("CAP_PROTOCOL", 'h00C, ACC_RO, rf ? (put(256, 0) | put(64, 16) | put(8, 24)) : (put(1024, 0
        ) | put(64, 16) | put(8, 24)), 0);
    add("CAP_USER", 'h010, ACC_RO, put(16, 0) | put(8, 8) | put(8, 16) | put(32, 24), 0);
    add("CAP_TAGS", 'h014, ACC_RO, rf ? (put(8, 0) | put(8, 16)) : (put(64, 0) | put(64, 16)), 0);
    add("CAP_BUFFERS", 'h018, ACC_RO, rf ? (put(16, 0) | put(8, 8) | put(8, 16) | put(8, 24
        )) : (put(64, 0) | put(16, 8) | put(8, 16) | put(8, 24)), 0);
    add("CAP_POOLS0", 'h01C, ACC_RO, rf ? (put(8, 0) | put(32, 8) | put(8, 16) | put(8, 24)) : (put(
        32, 0) | put(128, 8) | put(32, 16) | put(64, 24)), 0);
    add("CAP_POOLS1", 'h020, ACC_RO, rf ? (put(32, 0) | put(32, 8)) : (put(96, 0) | put(96, 8)), 0);
    add("CAP_BEATS", 'h024, ACC_RO, rf ? (put(64, 0) | put(64, 16)) : (put(128, 0) | put(128, 16)),
        0);
    // Control
    add("LINK_CTRL", 'h040, ACC_RW, 0, 32'h0000_0037);
    add("LINK_CMD", 'h044, ACC_W1S, 0, 32'h0000_0003);
    add("LINK_CFG", 'h048, ACC_RW, put(int'(cap_formats), 0) | put(int'(cap_rate), 4) | put(nm, 8),
        32'h0001_3737);
    add("TRAIN_CFG", 'h04C, ACC_RW, 0, 32'h0000_FFFF);
    add("CRC_ERR_THRESHOLD", 'h050, ACC_RW, 256, 32'hFFFF_FFFF);
    add("CNT_CTRL", 'h054, ACC_W1S, 0, 32'h0000_0003);
    add("SCRATCH", 'h07C, ACC_RW, 0, 32'hFFFF_FFFF);
    // Timers: reset (normal) and test-length values of the table "Timer registers"
    add_tmr("TMR_SBINIT_TIMEOUT", 'h100, 24, 4_000_000, 20_000);
    add_tmr("TMR_MBINIT_TIMEOUT", 'h104, 24, 4_000_000, 10_000);
    add_tmr("TMR_MBTRAIN_TIMEOUT", 'h108, 24, 4_000_000, 10_000);
    add_tmr("TMR_LINKINIT_TIMEOUT", 'h10C, 24, 4_000_000, 10_000);
    add_tmr("TMR_RESEND_TIMEOUT", 'h110, 24, 50_000, 1_000);
    add_tmr("TMR_RESEND_LIMIT", 'h114, 8, 8, 4);
    add_tmr("TMR_PLL_RELOCK", 'h118, 24, 10_000, 200);
    add_tmr("TMR_COMPARE_LENGTH", 'h11C, 24, 8_192, 128);
    add_tmr("TMR_ACK_INTERVAL", 'h140, 24, 8, 8);
    add_tmr("TMR_NAK", 'h144, 24, 256, 128);
    add_tmr("TMR_REPLAY", 'h148, 24, 1_024, 256);
    add_tmr("TMR_ESCALATION_LIMIT", 'h14C, 8, 4, 4);
    add_tmr("TMR_LSM_TIMEOUT", 'h150, 24, 100_000, 5_000);
    add_tmr("TMR_CREDIT_RETURN", 'h160, 24, 32, 32);
    add_tmr("TMR_CREDIT_THRESHOLD", 'h164, 8, 8, 8);
    add_tmr("TMR_PARTIAL_FLIT", 'h168, 24, 0, 0);
    add_tmr("TMR_REMOTE_TIMEOUT", 'h180, 24, 100_000, 5_000);
    // Arbitration weights and equalization presets (slots of present modules only)
    add("ARB_WEIGHT", 'h1C0, ACC_RW, 32'h0101_0101, 32'hFFFF_FFFF);
    for (int m = 0; m < nm; m++) begin
      add($sformatf("EQ_PRESET_M%0d", m), 16'('h200 + 4 * unsigned'(m)), ACC_RW, 0, 32'h0FFF_0FFF);
    end
    // Status
    add("LINK_STATUS", 'h300, ACC_RO, 0, 0);
    add("LINK_PARAMS", 'h304, ACC_RO, 32'h0000_0030, 0);
    add("TRAIN_STATUS", 'h308, ACC_RO, 0, 0);
    add("LANE_REPAIR", 'h30C, ACC_RO, 0, 0);
    for (int m = 0; m < nm; m++) begin
      add($sformatf("REPAIR_MAP_M%0d", m), 16'('h310 + 4 * unsigned'(m)), ACC_RO, 0, 0);
    end
    add("PARTNER_CAP_PHY", 'h320, ACC_RO, 0, 0);
    add("PARTNER_LINK", 'h324, ACC_RO, 0, 0);
    add("PARTNER_POOLS0", 'h328, ACC_RO, 0, 0);
    add("PARTNER_POOLS1", 'h32C, ACC_RO, 0, 0);
    add("TIME_LO", 'h330, ACC_RO, 0, 0);
    add("TIME_HI", 'h334, ACC_RO, 0, 0);
    // Link counters
    for (int i = 0; i < NUM_CNT; i++) begin
      add(cnt_name(i), 16'('h400 + 4 * unsigned'(i)), ACC_RO, 0, 0);
    end
    add("LANE_SEL", 'h480, ACC_RW, 0, 32'h0000_037F);
    add("LANE_ERR", 'h484, ACC_RO, 0, 0);
    // First-error capture
    add("FERR_STATUS", 'h500, ACC_W1C, 0, 32'h0000_0003);
    add("FERR_CODE", 'h504, ACC_RO, 0, 0);
    add("FERR_TIME_LO", 'h508, ACC_RO, 0, 0);
    add("FERR_TIME_HI", 'h50C, ACC_RO, 0, 0);
    add("FERR_CONTEXT", 'h510, ACC_RO, 0, 0);
    add("FERR_STATE", 'h514, ACC_RO, 0, 0);
    add("FERR_MORE_COUNT", 'h518, ACC_RO, 0, 0);
    // Interrupts
    add("IRQ_STATUS", 'h600, ACC_W1C, 0, 32'h0000_FFFF);
    add("IRQ_ENABLE", 'h604, ACC_RW, 0, 32'h0000_FFFF);
    add("IRQ_SET", 'h608, ACC_W1S, 0, 32'h0000_FFFF);
    add("IRQ_PENDING", 'h60C, ACC_RO, 0, 0);
    // Mailbox (MBOX_STATUS: BUSY and ERR_CODE are RO fields of a W1C register)
    add("MBOX_ADDR", 'h700, ACC_RW, 32'h000F_0000, 32'h000F_FFFC);
    add("MBOX_WDATA", 'h704, ACC_RW, 0, 32'hFFFF_FFFF);
    add("MBOX_CMD", 'h708, ACC_W1S, 0, 32'h0000_0003);
    add("MBOX_STATUS", 'h70C, ACC_W1C, 0, 32'h0000_0006);
    add("MBOX_RDATA", 'h710, ACC_RO, 0, 0);
    // Margin region (chapter "Register map", "Margin region"); the status words read the
    // logical PHY's status record, which this bench drives to 0
    add("MARGIN_CTRL", 'h900, ACC_RW, 32'h0000_8800, 32'hFFFF_FF0F);
    add("MARGIN_LANES0", 'h904, ACC_RW, 0, 32'hFFFF_FFFF);
    add("MARGIN_LANES1", 'h908, ACC_RW, 0, 32'hFFFF_FFFF);
    add("MARGIN_LANES2", 'h90C, ACC_RW, 0, 32'hFFFF_FFFF);
    add("MARGIN_WORDS", 'h910, ACC_RW, 1024, 32'h00FF_FFFF);
    add("MARGIN_SETTLE", 'h914, ACC_RW, 64, 32'h0000_FFFF);
    add("MARGIN_CMD", 'h918, ACC_W1S, 0, 32'h0000_0003);
    add("MARGIN_STATUS", 'h91C, ACC_RO, 0, 0);
    add("MARGIN_RES_SEL", 'h920, ACC_RW, 0, 32'h0000_3F7F);
    add("MARGIN_RES", 'h924, ACC_RO, 0, 0);
    add("HEALTH_CTRL", 'h930, ACC_RW, 32'h0000_0200, 32'h0000_0F03);
    add("HEALTH_WINDOW", 'h934, ACC_RW, 1_000_000, 32'h00FF_FFFF);
    add("HEALTH_THRESHOLD", 'h938, ACC_RW, 16, 32'h0000_FFFF);
    add("HEALTH_STATUS", 'h940, ACC_W1C, 0, 32'h0000_0001);
    // FEC region: FEC_REQ and FEC_THRESHOLD only where the configuration has F256; FEC_CAPABLE
    // likewise
    add("FEC_CTRL", 'h800, ACC_RW, 0, rf ? 32'h0 : 32'h1);
    add("FEC_STATUS", 'h804, ACC_RO, 0, 0);
    add("FEC_THRESHOLD", 'h808, ACC_RW, 0, rf ? 32'h0 : 32'hFFFF_FFFF);
    // Module failover region
    // FAILOVER_STATUS: ACTIVE_MASK all modules, FAILED_MASK 0, NEG_MASK module 0
    add("FAILOVER_STATUS", 'hA00, ACC_RO, put((1 << nm) - 1, 0) | put(1, 8), 0);
    add("FAILOVER_REASON", 'hA04, ACC_RO, 0, 0);
    add("FAILOVER_CMD", 'hA08, ACC_W1S, 0, 32'h0000_0001);
  endfunction

  static function string cnt_name(int i);
    string n[NUM_CNT] = '{
        "CNT_FLIT_TX",
        "CNT_FLIT_RX",
        "CNT_CRC_ERR",
        "CNT_NAK_TX",
        "CNT_NAK_RX",
        "CNT_REPLAY",
        "CNT_ESCALATION",
        "CNT_FRAMING_ERR",
        "CNT_SB_CRC_DROP",
        "CNT_SB_STALE",
        "CNT_ID_DROP",
        "CNT_MSG_ERR",
        "CNT_CREDIT_ERR",
        "CNT_RETRAIN",
        "CNT_LINKDOWN_SLVERR",
        "CNT_AXI_RULE_ERR",
        "CNT_STREAM_DROP",
        "CNT_PM_ABORT",
        "CNT_PM_RESEND",
        "CNT_19",
        "CNT_PARTNER_RESET",
        "CNT_FEC_CORR_SYM",
        "CNT_FEC_CORR_FLIT",
        "CNT_FEC_UNCORR",
        "CNT_MODULE_FAILOVER",
        "CNT_25",
        "CNT_26",
        "CNT_27",
        "CNT_MARGIN_SWEEP",
        "CNT_MARGIN_ABORT",
        "CNT_HEALTH_DEGRADE",
        "CNT_HEALTH_RETRAIN"
    };
    return n[i];
  endfunction

  function string name(bit [15:0] a);
    if (map.exists(a)) begin
      return map[a].name;
    end
    return $sformatf("unmapped 0x%04h", a);
  endfunction

  function bit is_mapped(bit [15:0] a);
    return map.exists(a);
  endfunction

  function acc_e acc(bit [15:0] a);
    return map[a].acc;
  endfunction

  // Registers of one access type
  function void addrs_of(acc_e kind, ref bit [15:0] q[$]);
    q.delete();
    foreach (addrs[i]) begin
      if (map[addrs[i]].acc == kind) begin
        q.push_back(addrs[i]);
      end
    end
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------------------------

  // Status record of the units in reset, so that every status register reads its reset value of
  // the chapter "Register map": every field 0 but the flit format (none, LINK_PARAMS.FORMAT 3),
  // the modules in use (every module, FAILOVER_STATUS.ACTIVE_MASK) and the negotiated modules
  // (module 0 alone, FAILOVER_STATUS.NEG_MASK).
  function dnb_reg_pkg::status_t reset_status();
    dnb_reg_pkg::status_t s;
    s = '0;
    s.adapter.format = dnb_pkg::FMT_NONE;
    for (int m = 0; m < nm; m++) s.phy.fo_active[m] = 1'b1;
    s.phy.fo_neg[0] = 1'b1;
    return s;
  endfunction

  function void reset();
    rw.delete();
    foreach (addrs[i]) begin
      if (map[addrs[i]].acc == ACC_RW) begin
        rw[addrs[i]] = map[addrs[i]].rst;
      end
    end
    foreach (cnt[i]) cnt[i] = 0;
    irq_status = 0;
    ferr_any = 0;
    ferr_valid = 0;
    ferr_more = 0;
    ferr_more_cnt = 0;
    ferr_code = 0;
    ferr_src = 0;
    ferr_ctx = 0;
    ferr_time = 0;
    ferr_state = 0;
    mbox_busy = 0;
    mbox_done = 0;
    mbox_error = 0;
    mbox_err_code = 0;
    mbox_rdata = 0;
    mbox_exp_req = '0;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Access rules (section "Error response (PSLVERR)")
  // ----------------------------------------------------------------------------------------------

  static function bit [31:0] byte_mask(bit [3:0] strb);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  function bit refused(bit [15:0] a, bit is_write, bit [31:0] d, bit [3:0] strb, bit remote);
    bit [1:0] cmd;
    if (a[15:12] != 0 || a[1:0] != 0 || !map.exists(a)) begin
      return 1;
    end
    if (remote && a >= 16'h0700 && a <= 16'h07FF) begin
      return 1;
    end
    if (!is_write) begin
      return 0;
    end
    if (map[a].acc == ACC_RO) begin
      return 1;
    end
    if (mbox_busy && (a == 16'h0700 || a == 16'h0704 || a == 16'h0708)) begin
      return 1;
    end
    cmd = 2'(d & byte_mask(strb));
    if (a == 16'h0708 && cmd == 2'b11) begin
      return 1;
    end
    return 0;
  endfunction

  // Effect of an accepted write
  function void write(bit [15:0] a, bit [31:0] d, bit [3:0] strb);
    bit [31:0] bm = byte_mask(strb);
    bit [31:0] ones = d & bm & map[a].mask;
    case (map[a].acc)
      ACC_RO:  ;  // refused (no effect)
      ACC_RW: begin
        rw[a] = (rw[a] & ~(bm & map[a].mask)) | ones;
      end
      ACC_W1S: begin
        case (a)
          16'h0044: begin
            exp_retrain += int'(ones[0]);
            exp_link_error += int'(ones[1]);
          end
          16'h0054: begin
            if (ones[0]) begin
              foreach (cnt[i]) cnt[i] = 0;
            end
            exp_lane_clear += int'(ones[1]);
          end
          16'h0608: irq_status |= ones[15:0];
          16'h0A08: exp_retrain += int'(ones[0]);  // FAILOVER_CMD.REJOIN: a retrain
          16'h0708: begin
            if (ones[1:0] == 2'b01 || ones[1:0] == 2'b10) begin
              mbox_busy = 1;
              mbox_done = 0;
              mbox_error = 0;
              mbox_exp_req.write = ones[1];
              mbox_exp_req.addr = rw[16'h0700][15:0] & 16'hFFFC;
              mbox_exp_req.wdata = rw[16'h0704];
              mbox_exp_req.strb = rw[16'h0700][19:16];
              mbox_starts++;
            end
          end
          default:  ;
        endcase
      end
      ACC_W1C: begin
        case (a)
          16'h0500: begin
            if (ones[0]) begin
              ferr_valid = 0;
              ferr_more = 0;
              ferr_more_cnt = 0;
            end
            if (ones[1]) begin
              ferr_more = 0;
              ferr_more_cnt = 0;
            end
          end
          16'h0600: irq_status &= ~ones[15:0];
          16'h070C: begin
            if (ones[1]) mbox_done = 0;
            if (ones[2]) mbox_error = 0;
          end
          default:  ;
        endcase
      end
      default: ;
    endcase
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Stimulus of the units
  // ----------------------------------------------------------------------------------------------

  function void cnt_add(int i, int n);
    longint unsigned v = cnt[i] + 64'(unsigned'(n));
    cnt[i] = (v > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : v;
  endfunction

  // One cycle of events (the block's input in one lclk cycle outside reset)
  function void apply_events(dnb_reg_pkg::events_t e);
    longint unsigned prev = cnt[2];
    bit [31:0] thr = rw[16'h0050];
    longint unsigned fec_prev = cnt[21];
    bit [31:0] fec_thr = rw[16'h0808];
    cnt_add(0, int'(e.adapter.flit_tx));
    cnt_add(1, int'(e.adapter.flit_rx));
    cnt_add(2, int'(e.adapter.crc_error));
    cnt_add(3, int'(e.adapter.nak_tx));
    cnt_add(4, int'(e.adapter.nak_rx));
    cnt_add(5, int'(e.adapter.replay));
    cnt_add(6, int'(e.adapter.escalation));
    cnt_add(7, int'(e.phy.framing_error));
    cnt_add(8, int'(e.sb.crc_drop));
    cnt_add(9, int'(e.phy.stale_msg) + int'(e.adapter.stale_msg));
    cnt_add(10, int'(e.proto.id_drop));
    cnt_add(11, int'(e.proto.msg_error));
    cnt_add(12, int'(e.proto.credit_error));
    cnt_add(13, int'(e.phy.retrain));
    cnt_add(14, int'(e.proto.slverr_wr) + int'(e.proto.slverr_rd));
    cnt_add(15, int'(e.proto.axi_rule_error));
    cnt_add(16, int'(e.proto.stream_drop));
    cnt_add(17, int'(e.adapter.pm_abort));
    cnt_add(18, int'(e.adapter.pm_resend));
    cnt_add(20, int'(e.phy.partner_reset));
    cnt_add(21, int'(e.adapter.fec_corr_sym));
    cnt_add(22, int'(e.adapter.fec_corr_flit));
    cnt_add(23, int'(e.adapter.fec_uncorr));
    cnt_add(24, int'(e.phy.module_failover));
    // Interrupt causes (table "Interrupt causes")
    if (fec_thr != 0 && fec_prev < 64'(fec_thr) && cnt[21] >= 64'(fec_thr)) irq_status[12] = 1;
    if (thr != 0 && prev < 64'(thr) && cnt[2] >= 64'(thr)) irq_status[4] = 1;
    if (e.phy.train_error) irq_status[2] = 1;
    if (e.phy.retrain) irq_status[3] = 1;
    if (e.adapter.escalation) irq_status[5] = 1;
    if (e.adapter.pm_entry) irq_status[8] = 1;
    if (e.adapter.pm_exit) irq_status[9] = 1;
    if (e.phy.module_failover) irq_status[15] = 1;
  endfunction

  // A new status input level: edge causes, then the mirror
  function void apply_status(dnb_reg_pkg::status_t s);
    if (!st.adapter.link_up && s.adapter.link_up) irq_status[0] = 1;
    if (st.adapter.link_up && !s.adapter.link_up) irq_status[1] = 1;
    if (!st.adapter.width_mismatch && s.adapter.width_mismatch) irq_status[11] = 1;
    st = s;
  endfunction

  // Error reports of one cycle (t: testbench lclk cycle count of that cycle); extra[s]: a second
  // report of source group s in the same cycle; a report stands for 1 + more errors (register
  // map, "First-error capture")
  function void apply_reports(dnb_reg_pkg::err_reports_t r, bit [3:0] extra, longint unsigned t);
    int n;
    n = 0;
    for (int s = 0; s < 4; s++) begin
      if (r[s].valid) n += 1 + int'(extra[s]) + int'(r[s].more);
    end
    for (int s = 0; s < 4; s++) begin
      if (r[s].valid && !ferr_valid) begin
        ferr_any = 1;
        ferr_valid = 1;
        ferr_code = r[s].code;
        ferr_src = 2'(unsigned'(s));
        ferr_ctx = r[s].err_context;
        ferr_time = t;
        ferr_state = link_state_word();
        irq_status[10] = 1;
        n--;  // the captured one
      end
    end
    if (n > 0) begin
      ferr_more = 1;
      ferr_more_cnt = (ferr_more_cnt + n > FERR_MORE_MAX) ? FERR_MORE_MAX : ferr_more_cnt + n;
    end
  endfunction

  function bit [31:0] link_state_word();
    return put(int'(st.phy.ltsm_state), 0) | put(int'(st.adapter.lsm_state), 8) |
        put(int'(st.phy.rate), 12) | put(int'(st.adapter.format), 16) |
        put(int'(st.adapter.link_up), 20);
  endfunction

  // mbox_done with its response
  function void mbox_complete(bit [1:0] status, bit [31:0] rdata);
    if (!mbox_busy) begin
      return;
    end
    mbox_busy = 0;
    mbox_err_code = status;
    if (!mbox_exp_req.write && status == 0) begin
      mbox_rdata = rdata;
    end
    mbox_done = 1;
    irq_status[6] = 1;
    if (status != 0) begin
      mbox_error = 1;
      irq_status[7] = 1;
    end
  endfunction

  function bit irq_level();
    return |(irq_status & rw[16'h0604][15:0]);
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Expected read value: [lo, hi] (lo == hi except for TIME and FERR_TIME). t0 and t1 are the
  // testbench lclk cycle counts at the start and the end of the access.
  // ----------------------------------------------------------------------------------------------

  function void exp_read(bit [15:0] a, longint unsigned t0, longint unsigned t1,
                         output bit [31:0] lo, output bit [31:0] hi);
    bit [31:0] v = 0;
    longint unsigned tl;
    longint unsigned th;
    int unsigned ai;
    lo = 0;
    hi = 0;
    ai = 32'(a);
    if (ai >= 'h400 && ai < 'h400 + 4 * NUM_CNT) begin
      v = 32'(cnt[(ai-'h400)/4]);
    end else if (ai >= 'h310 && ai < 'h310 + 4 * unsigned'(nm)) begin
      int m = int'((ai - 'h310) / 4);
      for (int k = 0; k < 4; k++) begin
        v |= put(int'(st.phy.repair_map[m][k].lane), 8 * k);
        v |= put(int'(st.phy.repair_map[m][k].valid), 8 * k + 7);
      end
    end else begin
      case (map[a].acc)
        ACC_RW:  v = rw[a];
        ACC_W1S: v = 0;
        ACC_RO, ACC_W1C: begin
          case (a)
            16'h0300:
            v = put(int'(st.adapter.link_up), 0) | put(int'(st.adapter.width_mismatch), 1) |
                put(int'(st.phy.partner.valid) & int'(st.adapter.partner.valid), 2) |
                put(int'(st.phy.sb_up), 3) | put(int'(st.phy.ltsm_state), 8) |
                put(int'(st.adapter.lsm_state), 16);
            16'h0304:
            v = put(int'(st.phy.rate), 0) | put(int'(st.adapter.format), 4) |
                put(int'(st.phy.width), 8) | put(int'(st.phy.module_mask), 12) |
                put(int'(st.phy.active_lanes), 16);
            16'h0308:
            v = put(int'(st.phy.attempt), 0) | put(int'(st.phy.reversed), 8) |
                put(int'(st.phy.trainerror_state), 16);
            16'h030C:
            v = put(int'(st.phy.repaired[0]), 0) | put(int'(st.phy.repaired[1]), 8) |
                put(int'(st.phy.repaired[2]), 16) | put(int'(st.phy.repaired[3]), 24);
            16'h0320:
            v = put(int'(st.phy.partner.modules), 0) | put(int'(st.phy.partner.lanes), 4) |
                put(int'(st.phy.partner.spares), 12) | put(int'(st.phy.partner.word_w), 16) |
                put(int'(st.phy.partner.max_rate), 24) | put(int'(st.phy.partner.pkg_style), 28);
            16'h0324:
            v = put(int'(st.adapter.partner.formats), 0) | put(
                int'(st.adapter.partner.stack_id), 4) | put(int'(st.phy.partner.axi_data_w), 16);
            16'h0328:
            v = put(int'(st.adapter.partner.pools.wreq_hdr), 0) |
                put(int'(st.adapter.partner.pools.wreq_data), 8) |
                put(int'(st.adapter.partner.pools.rreq_hdr), 16) |
                put(int'(st.adapter.partner.pools.rsp_hdr), 24);
            16'h032C:
            v = put(int'(st.adapter.partner.pools.rsp_data), 0) |
                put(int'(st.adapter.partner.pools.strm_data), 8);
            16'h0330: begin
              tl = (t0 > time_tol) ? t0 - time_tol : 0;
              th = t1 + time_tol;
              lo = 32'(tl);
              hi = 32'(th);
              return;
            end
            16'h0334: v = 0;  // the TIME counter stays below 2^32 in this test
            16'h0484: v = 32'(exp_lane_err());
            16'h0500: v = put(int'(ferr_valid), 0) | put(int'(ferr_more), 1);
            16'h0504: v = put(int'(ferr_code), 0) | put(int'(ferr_src), 8);
            16'h0508: begin
              if (!ferr_any) begin
                v = 0;  // nothing captured since reset
              end else begin
                tl = (ferr_time > time_tol) ? ferr_time - time_tol : 0;
                th = ferr_time + time_tol;
                lo = 32'(tl);
                hi = 32'(th);
                return;
              end
            end
            16'h050C: v = 0;
            16'h0510: v = ferr_ctx;
            16'h0514: v = ferr_state;
            16'h0518: v = unsigned'(ferr_more_cnt);
            16'h0600: v = 32'(irq_status);
            16'h060C: v = 32'(irq_status & rw[16'h0604][15:0]);
            16'h0A00:
            v = put(int'(st.phy.fo_active), 0) | put(int'(st.phy.fo_failed), 4) |
                put(int'(st.phy.fo_neg), 8);
            16'h0A04: begin
              v = 0;
              for (int k = 0; k < 4; k++) v |= put(int'(st.phy.fo_reason[k]), 4 * k);
            end
            16'h070C:
            v = put(int'(mbox_busy), 0) | put(int'(mbox_done), 1) | put(int'(mbox_error), 2) |
                put(int'(mbox_err_code), 4);
            16'h0710: v = mbox_rdata;
            16'h0804: v = put(int'(st.adapter.fec), 0) | put(rf ? 0 : 1, 1);
            default: v = map[a].rst;  // capabilities and VERSION
          endcase
        end
        default: ;  // none: add() stores acc_e values only
      endcase
    end
    lo = v;
    hi = v;
  endfunction

  function bit [15:0] exp_lane_err();
    int m = int'(rw[16'h0480][9:8]);
    int l = int'(rw[16'h0480][6:0]);
    if (m >= nm || l >= lanes + spares) begin
      return 0;
    end
    return lane_tab[m][l];
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Effective control values (section "Register block interface records" and the control table)
  // ----------------------------------------------------------------------------------------------

  function bit [31:0] tmr(bit [15:0] a);
    return rw[16'h0040][1] ? tmr_test[a] : rw[a];
  endfunction

  function dnb_reg_pkg::ctrl_t exp_ctrl();
    dnb_reg_pkg::ctrl_t c = '0;
    bit [31:0] lctrl = rw[16'h0040];
    bit [31:0] lcfg = rw[16'h0048];
    int mr;
    int mm;
    int lim;
    c.link.link_en = lctrl[0];
    c.link.pm_req = dnb_reg_pkg::pm_req_e'((lctrl[5:4] == 2'd3) ? 2'd0 : lctrl[5:4]);
    c.link.loopback = lctrl[2];
    c.link.format_mask = lcfg[2:0] & cap_formats;
    mr = int'(lcfg[5:4]);
    c.link.max_rate = dnb_pkg::rate_e'((mr > int'(cap_rate)) ? cap_rate : 2'(unsigned'(mr)));
    mm = int'(lcfg[10:8]);
    lim = (mm < nm) ? mm : nm;
    mm = (lim >= 4) ? 4 : (lim >= 2) ? 2 : 1;
    c.link.max_modules = 3'(unsigned'(mm));
    c.link.max_width = dnb_pkg::width_e'((lcfg[13:12] == 2'd3) ? 2'd2 : lcfg[13:12]);
    c.link.local_stack_id = lcfg[16];
    c.ltsm.sbinit_timeout = 24'(tmr(16'h0100));
    c.ltsm.mbinit_timeout = 24'(tmr(16'h0104));
    c.ltsm.mbtrain_timeout = 24'(tmr(16'h0108));
    c.ltsm.linkinit_timeout = 24'(tmr(16'h010C));
    c.ltsm.resend_timeout = 24'(tmr(16'h0110));
    c.ltsm.resend_limit = 8'(tmr(16'h0114));
    c.ltsm.pll_relock = 24'(tmr(16'h0118));
    c.ltsm.compare_length = 24'(tmr(16'h011C));
    c.ltsm.lane_err_limit = rw[16'h004C][15:0];
    for (int m = 0; m < nm; m++) begin
      bit [31:0] eq = rw[16'('h200+4*unsigned'(m))];
      for (int r = 0; r < 3; r++) begin
        c.eq.tx_preset[m][r] = eq[4*r+:4];
        c.eq.rx_preset[m][r] = eq[16+4*r+:4];
      end
    end
    c.lane.sel_module = rw[16'h0480][9:8];
    c.lane.sel_lane = rw[16'h0480][6:0];
    c.adapter.ack_interval = 24'(tmr(16'h0140));
    c.adapter.nak_timer = 24'(tmr(16'h0144));
    c.adapter.replay_timer = 24'(tmr(16'h0148));
    c.adapter.escalation_limit = 8'(tmr(16'h014C));
    c.adapter.lsm_timeout = 24'(tmr(16'h0150));
    c.adapter.fec_req = rw[16'h0800][0];  // FEC_CTRL.FEC_REQ (mask 0 without F256)
    for (int k = 0; k < 4; k++) begin
      c.proto.weight[k] = rw[16'h01C0][8*k+:8];  // REQ, RSP, STRM, CRED
    end
    c.proto.partial_flit_timeout = 24'(tmr(16'h0168));
    c.proto.credit_return_timer = 24'(tmr(16'h0160));
    c.proto.credit_return_threshold = 8'(tmr(16'h0164));
    c.sb.remote_timeout = 24'(tmr(16'h0180));
    return c;
  endfunction

endclass
