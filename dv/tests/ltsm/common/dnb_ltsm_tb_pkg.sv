// dnb_ltsm_tb_pkg: unit testbench of the link training state machine (dnb_ltsm) against a
// partner model. Holds the records that carry the unit's outputs (sampled before each rising
// clock edge) and its inputs (applied at the edge), the negotiation result record, and the classes
// of the environment: reference rules, logger, scenario knobs, sideband controller model, partner
// LTSM model, logical PHY model, AFE PLL model, checker and the environment that steps them all
// once per cycle. Expected values come from the specification chapters "Link training state
// machine", "Sideband controller" and "Logical PHY"; nothing is taken from the unit's internals.
// Configuration: Baseband-DFE (two modules of 64 lanes and 4 spares).
package dnb_ltsm_tb_pkg;

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_reg_pkg::*;

  localparam cfg_t CFG = CFG_BASEBAND_DFE;
  localparam int NM = CFG.num_modules;
  localparam int NP = CFG.lanes + CFG.spares;
  localparam int NL = CFG.lanes;
  localparam int NS = CFG.spares;
  localparam int RDI_B = NM * CFG.lanes * CFG.word_w / 8;  // bytes per RDI word

  // Unit outputs, sampled before a rising edge of clk.
  typedef struct packed {
    logic                  sb_tx_valid;
    sb_msg_t               sb_tx_msg;
    logic                  sb_rx_ready;
    logic                  sbinit_active;
    logic [NM-1:0]         sb_module_up;
    logic                  sb_up;
    rate_e                 afe_rate;
    logic                  afe_pll_relock_req;
    logic [NM*4-1:0]       afe_tx_eq_preset;
    logic [NM*4-1:0]       afe_rx_eq_preset;
    logic [NM*2-1:0]       afe_mb_power;
    rate_e                 rate;
    width_e                width;
    logic [NM-1:0]         module_active;
    logic [1:0]            blk_words_log2;
    logic                  scr_en;
    logic                  scr_init;
    train_pattern_e        tx_pattern;
    logic                  tx_data_en;
    logic [NM-1:0]         tx_reversed;
    logic [NM-1:0]         tx_half_upper;
    logic [NM-1:0][NP-1:0] tx_fail;
    logic [NM-1:0]         rx_half_upper;
    logic [NM-1:0][NP-1:0] rx_fail;
    logic                  rx_frame_en;
    cmp_mode_e             cmp_mode;
    logic                  cmp_start;
    logic [23:0]           cmp_length;
    logic [15:0]           cmp_err_limit;
    rdi_sts_e              pl_state_sts;
    logic                  pl_stall_req;
    rate_e                 pl_rate;
    width_e                pl_width;
    logic [3:0]            pl_modules;
    status_phy_t           phy_status;
    ev_phy_t               phy_events;
    err_report_t           err_report;
  } ltsm_out_t;

  // Unit inputs, applied at a rising edge of clk (the unit sees them during the next cycle).
  // rx_clk_lock is the forwarded-clock lock as the logical PHY receive gives it (synchronized).
  typedef struct packed {
    logic                  sb_tx_ready;
    logic                  sb_rx_valid;
    sb_msg_t               sb_rx_msg;
    logic [NM-1:0]         sb_rx_locked;
    logic [NM-1:0]         sb_tx_align_done;
    logic [1:0]            sb_msg_module;
    logic                  sb_partner_restart;
    logic                  afe_pll_lock;
    logic [NM-1:0]         rx_clk_lock;
    train_pattern_e        tx_pattern_cur;
    logic                  tx_align_wrap;
    logic                  cmp_done;
    logic [NM-1:0][NP-1:0] cmp_lane_fail;
    logic [NM-1:0][NP-1:0] cmp_lane_mirror;
    logic [NM-1:0][NP-1:0] cmp_lane_skew;
    logic [NM-1:0]         cmp_valid_fail;
    logic [NM-1:0]         cmp_track_fail;
    logic                  align_done;
    logic                  rx_scr_sync;
    rdi_req_e              lp_state_req;
    logic                  lp_stall_ack;
    ctrl_link_t            link_ctrl;
    ctrl_ltsm_t            ltsm_ctrl;
    ctrl_eq_t              eq_ctrl;
  } ltsm_in_t;

  // Result of the capability negotiation of MBINIT.PARAM, as the local die computes it.
  typedef struct {
    bit     ok;
    rate_e  rate;
    int     m;
    int     lb;
    int     sc;
    width_e width;
    int     blk;
    bit     rev_allowed;
  } neg_t;

  // Acceptance of the message at the head of the TRAIN receive queue (ACC_AGAIN: a request of the
  // handshake that led into the state, answered again).
  typedef enum int {
    ACC_WAIT,
    ACC_ACT,
    ACC_STALE,
    ACC_NOTIFY,
    ACC_AGAIN
  } acc_e;

  // How the partner model stops answering in its silent state.
  typedef enum int {
    SIL_NONE,
    SIL_ALL,  // sends nothing and answers nothing
    SIL_NO_RSP,  // sends its own requests, answers none
    SIL_NO_OWN,  // answers, never sends its own request
    SIL_RES_MOD1  // answers everything except the result request of module 1
  } silent_e;

  // A record of one message seen on the unit's TRAIN interface.
  typedef struct {
    longint      cycle;
    sb_msg_t     msg;
    ltsm_state_e state;
    logic [7:0]  attempt;
    acc_e        acc;
  } msg_rec_t;

  typedef struct {
    longint      cycle;
    ltsm_state_e state;
  } trans_rec_t;

  typedef struct {
    longint      cycle;
    err_report_t rep;
  } err_rec_t;

  typedef struct {
    longint      cycle;
    cmp_mode_e   mode;
    ltsm_state_e state;
  } cmp_rec_t;

  typedef struct {
    longint cycle;
    rate_e  rate;
  } relock_rec_t;

  // A message the partner model sends on entry to a state (delay cycles later), ahead of its own
  // requests.
  typedef struct {
    ltsm_state_e in_state;
    logic [7:0]  code;
    int          attempt_delta;
    logic [39:0] info;
    int          delay;
  } inject_t;

  `include "dnb_ltsm_log.svh"
  `include "dnb_ltsm_ref.svh"
  `include "dnb_ltsm_scn.svh"
  `include "dnb_ltsm_sb_model.svh"
  `include "dnb_ltsm_partner.svh"
  `include "dnb_ltsm_phy_model.svh"
  `include "dnb_ltsm_afe_model.svh"
  `include "dnb_ltsm_checker.svh"
  `include "dnb_ltsm_env.svh"

endpackage
