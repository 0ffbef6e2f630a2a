// dnb_ltsm: link training state machine (LTSM) of the logical PHY.
//
// Function: trains the link as chapter "Link training state machine" specifies: sideband
//   initialization, mainband initialization (capability exchange and negotiation, calibration,
//   clock, valid and reversal checks, lane repair at 2 GT/s), mainband training (speed change with
//   PLL relock, data training at speed, repair with spares, width and speed degrade), LINKINIT,
//   ACTIVE with the RDI stall handshake, RETRAIN, L1, L2 and TRAINERROR. It drives the logical
//   PHY through dnb_phy_ctrl_if, the state part of the RDI, the rate, PLL, power and equalization
//   controls of the AFE, and exchanges the TRAIN class of the sideband with the partner (accepted
//   only in the state that expects a message, rule H1-H5 handshakes with resend).
// Latency: training runs thousands of cycles; every output is a flop (PHY and RDI controls change
//   with the state register, AFE controls one cycle after it).
// Handshakes: sb_train valid/ready both ways; RDI lp_state_req / pl_state_sts and the stall
//   handshake pl_stall_req / lp_stall_ack; phy cmp_start / cmp_done pulses.
// Asynchronous input: afe_pll_lock, synchronized here (dnb_cdc_sync). The forwarded-clock lock
//   comes synchronized from the logical PHY receive (phy.rx_clk_lock, 1 in loopback).
module dnb_ltsm #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Logical PHY transmit and receive control
    dnb_phy_ctrl_if.ltsm phy,
    // RDI state handshake with the adapter LSM
    dnb_rdi_if.phy_state rdi,
    // Sideband TRAIN class
    dnb_sb_msg_if.client sb_train,
    // Sideband controller status (lclk, synchronized by the controller)
    input logic [CFG.num_modules-1:0] sb_rx_locked,  // receiver locked
    input logic [CFG.num_modules-1:0] sb_tx_align_done,  // tail sent
    input logic [1:0] sb_msg_module,  // lowest up module
    input logic sb_partner_restart,  // pulse
    // Sideband controller control (levels)
    output logic sbinit_active,  // in SBINIT
    output logic [CFG.num_modules-1:0] sb_module_up,  // modules up
    output logic sb_up,  // past SBINIT, not RESET
    // AFE rate, PLL, equalization and power
    output dnb_pkg::rate_e afe_rate,
    output logic afe_pll_relock_req,  // pulse
    input logic afe_pll_lock,  // asynchronous
    output logic [CFG.num_modules*4-1:0] afe_tx_eq_preset,
    output logic [CFG.num_modules*4-1:0] afe_rx_eq_preset,
    output logic [CFG.num_modules*2-1:0] afe_mb_power,
    // Register block control
    input dnb_reg_pkg::ctrl_link_t link_ctrl,
    input dnb_reg_pkg::ctrl_ltsm_t ltsm_ctrl,
    input dnb_reg_pkg::ctrl_eq_t eq_ctrl,
    // Register block status, events and error report
    output dnb_reg_pkg::status_phy_t phy_status,
    output dnb_reg_pkg::ev_phy_t phy_events,
    output dnb_reg_pkg::err_report_t err_report
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  localparam int NM = CFG.num_modules;
  localparam int NP = CFG.lanes + CFG.spares;

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_ltsm: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end
  if (phy_cfg_error(CFG) != 0) begin : g_bad_phy_cfg
    $error("dnb_ltsm: configuration outside the logical PHY limits");
  end

  // ---------------------------------------------------------------------------------------------
  // Asynchronous AFE status
  // ---------------------------------------------------------------------------------------------

  logic          pll_lock;
  logic [NM-1:0] rx_clk_lock;

  dnb_cdc_sync #(
      .WIDTH(1)
  ) u_sync_pll_lock (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (afe_pll_lock),
      .q    (pll_lock)
  );

  // The forwarded-clock lock of the logical PHY receive, which synchronizes afe_rx_clk_lock and
  // applies the loopback override: the LTSM and the receive path see each edge in one cycle.
  assign rx_clk_lock = phy.rx_clk_lock;

  // ---------------------------------------------------------------------------------------------
  // Internal connections
  // ---------------------------------------------------------------------------------------------

  ltsm_state_e                                                                 state;
  ltsm_state_e                                                                 state_next;
  logic                                                                        state_change;
  logic                                                                        entry;
  logic                          [ATTEMPT_W-1:0]                               attempt;
  logic                                                                        retrain_path_next;
  act_phase_e                                                                  act_phase_next;
  logic                                                                        prbs_next;
  logic                                                                        flush;
  logic                                                                        hold;
  logic                                                                        train_error;
  ltsm_state_e                                                                 trainerror_state;
  dnb_reg_pkg::err_report_t                                                    fail_report;

  // Received messages
  logic                                                                        act;
  logic                          [          2:0]                               act_kind;
  logic                          [    MOD_W-1:0]                               act_module;
  logic                          [   INFO_W-1:0]                               act_info;
  logic                          [         63:0]                               act_data;
  logic                          [ATTEMPT_W-1:0]                               act_attempt;
  logic                                                                        notify;
  logic                                                                        stale;
  logic                          [ATTEMPT_W-1:0]                               stale_attempt;
  logic                                                                        implied;
  logic                                                                        again;
  logic                                                                        again_ready;
  logic                                                                        prev_valid;
  ltsm_state_e                                                                 prev_state;
  logic                          [ATTEMPT_W-1:0]                               prev_attempt;
  logic                                                                        leave_retrain;
  logic                                                                        leave_param;

  // Handshake engine
  logic                                                                        req_issued;
  logic                                                                        req_answered;
  logic                                                                        peer_req;
  logic                                                                        rsp_pending;
  logic                          [       NM-1:0]                               mreq_issued;
  logic                          [       NM-1:0]                               mreq_answered;
  logic                          [       NM-1:0]                               peer_mreq;
  logic                          [       NM-1:0]                               mrsp_pending;
  logic                                                                        resend_exhausted;
  logic                                                                        issue_req;
  logic                          [       NM-1:0]                               issue_mreq;
  logic                                                                        issue_notify;
  logic                          [          7:0]                               notify_code;
  logic                          [   INFO_W-1:0]                               req_info;
  logic                          [   INFO_W-1:0]                               result_info;

  // Negotiation
  logic                                                                        neg_sample;
  logic                                                                        neg_clear;
  logic                                                                        neg_compute;
  logic                                                                        neg_done;
  logic                                                                        neg_ok;
  phy_param_t                                                                  local_offer;
  rate_e                                                                       rate_target;
  logic                          [       NM-1:0]                               neg_module_mask;
  logic                          [          1:0]                               modules_log2;
  width_e                                                                      base_width;
  logic                          [   LCNT_W-1:0]                               base_lanes;
  logic                          [          2:0]                               spares;
  logic                                                                        allow_reversal;
  logic                                                                        narrow_ok;
  logic                          [          1:0]                               blk_words_log2;
  dnb_reg_pkg::partner_phy_cap_t                                               partner_cap;
  phy_param_t                                                                  peer_offer;

  // Results
  logic                                                                        start_compare;
  logic                                                                        peer_result;
  logic                                                                        result_ready;
  logic                          [          3:0]                               local_mask_a;
  logic                          [          3:0]                               local_mask_b;
  logic                          [          3:0]                               peer_mask_a;
  logic                          [          3:0]                               peer_mask_b;
  repair_rec_t                   [       NM-1:0]                               rec_local;
  repair_rec_t                   [       NM-1:0]                               rec_peer;
  logic                          [       NM-1:0]                               reversed_local;
  logic                          [       NM-1:0]                               peer_reversed;
  verdict_e                                                                    link_verdict;
  logic                          [    MOD_W-1:0]                               worst_module;
  logic                          [          3:0]                               worst_count;
  logic                                                                        f_clear;
  logic                                                                        f_save;
  logic                                                                        f_restore;

  // Lane map
  logic                                                                        map_clear;
  logic                                                                        map_set_base;
  logic                                                                        map_apply;
  logic                                                                        map_restore;
  width_e                                                                      apply_width;
  logic                                                                        map_ready;
  width_e                                                                      width;
  logic                          [       NM-1:0]                               module_active;
  logic                          [       NM-1:0][                      NP-1:0] rx_fail;
  logic                          [       NM-1:0]                               rx_half_upper;
  repair_rec_t                   [       NM-1:0]                               rx_rec;
  logic                          [       NM-1:0][dnb_reg_pkg::SPARE_CNT_W-1:0] repaired;
  dnb_reg_pkg::repair_entry_t    [       NM-1:0][ dnb_reg_pkg::MAX_SPARES-1:0] repair_map;

  logic                          [   LCNT_W-1:0]                               peer_offer_lanes_q;

  // Module failover
  logic                                                                        failover;
  verdict_e                                                                    verdict_eff;
  logic                          [       NM-1:0]                               use_mask;
  logic                                                                        lock_wait_over;
  logic                                                                        rejoin_load;
  logic                          [       NM-1:0]                               power_mask;
  logic                          [       NM-1:0]                               rejoin_clear;
  logic                          [       NM-1:0]                               fo_failed;
  logic                          [       NM-1:0][                         3:0] fo_reason;
  logic                                                                        fo_event;
  dnb_reg_pkg::status_phy_t                                                    drive_status;
  dnb_reg_pkg::ev_phy_t                                                        drive_events;
  logic                          [       NM-1:0][dnb_reg_pkg::SPARE_CNT_W-1:0] repaired_active;
  dnb_reg_pkg::repair_entry_t    [       NM-1:0][ dnb_reg_pkg::MAX_SPARES-1:0] repair_map_active;

  assign peer_offer = phy_param_t'(act_data);

  // ---------------------------------------------------------------------------------------------
  // Message acceptance (receive) and handshake engine (transmit)
  // ---------------------------------------------------------------------------------------------

  dnb_ltsm_msg_rx u_msg_rx (
      .rx_valid     (sb_train.rx_valid),
      .rx_msg       (sb_train.rx_msg),
      .rx_ready     (sb_train.rx_ready),
      .state        (state),
      .attempt      (attempt),
      .flush        (flush),
      .hold         (hold),
      .start_ok     (map_ready),
      .prev_valid   (prev_valid),
      .prev_state   (prev_state),
      .prev_attempt (prev_attempt),
      .again_ready  (again_ready),
      .act          (act),
      .act_kind     (act_kind),
      .act_module   (act_module),
      .act_info     (act_info),
      .act_data     (act_data),
      .act_attempt  (act_attempt),
      .notify       (notify),
      .again        (again),
      .stale        (stale),
      .stale_attempt(stale_attempt),
      .implied      (implied),
      .leave_retrain(leave_retrain),
      .leave_param  (leave_param)
  );

  dnb_ltsm_handshake #(
      .CFG(CFG)
  ) u_handshake (
      .clk             (clk),
      .rst_n           (rst_n),
      .state           (state),
      .state_next      (state_next),
      .attempt         (attempt),
      .state_change    (state_change),
      .act             (act),
      .act_kind        (act_kind),
      .act_module      (act_module),
      .implied         (implied),
      .again           (again),
      .again_ready     (again_ready),
      .prev_valid      (prev_valid),
      .prev_state      (prev_state),
      .prev_attempt    (prev_attempt),
      .issue_req       (issue_req),
      .issue_mreq      (issue_mreq),
      .issue_notify    (issue_notify),
      .resend_timeout  (ltsm_ctrl.resend_timeout),
      .resend_limit    (ltsm_ctrl.resend_limit),
      .resend_exhausted(resend_exhausted),
      .req_issued      (req_issued),
      .req_answered    (req_answered),
      .peer_req        (peer_req),
      .rsp_pending     (rsp_pending),
      .mreq_issued     (mreq_issued),
      .mreq_answered   (mreq_answered),
      .peer_mreq       (peer_mreq),
      .mrsp_pending    (mrsp_pending),
      .msg_module      (sb_msg_module),
      .req_info        (req_info),
      .req_data        (64'(local_offer)),
      .result_info     (result_info),
      .rec_local       (rec_local),
      .lock_mask       (sb_rx_locked),
      .notify_code     (notify_code),
      .tx_valid        (sb_train.tx_valid),
      .tx_msg          (sb_train.tx_msg),
      .tx_ready        (sb_train.tx_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------

  dnb_ltsm_fsm #(
      .CFG(CFG)
  ) u_fsm (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_en           (link_ctrl.link_en),
      .retrain_req       (link_ctrl.retrain_req),
      .sbinit_timeout    (ltsm_ctrl.sbinit_timeout),
      .mbinit_timeout    (ltsm_ctrl.mbinit_timeout),
      .mbtrain_timeout   (ltsm_ctrl.mbtrain_timeout),
      .linkinit_timeout  (ltsm_ctrl.linkinit_timeout),
      .pll_relock        (ltsm_ctrl.pll_relock),
      .lp_state_req      (rdi.lp_state_req),
      .lp_stall_ack      (rdi.lp_stall_ack),
      .sb_rx_locked      (sb_rx_locked),
      .sb_tx_align_done  (sb_tx_align_done),
      .sb_partner_restart(sb_partner_restart),
      .pll_lock          (pll_lock),
      .rx_clk_lock       (rx_clk_lock),
      .tx_pattern_cur    (phy.tx_pattern_cur),
      .tx_align_wrap     (phy.tx_align_wrap),
      .align_done        (phy.align_done),
      .rx_scr_sync       (phy.rx_scr_sync),
      .state             (state),
      .state_next        (state_next),
      .state_change      (state_change),
      .entry             (entry),
      .attempt           (attempt),
      .retrain_path_next (retrain_path_next),
      .act_phase_next    (act_phase_next),
      .prbs_next         (prbs_next),
      .flush             (flush),
      .rx_valid          (sb_train.rx_valid),
      .act               (act),
      .act_kind          (act_kind),
      .act_info          (act_info),
      .act_attempt       (act_attempt),
      .notify            (notify),
      .leave_retrain     (leave_retrain),
      .leave_param       (leave_param),
      .hold              (hold),
      .req_issued        (req_issued),
      .req_answered      (req_answered),
      .peer_req          (peer_req),
      .rsp_pending       (rsp_pending),
      .mreq_issued       (mreq_issued),
      .mreq_answered     (mreq_answered),
      .peer_mreq         (peer_mreq),
      .mrsp_pending      (mrsp_pending),
      .resend_exhausted  (resend_exhausted),
      .issue_req         (issue_req),
      .issue_mreq        (issue_mreq),
      .issue_notify      (issue_notify),
      .notify_code       (notify_code),
      .req_info          (req_info),
      .result_info       (result_info),
      .neg_sample        (neg_sample),
      .neg_clear         (neg_clear),
      .neg_compute       (neg_compute),
      .neg_done          (neg_done),
      .neg_ok            (neg_ok),
      .rate_target       (rate_target),
      .base_width        (base_width),
      .peer_phys_lanes   (peer_offer_lanes_q),
      .start_compare     (start_compare),
      .peer_result       (peer_result),
      .result_ready      (result_ready),
      .local_mask_a      (local_mask_a),
      .local_mask_b      (local_mask_b),
      .peer_mask_a       (peer_mask_a),
      .peer_mask_b       (peer_mask_b),
      .link_verdict      (verdict_eff),
      .worst_module      (worst_module),
      .worst_count       (worst_count),
      .f_clear           (f_clear),
      .f_save            (f_save),
      .f_restore         (f_restore),
      .map_clear         (map_clear),
      .map_set_base      (map_set_base),
      .map_apply         (map_apply),
      .map_restore       (map_restore),
      .apply_width       (apply_width),
      .map_ready         (map_ready),
      .width             (width),
      .module_active     (module_active),
      .lock_mask         (power_mask),
      .lock_wait_over    (lock_wait_over),
      .afe_rate          (afe_rate),
      .afe_pll_relock_req(afe_pll_relock_req),
      .sb_module_up      (sb_module_up),
      .sb_up             (sb_up),
      .train_error       (train_error),
      .trainerror_state  (trainerror_state),
      .fail_report       (fail_report)
  );

  // The partner's physical lane count from its PARAM_REQ (width comparisons of a mixed pair).
  always_ff @(posedge clk) begin
    if (!rst_n) peer_offer_lanes_q <= LCNT_W'(CFG.lanes);
    else if (neg_compute) peer_offer_lanes_q <= peer_offer.phys_lanes_cfg;
  end

  // ---------------------------------------------------------------------------------------------
  // Negotiation, results and lane map
  // ---------------------------------------------------------------------------------------------

  dnb_ltsm_negotiate #(
      .CFG(CFG)
  ) u_negotiate (
      .clk           (clk),
      .rst_n         (rst_n),
      .sample        (neg_sample),
      .link_ctrl     (link_ctrl),
      .local_offer   (local_offer),
      .clear         (neg_clear),
      .compute       (neg_compute),
      .partner_offer (peer_offer),
      .done          (neg_done),
      .ok            (neg_ok),
      .rate_target   (rate_target),
      .module_mask   (neg_module_mask),
      .modules_log2  (modules_log2),
      .base_width    (base_width),
      .base_lanes    (base_lanes),
      .spares        (spares),
      .allow_reversal(allow_reversal),
      .narrow_ok     (narrow_ok),
      .blk_words_log2(blk_words_log2),
      .partner_cap   (partner_cap)
  );

  dnb_ltsm_results #(
      .CFG(CFG)
  ) u_results (
      .clk            (clk),
      .rst_n          (rst_n),
      .state          (state),
      .state_change   (state_change),
      .lane_err_limit (ltsm_ctrl.lane_err_limit),
      .compare_length (ltsm_ctrl.compare_length),
      .start_compare  (start_compare),
      .cmp_start      (phy.cmp_start),
      .cmp_length     (phy.cmp_length),
      .cmp_err_limit  (phy.cmp_err_limit),
      .cmp_done       (phy.cmp_done),
      .cmp_lane_fail  (phy.cmp_lane_fail),
      .cmp_lane_mirror(phy.cmp_lane_mirror),
      .cmp_valid_fail (phy.cmp_valid_fail),
      .cmp_track_fail (phy.cmp_track_fail),
      .f_clear        (f_clear),
      .f_save         (f_save),
      .f_restore      (f_restore),
      .f_clear_modules(rejoin_clear),
      .module_mask    (module_active),
      .base_width     (base_width),
      .base_lanes     (base_lanes),
      .spares         (spares),
      .allow_reversal (allow_reversal),
      .narrow_ok      (narrow_ok),
      .rx_fail        (rx_fail),
      .rx_half_upper  (rx_half_upper),
      .width          (width),
      .peer_result    (peer_result),
      .peer_module    (act_module),
      .peer_info      (act_info),
      .peer_data      (act_data),
      .result_ready   (result_ready),
      .local_mask_a   (local_mask_a),
      .local_mask_b   (local_mask_b),
      .rec_local      (rec_local),
      .peer_mask_a    (peer_mask_a),
      .peer_mask_b    (peer_mask_b),
      .rec_peer       (rec_peer),
      .reversed_local (reversed_local),
      .peer_reversed  (peer_reversed),
      .link_verdict   (link_verdict),
      .worst_module   (worst_module),
      .worst_count    (worst_count)
  );

  dnb_ltsm_map #(
      .CFG(CFG)
  ) u_map (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (map_clear),
      .set_base     (map_set_base),
      .apply        (map_apply),
      .restore      (map_restore),
      .save_hard    (f_save),
      .load_active  (rejoin_load),
      .apply_width  (apply_width),
      .base_width   (base_width),
      .module_mask  (use_mask),
      .peer_reversed(peer_reversed),
      .rec_local    (rec_local),
      .rec_peer     (rec_peer),
      .rx_fail      (rx_fail),
      .rx_half_upper(rx_half_upper),
      .tx_fail      (phy.tx_fail),
      .tx_half_upper(phy.tx_half_upper),
      .tx_reversed  (phy.tx_reversed),
      .width        (width),
      .module_active(module_active),
      .ready        (map_ready),
      .rx_rec       (rx_rec)
  );

  // Module failover: the verdict between REPAIR and WIDTH (a failover goes the REPAIR way, with
  // the unrepairable modules out of the mask the map applies), rejoin and the RETRAIN lock wait.
  dnb_ltsm_failover #(
      .CFG(CFG)
  ) u_failover (
      .clk           (clk),
      .rst_n         (rst_n),
      .state         (state),
      .state_next    (state_next),
      .state_change  (state_change),
      .neg_mask      (neg_module_mask),
      .module_active (module_active),
      .rec_local     (rec_local),
      .rec_peer      (rec_peer),
      .rx_clk_lock   (rx_clk_lock),
      .tx_pattern_cur(phy.tx_pattern_cur),
      .lock_wait     (ltsm_ctrl.pll_relock),
      .lock_wait_over(lock_wait_over),
      .failover      (failover),
      .use_mask      (use_mask),
      .power_mask    (power_mask),
      .rejoin_load   (rejoin_load),
      .rejoin_clear  (rejoin_clear),
      .failed_mask   (fo_failed),
      .reason        (fo_reason),
      .failover_event(fo_event)
  );

  assign verdict_eff = failover ? VERDICT_REPAIR : link_verdict;

  // A module out of the link (failed over or idle) repairs nothing: its repair status reads 0.
  always_comb begin
    for (int m = 0; m < NM; m++) begin
      repaired_active[m]   = module_active[m] ? repaired[m] : '0;
      repair_map_active[m] = module_active[m] ? repair_map[m] : '0;
    end
  end

  dnb_ltsm_repair_status #(
      .CFG(CFG)
  ) u_repair_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_rec       (rx_rec),
      .rx_half_upper(rx_half_upper),
      .width        (width),
      .spares       (spares),
      .repaired     (repaired),
      .repair_map   (repair_map)
  );

  // ---------------------------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------------------------

  dnb_ltsm_drive #(
      .CFG(CFG)
  ) u_drive (
      .clk               (clk),
      .rst_n             (rst_n),
      .state             (state),
      .state_next        (state_next),
      .state_change      (state_change),
      .retrain_path_next (retrain_path_next),
      .act_phase_next    (act_phase_next),
      .prbs_next         (prbs_next),
      .sb_partner_restart(sb_partner_restart),
      .attempt           (attempt),
      .sb_up             (sb_up),
      .train_error       (train_error),
      .trainerror_state  (trainerror_state),
      .fail_report       (fail_report),
      .stale             (stale),
      .stale_attempt     (stale_attempt),
      .rate              (afe_rate),
      .width             (width),
      .module_active     (module_active),
      .power_mask        (power_mask),
      .reversed          (reversed_local),
      .repaired          (repaired_active),
      .repair_map        (repair_map_active),
      .partner_cap       (partner_cap),
      .eq_ctrl           (eq_ctrl),
      .tx_pattern        (phy.tx_pattern),
      .tx_data_en        (phy.tx_data_en),
      .rx_frame_en       (phy.rx_frame_en),
      .cmp_mode          (phy.cmp_mode),
      .scr_init          (phy.scr_init),
      .pl_state_sts      (rdi.pl_state_sts),
      .pl_stall_req      (rdi.pl_stall_req),
      .pl_rate           (rdi.pl_rate),
      .pl_width          (rdi.pl_width),
      .pl_modules        (rdi.pl_modules),
      .afe_mb_power      (afe_mb_power),
      .afe_tx_eq_preset  (afe_tx_eq_preset),
      .afe_rx_eq_preset  (afe_rx_eq_preset),
      .sbinit_active     (sbinit_active),
      .phy_status        (drive_status),
      .phy_events        (drive_events),
      .err_report        (err_report)
  );

  // Status and events with the module failover fields.
  always_comb begin
    phy_status           = drive_status;
    phy_status.fo_active = 4'(module_active);
    phy_status.fo_failed = 4'(fo_failed);
    phy_status.fo_neg    = 4'(neg_module_mask);
    phy_status.fo_reason = '0;
    for (int m = 0; m < NM; m++) phy_status.fo_reason[m] = fo_reason[m];
    phy_events                 = drive_events;
    phy_events.module_failover = fo_event;
  end

  // Remaining logical PHY controls.
  assign phy.rate           = afe_rate;
  assign phy.width          = width;
  assign phy.module_active  = module_active;
  assign phy.blk_words_log2 = blk_words_log2;
  assign phy.scr_en         = 1'b1;
  assign phy.rx_fail        = rx_fail;
  assign phy.rx_half_upper  = rx_half_upper;

  (* maybe_unused *) logic unused_signals;
  assign unused_signals = ^{entry, modules_log2, phy.cmp_lane_skew};

endmodule
