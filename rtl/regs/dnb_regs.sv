// dnb_regs: register block of the Danube-D2D link controller: APB4 completer, register access
// crossing, register file with capabilities, control, timers, status, link counters, first-error
// capture, interrupts, the remote register access mailbox and the margin region (chapter
// "Register map").
//
// Function: APB accesses cross from pclk to lclk (dnb_regs_apb) and share the register file with
//   the partner's remote accesses (remote, from the sideband controller), one access at a time,
//   round robin (dnb_regs_access). The register groups execute the writes and present their read
//   words; ctrl carries the effective control values. The interrupt level (OR of IRQ_PENDING,
//   an lclk flop) crosses to the pclk flop irq through dnb_cdc_sync.
// Latency: an APB access takes about 6 to 7 pclk cycles (see dnb_regs_apb); a remote access
//   gets its response 4 lclk cycles after req_ready. A control write reaches ctrl 2 lclk cycles
//   after it executes. Events, status and error reports are registered once on entry.
// Handshakes: APB4; remote as dnb_reg_if (req_valid held until req_ready, one rsp_valid per
//   request); mbox_go and mbox_done one-cycle pulses with mbox_req and mbox_rsp valid in them.
// Resets: p_rst_n the APB state; px_rst_n and lx_rst_n the crossings (X10, X11, X12) and the lclk
//   host side of the APB crossing; rst_n everything else in lclk.
module dnb_regs #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // pclk domain: clock, domain reset, crossing reset (p_rst_n & l_rst_n synchronized into pclk)
    input  logic                                                         pclk,
    input  logic                                                         p_rst_n,
    input  logic                                                         px_rst_n,
    // APB4 completer (pclk); byte addresses, 32-bit data
    input  logic                                                         apb_psel,
    input  logic                                                         apb_penable,
    input  logic                                                         apb_pwrite,
    input  logic                           [    dnb_pkg::REG_ADDR_W-1:0] apb_paddr,
    input  logic                           [    dnb_pkg::REG_DATA_W-1:0] apb_pwdata,
    input  logic                           [dnb_reg_pkg::REG_STRB_W-1:0] apb_pstrb,
    input  logic                           [                        2:0] apb_pprot,
    output logic                                                         apb_pready,
    output logic                           [    dnb_pkg::REG_DATA_W-1:0] apb_prdata,
    output logic                                                         apb_pslverr,
    // Interrupt output (pclk flop)
    output logic                                                         irq,
    // lclk domain: clock, domain reset, crossing reset (p_rst_n & l_rst_n synchronized into lclk)
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         lx_rst_n,
    // The partner's remote accesses from the sideband controller (second host)
           dnb_reg_if.dev                                                remote,
    // Effective control values toward the units
    output dnb_reg_pkg::ctrl_t                                           ctrl,
    // Status levels, counter events and error reports from the units
    input  dnb_reg_pkg::status_t                                         status,
    input  dnb_reg_pkg::events_t                                         events,
    input  dnb_reg_pkg::err_reports_t                                    err_reports,
    // Per source group: a second report of the group in the same cycle (not in err_reports)
    input  dnb_reg_pkg::err_src_mask_t                                   err_coincident,
    // Margin region: controls toward, status and events from the logical PHY receive unit
    output dnb_margin_pkg::margin_ctrl_t                                 margin_ctrl,
    input  dnb_margin_pkg::margin_status_t                               margin_status,
    input  dnb_margin_pkg::margin_events_t                               margin_events,
    // Local mailbox toward the sideband controller
    output logic                                                         mbox_go,
    output dnb_reg_pkg::mbox_req_t                                       mbox_req,
    input  logic                                                         mbox_done,
    input  dnb_reg_pkg::mbox_rsp_t                                       mbox_rsp
);

  import dnb_regs_pkg::*;

  localparam int NMS = dnb_reg_pkg::NUM_MODULE_SLOTS;
  localparam int NC = dnb_reg_pkg::NUM_COUNTERS;

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------

  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_regs: illegal configuration record (dnb_pkg::cfg_error)");
  end
  if (CFG.num_modules > NMS) begin : g_bad_modules
    $error("dnb_regs: more modules than per-module register slots");
  end
  if (dnb_phy_pkg::LTSM_STATE_W != dnb_reg_pkg::LTSM_STATE_FIELD_W ||
      dnb_phy_pkg::ATTEMPT_W != dnb_reg_pkg::ATTEMPT_FIELD_W) begin : g_bad_ltsm_fields
    $error("dnb_regs: LTSM state or attempt width differs from its register field");
  end
  if (map_error(CFG) != 0) begin : g_bad_map
    $error("dnb_regs: register decode does not fit the read-word array");
  end
  if (dnb_pkg::REG_DATA_W != 32 || dnb_pkg::REG_ADDR_W != 16) begin : g_bad_bus
    $error("dnb_regs: the register map needs a 16-bit address and 32-bit data");
  end

  // APB4 PPROT carries no meaning for this block (chapter "Register map").
  (* maybe_unused *) logic [2:0] unused_pprot;
  assign unused_pprot = apb_pprot;

  // ---------------------------------------------------------------------------------------------
  // APB completer and crossing
  // ---------------------------------------------------------------------------------------------

  logic                   [NUM_HOSTS-1:0]             req_valid;
  logic                   [NUM_HOSTS-1:0]             req_ready;
  logic                   [NUM_HOSTS-1:0]             req_write;
  dnb_reg_pkg::reg_addr_t [NUM_HOSTS-1:0]             req_addr;
  word_t                  [NUM_HOSTS-1:0]             req_wdata;
  logic                   [NUM_HOSTS-1:0][STRB_W-1:0] req_strb;
  logic                   [NUM_HOSTS-1:0]             rsp_valid;
  word_t                                              rsp_rdata;
  logic                                               rsp_err;
  reg_wr_t                                            wr;
  rd_words_t                                          rd_words;
  logic                                               mbox_busy;
  logic                                               apb_req_valid;
  logic                                               apb_req_ready;
  logic                                               apb_req_write;
  dnb_reg_pkg::reg_addr_t                             apb_req_addr;
  word_t                                              apb_req_wdata;
  logic                   [   STRB_W-1:0]             apb_req_strb;
  logic                                               apb_rsp_valid;

  dnb_regs_apb u_apb (
      .pclk          (pclk),
      .p_rst_n       (p_rst_n),
      .px_rst_n      (px_rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pready    (apb_pready),
      .apb_prdata    (apb_prdata),
      .apb_pslverr   (apb_pslverr),
      .clk           (clk),
      .lx_rst_n      (lx_rst_n),
      .host_req_valid(apb_req_valid),
      .host_req_ready(apb_req_ready),
      .host_req_write(apb_req_write),
      .host_req_addr (apb_req_addr),
      .host_req_wdata(apb_req_wdata),
      .host_req_strb (apb_req_strb),
      .host_rsp_valid(apb_rsp_valid),
      .host_rsp_rdata(rsp_rdata),
      .host_rsp_err  (rsp_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Access pipeline
  // ---------------------------------------------------------------------------------------------

  assign req_valid[HOST_APB]    = apb_req_valid;
  assign req_write[HOST_APB]    = apb_req_write;
  assign req_addr[HOST_APB]     = apb_req_addr;
  assign req_wdata[HOST_APB]    = apb_req_wdata;
  assign req_strb[HOST_APB]     = apb_req_strb;
  assign req_valid[HOST_REMOTE] = remote.req_valid;
  assign req_write[HOST_REMOTE] = remote.req_write;
  assign req_addr[HOST_REMOTE]  = remote.req_addr;
  assign req_wdata[HOST_REMOTE] = remote.req_wdata;
  assign req_strb[HOST_REMOTE]  = remote.req_wstrb;
  assign apb_req_ready          = req_ready[HOST_APB];
  assign apb_rsp_valid          = rsp_valid[HOST_APB];
  assign remote.req_ready       = req_ready[HOST_REMOTE];
  assign remote.rsp_valid       = rsp_valid[HOST_REMOTE];
  assign remote.rsp_rdata       = rsp_rdata;
  assign remote.rsp_err         = rsp_err;

  dnb_regs_access #(
      .CFG(CFG)
  ) u_access (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_write(req_write),
      .req_addr (req_addr),
      .req_wdata(req_wdata),
      .req_strb (req_strb),
      .rsp_valid(rsp_valid),
      .rsp_rdata(rsp_rdata),
      .rsp_err  (rsp_err),
      .mbox_busy(mbox_busy),
      .wr       (wr),
      .rd_words (rd_words)
  );

  // ---------------------------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------------------------

  logic              cnt_clear;
  logic              retrain_ask;
  logic              test_timers_en;
  logic              fec_req;
  word_t             crc_threshold;
  word_t             rd_link_ctrl;
  word_t             rd_link_cfg;
  word_t             rd_train_cfg;
  word_t             rd_crc_threshold;
  word_t             rd_scratch;
  timers_t           rd_timers;
  word_t             rd_arb_weight;
  word_t   [NMS-1:0] rd_eq_preset;
  word_t             rd_lane_sel;

  dnb_regs_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr              (wr),
      .fec_req         (fec_req),
      .ctrl            (ctrl),
      .cnt_clear       (cnt_clear),
      .crc_threshold   (crc_threshold),
      .rd_link_ctrl    (rd_link_ctrl),
      .rd_link_cfg     (rd_link_cfg),
      .rd_train_cfg    (rd_train_cfg),
      .rd_crc_threshold(rd_crc_threshold),
      .rd_scratch      (rd_scratch),
      .rd_timers       (rd_timers),
      .rd_arb_weight   (rd_arb_weight),
      .rd_eq_preset    (rd_eq_preset),
      .rd_lane_sel     (rd_lane_sel),
      .retrain_ask     (retrain_ask),
      .test_timers_en  (test_timers_en)
  );

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------

  logic                [dnb_reg_pkg::LTSM_STATE_FIELD_W-1:0] ltsm_state_q;
  dnb_pkg::lsm_state_e                                       lsm_state_q;
  dnb_pkg::rate_e                                            rate_q;
  dnb_pkg::flit_fmt_e                                        format_q;
  logic                                                      link_up_q;
  logic                                                      link_up_rise;
  logic                                                      link_up_fall;
  logic                                                      width_mismatch_rise;
  word_t                                                     rd_link_status;
  word_t                                                     rd_link_params;
  word_t                                                     rd_failover_status;
  word_t                                                     rd_failover_reason;
  word_t                                                     rd_train_status;
  word_t                                                     rd_lane_repair;
  word_t               [                            NMS-1:0] rd_repair_map;
  word_t                                                     rd_partner_cap_phy;
  word_t                                                     rd_partner_link;
  word_t                                                     rd_partner_pools0;
  word_t                                                     rd_partner_pools1;
  word_t                                                     rd_lane_err;

  dnb_regs_status #(
      .CFG(CFG)
  ) u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .status             (status),
      .sel_module         (ctrl.lane.sel_module),
      .sel_lane           (ctrl.lane.sel_lane),
      .ltsm_state_q       (ltsm_state_q),
      .lsm_state_q        (lsm_state_q),
      .rate_q             (rate_q),
      .format_q           (format_q),
      .link_up_q          (link_up_q),
      .link_up_rise       (link_up_rise),
      .link_up_fall       (link_up_fall),
      .width_mismatch_rise(width_mismatch_rise),
      .rd_link_status     (rd_link_status),
      .rd_link_params     (rd_link_params),
      .rd_train_status    (rd_train_status),
      .rd_lane_repair     (rd_lane_repair),
      .rd_repair_map      (rd_repair_map),
      .rd_partner_cap_phy (rd_partner_cap_phy),
      .rd_partner_link    (rd_partner_link),
      .rd_partner_pools0  (rd_partner_pools0),
      .rd_partner_pools1  (rd_partner_pools1),
      .rd_lane_err        (rd_lane_err),
      .rd_failover_status (rd_failover_status),
      .rd_failover_reason (rd_failover_reason)
  );

  // ---------------------------------------------------------------------------------------------
  // Margin region: margin sweeps and link health
  // ---------------------------------------------------------------------------------------------

  logic        irq_margin_done;
  logic        irq_link_health;
  logic  [3:0] margin_cnt_ev;
  word_t       rd_margin_ctrl;
  word_t       rd_margin_lanes0;
  word_t       rd_margin_lanes1;
  word_t       rd_margin_lanes2;
  word_t       rd_margin_words;
  word_t       rd_margin_settle;
  word_t       rd_margin_status;
  word_t       rd_margin_res_sel;
  word_t       rd_margin_res;
  word_t       rd_health_ctrl;
  word_t       rd_health_window;
  word_t       rd_health_threshold;
  word_t       rd_health_status;

  dnb_regs_margin u_margin (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr                 (wr),
      .test_timers        (test_timers_en),
      .ctrl               (margin_ctrl),
      .status             (margin_status),
      .events             (margin_events),
      .irq_margin_done    (irq_margin_done),
      .irq_link_health    (irq_link_health),
      .cnt_sweep          (margin_cnt_ev[0]),
      .cnt_abort          (margin_cnt_ev[1]),
      .cnt_degrade        (margin_cnt_ev[2]),
      .cnt_retrain        (margin_cnt_ev[3]),
      .retrain_ask        (retrain_ask),
      .rd_ctrl            (rd_margin_ctrl),
      .rd_lanes0          (rd_margin_lanes0),
      .rd_lanes1          (rd_margin_lanes1),
      .rd_lanes2          (rd_margin_lanes2),
      .rd_words           (rd_margin_words),
      .rd_settle          (rd_margin_settle),
      .rd_status          (rd_margin_status),
      .rd_res_sel         (rd_margin_res_sel),
      .rd_res             (rd_margin_res),
      .rd_health_ctrl     (rd_health_ctrl),
      .rd_health_window   (rd_health_window),
      .rd_health_threshold(rd_health_threshold),
      .rd_health_status   (rd_health_status)
  );

  // ---------------------------------------------------------------------------------------------
  // Counters and TIME
  // ---------------------------------------------------------------------------------------------

  dnb_reg_pkg::events_t                                                        ev_q;
  logic                                                                        crc_event;
  logic                 [                      NC-1:0][dnb_reg_pkg::CNT_W-1:0] count;
  logic                 [dnb_reg_pkg::TIMESTAMP_W-1:0]                         time_now;

  // Event pulses are control: reset, so that nothing is counted from before the reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else begin
      ev_q <= events;
    end
  end

  dnb_regs_counters u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev           (ev_q),
      .margin_ev    (margin_cnt_ev),
      .cnt_clear    (cnt_clear),
      .crc_threshold(crc_threshold),
      .crc_event    (crc_event),
      .count        (count),
      .time_now     (time_now)
  );

  // ---------------------------------------------------------------------------------------------
  // FEC region: FEC_CTRL, FEC_STATUS, FEC_THRESHOLD and the threshold event
  // ---------------------------------------------------------------------------------------------

  logic  fec_event;
  word_t rd_fec_ctrl;
  word_t rd_fec_status;
  word_t rd_fec_threshold;

  dnb_regs_fec #(
      .CFG(CFG)
  ) u_fec (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr              (wr),
      .fec_active      (status.adapter.fec),
      .corr_sym_count  (count[dnb_reg_pkg::CNT_FEC_CORR_SYM]),
      .fec_req         (fec_req),
      .fec_event       (fec_event),
      .rd_fec_ctrl     (rd_fec_ctrl),
      .rd_fec_status   (rd_fec_status),
      .rd_fec_threshold(rd_fec_threshold)
  );

  // ---------------------------------------------------------------------------------------------
  // First-error capture
  // ---------------------------------------------------------------------------------------------

  logic  ferr_capture;
  word_t rd_ferr_status;
  word_t rd_ferr_code;
  word_t rd_ferr_time_lo;
  word_t rd_ferr_time_hi;
  word_t rd_ferr_context;
  word_t rd_ferr_state;
  word_t rd_ferr_more_count;

  dnb_regs_ferr u_ferr (
      .clk           (clk),
      .rst_n         (rst_n),
      .err_reports   (err_reports),
      .err_coincident(err_coincident),
      .ltsm_state    (ltsm_state_q),
      .lsm_state     (lsm_state_q),
      .rate          (rate_q),
      .format        (format_q),
      .link_up       (link_up_q),
      .time_now      (time_now),
      .wr_sel        (wr.sel),
      .wr_data       (wr.data[FERR_STATUS_W-1:0]),
      .wr_mask       (wr.mask[FERR_STATUS_W-1:0]),
      .capture       (ferr_capture),
      .rd_status     (rd_ferr_status),
      .rd_code       (rd_ferr_code),
      .rd_time_lo    (rd_ferr_time_lo),
      .rd_time_hi    (rd_ferr_time_hi),
      .rd_context    (rd_ferr_context),
      .rd_state      (rd_ferr_state),
      .rd_more_count (rd_ferr_more_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Mailbox
  // ---------------------------------------------------------------------------------------------

  logic  mbox_done_event;
  logic  mbox_error_event;
  word_t rd_mbox_addr;
  word_t rd_mbox_wdata;
  word_t rd_mbox_status;
  word_t rd_mbox_rdata;

  dnb_regs_mbox u_mbox (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr         (wr),
      .busy       (mbox_busy),
      .mbox_go    (mbox_go),
      .mbox_req   (mbox_req),
      .mbox_done  (mbox_done),
      .mbox_rsp   (mbox_rsp),
      .done_event (mbox_done_event),
      .error_event(mbox_error_event),
      .rd_addr    (rd_mbox_addr),
      .rd_wdata   (rd_mbox_wdata),
      .rd_status  (rd_mbox_status),
      .rd_rdata   (rd_mbox_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------------

  logic  [dnb_reg_pkg::NUM_IRQ-1:0] irq_cause;
  logic                             irq_level;
  word_t                            rd_irq_status;
  word_t                            rd_irq_enable;
  word_t                            rd_irq_pending;

  always_comb begin
    irq_cause                                     = '0;
    irq_cause[dnb_reg_pkg::IRQ_LINK_UP]           = link_up_rise;
    irq_cause[dnb_reg_pkg::IRQ_LINK_DOWN]         = link_up_fall;
    irq_cause[dnb_reg_pkg::IRQ_TRAIN_ERROR]       = ev_q.phy.train_error;
    irq_cause[dnb_reg_pkg::IRQ_RETRAIN]           = ev_q.phy.retrain;
    irq_cause[dnb_reg_pkg::IRQ_CRC_THRESHOLD]     = crc_event;
    irq_cause[dnb_reg_pkg::IRQ_REPLAY_ESCALATION] = ev_q.adapter.escalation;
    irq_cause[dnb_reg_pkg::IRQ_REMOTE_DONE]       = mbox_done_event;
    irq_cause[dnb_reg_pkg::IRQ_REMOTE_ERROR]      = mbox_error_event;
    irq_cause[dnb_reg_pkg::IRQ_PM_ENTRY]          = ev_q.adapter.pm_entry;
    irq_cause[dnb_reg_pkg::IRQ_PM_EXIT]           = ev_q.adapter.pm_exit;
    irq_cause[dnb_reg_pkg::IRQ_FIRST_ERROR]       = ferr_capture;
    irq_cause[dnb_reg_pkg::IRQ_WIDTH_MISMATCH]    = width_mismatch_rise;
    irq_cause[dnb_reg_pkg::IRQ_LINK_HEALTH]       = irq_link_health;
    irq_cause[dnb_reg_pkg::IRQ_MARGIN_DONE]       = irq_margin_done;
    irq_cause[dnb_reg_pkg::IRQ_FEC_THRESHOLD]     = fec_event;
    irq_cause[dnb_reg_pkg::IRQ_MODULE_FAILOVER]   = ev_q.phy.module_failover;
  end

  dnb_regs_irq u_irq (
      .clk       (clk),
      .rst_n     (rst_n),
      .cause     (irq_cause),
      .wr_sel    (wr.sel),
      .wr_data   (wr.data[dnb_reg_pkg::NUM_IRQ-1:0]),
      .wr_mask   (wr.mask[dnb_reg_pkg::NUM_IRQ-1:0]),
      .irq_level (irq_level),
      .rd_status (rd_irq_status),
      .rd_enable (rd_irq_enable),
      .rd_pending(rd_irq_pending)
  );

  // X12: the lclk level crosses to the pclk flop that drives irq (low while the crossing reset is
  // asserted).
  dnb_cdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_irq_sync (
      .clk  (pclk),
      .rst_n(px_rst_n),
      .d    (irq_level),
      .q    (irq)
  );

  // ---------------------------------------------------------------------------------------------
  // Read words: every register at its word index; unmapped and W1S words read 0
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    for (int w = 0; w < MAP_WORDS; w++) begin
      rd_words[w] = '0;
    end
    // Capabilities
    rd_words[word_of(dnb_reg_pkg::ADDR_VERSION)] = dnb_reg_pkg::VERSION_RESET;
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_PHY)] = dnb_reg_pkg::cap_phy_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_ADAPTER)] = dnb_reg_pkg::cap_adapter_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_PROTOCOL)] = dnb_reg_pkg::cap_protocol_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_USER)] = dnb_reg_pkg::cap_user_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_TAGS)] = dnb_reg_pkg::cap_tags_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_BUFFERS)] = dnb_reg_pkg::cap_buffers_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_POOLS0)] = dnb_reg_pkg::cap_pools0_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_POOLS1)] = dnb_reg_pkg::cap_pools1_value(CFG);
    rd_words[word_of(dnb_reg_pkg::ADDR_CAP_BEATS)] = dnb_reg_pkg::cap_beats_value(CFG);
    // Control
    rd_words[word_of(dnb_reg_pkg::ADDR_LINK_CTRL)] = rd_link_ctrl;
    rd_words[word_of(dnb_reg_pkg::ADDR_LINK_CFG)] = rd_link_cfg;
    rd_words[word_of(dnb_reg_pkg::ADDR_TRAIN_CFG)] = rd_train_cfg;
    rd_words[word_of(dnb_reg_pkg::ADDR_CRC_ERR_THRESHOLD)] = rd_crc_threshold;
    rd_words[word_of(dnb_reg_pkg::ADDR_SCRATCH)] = rd_scratch;
    for (int t = 0; t < NUM_TIMERS; t++) begin
      rd_words[word_of(timer_addr(t))] = word_t'(rd_timers[t]);
    end
    rd_words[word_of(dnb_reg_pkg::ADDR_ARB_WEIGHT)] = rd_arb_weight;
    for (int m = 0; m < NMS; m++) begin
      rd_words[int'(word_of(dnb_reg_pkg::ADDR_EQ_PRESET_BASE))+m] = rd_eq_preset[m];
    end
    // Status
    rd_words[word_of(dnb_reg_pkg::ADDR_LINK_STATUS)]  = rd_link_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_LINK_PARAMS)]  = rd_link_params;
    rd_words[word_of(dnb_reg_pkg::ADDR_TRAIN_STATUS)] = rd_train_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_LANE_REPAIR)]  = rd_lane_repair;
    for (int m = 0; m < NMS; m++) begin
      rd_words[int'(word_of(dnb_reg_pkg::ADDR_REPAIR_MAP_BASE))+m] = rd_repair_map[m];
    end
    rd_words[word_of(dnb_reg_pkg::ADDR_PARTNER_CAP_PHY)] = rd_partner_cap_phy;
    rd_words[word_of(dnb_reg_pkg::ADDR_PARTNER_LINK)] = rd_partner_link;
    rd_words[word_of(dnb_reg_pkg::ADDR_PARTNER_POOLS0)] = rd_partner_pools0;
    rd_words[word_of(dnb_reg_pkg::ADDR_PARTNER_POOLS1)] = rd_partner_pools1;
    rd_words[word_of(dnb_reg_pkg::ADDR_TIME_LO)] = time_now[DATA_W-1:0];
    rd_words[word_of(dnb_reg_pkg::ADDR_TIME_HI)] = time_now[2*DATA_W-1:DATA_W];
    // Link counters and per-lane error counter
    for (int i = 0; i < NC; i++) begin
      rd_words[int'(word_of(dnb_reg_pkg::ADDR_CNT_BASE))+i] = count[i];
    end
    rd_words[word_of(dnb_reg_pkg::ADDR_LANE_SEL)] = rd_lane_sel;
    rd_words[word_of(dnb_reg_pkg::ADDR_LANE_ERR)] = rd_lane_err;
    // First-error capture
    rd_words[word_of(dnb_reg_pkg::ADDR_FERR_STATUS)] = rd_ferr_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_FERR_CODE)] = rd_ferr_code;
    rd_words[word_of(dnb_reg_pkg::ADDR_FERR_TIME_LO)] = rd_ferr_time_lo;
    rd_words[word_of(dnb_reg_pkg::ADDR_FERR_TIME_HI)] = rd_ferr_time_hi;
    rd_words[word_of(dnb_reg_pkg::ADDR_FERR_CONTEXT)] = rd_ferr_context;
    rd_words[word_of(dnb_reg_pkg::ADDR_FERR_STATE)] = rd_ferr_state;
    rd_words[word_of(dnb_reg_pkg::ADDR_FERR_MORE_COUNT)] = rd_ferr_more_count;
    // Interrupts (IRQ_SET is W1S and reads 0)
    rd_words[word_of(dnb_reg_pkg::ADDR_IRQ_STATUS)] = rd_irq_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_IRQ_ENABLE)] = rd_irq_enable;
    rd_words[word_of(dnb_reg_pkg::ADDR_IRQ_PENDING)] = rd_irq_pending;
    // Mailbox (MBOX_CMD is W1S and reads 0)
    rd_words[word_of(dnb_reg_pkg::ADDR_MBOX_ADDR)] = rd_mbox_addr;
    rd_words[word_of(dnb_reg_pkg::ADDR_MBOX_WDATA)] = rd_mbox_wdata;
    rd_words[word_of(dnb_reg_pkg::ADDR_MBOX_STATUS)] = rd_mbox_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_MBOX_RDATA)] = rd_mbox_rdata;
    // Margin region (MARGIN_CMD is W1S and reads 0)
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_CTRL)] = rd_margin_ctrl;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_LANES0)] = rd_margin_lanes0;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_LANES1)] = rd_margin_lanes1;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_LANES2)] = rd_margin_lanes2;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_WORDS)] = rd_margin_words;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_SETTLE)] = rd_margin_settle;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_STATUS)] = rd_margin_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_RES_SEL)] = rd_margin_res_sel;
    rd_words[word_of(dnb_reg_pkg::ADDR_MARGIN_RES)] = rd_margin_res;
    rd_words[word_of(dnb_reg_pkg::ADDR_HEALTH_CTRL)] = rd_health_ctrl;
    rd_words[word_of(dnb_reg_pkg::ADDR_HEALTH_WINDOW)] = rd_health_window;
    rd_words[word_of(dnb_reg_pkg::ADDR_HEALTH_THRESHOLD)] = rd_health_threshold;
    rd_words[word_of(dnb_reg_pkg::ADDR_HEALTH_STATUS)] = rd_health_status;
    // FEC region
    rd_words[word_of(dnb_reg_pkg::ADDR_FEC_CTRL)] = rd_fec_ctrl;
    rd_words[word_of(dnb_reg_pkg::ADDR_FEC_STATUS)] = rd_fec_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_FEC_THRESHOLD)] = rd_fec_threshold;
    // Module failover region (FAILOVER_CMD is W1S and reads 0)
    rd_words[word_of(dnb_reg_pkg::ADDR_FAILOVER_STATUS)] = rd_failover_status;
    rd_words[word_of(dnb_reg_pkg::ADDR_FAILOVER_REASON)] = rd_failover_reason;
  end

endmodule
