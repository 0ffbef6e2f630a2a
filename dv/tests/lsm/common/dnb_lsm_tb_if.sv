// dnb_lsm_tb_if: testbench view of one dnb_adapter_lsm (RF-control): every port as a plain
// signal, the sideband LINKMGMT class and the link status bundle mirrored by the harness. The
// environment drives the inputs after the falling clock edge and samples every signal shortly
// before the next rising edge, so each sampled value is the one the LSM sees at that edge.
interface dnb_lsm_tb_if;

  import dnb_pkg::*;
  import dnb_reg_pkg::*;

  logic                                   clk;
  logic                                   rst_n;
  // RDI state handshake and receive activity
  rdi_req_e                               lp_state_req;
  rdi_sts_e                               pl_state_sts;
  logic                                   pl_stall_req;
  logic                                   lp_stall_ack;
  logic                                   mb_rx_valid;
  logic                                   mb_rx_frame_err;
  // LINKMGMT sideband class (the environment is the sideband controller)
  logic                                   sb_tx_valid;
  logic                                   sb_tx_ready;
  sb_msg_t                                sb_tx_msg;
  logic                                   sb_rx_valid;
  logic                                   sb_rx_ready;
  sb_msg_t                                sb_rx_msg;
  // Link status bundle
  logic                                   link_up;
  logic                                   credits_load;
  credits_t                               partner_pools;
  flit_fmt_e                              link_flit_fmt;
  logic             [                3:0] epoch;
  logic                                   width_mismatch;
  logic                                   proto_down_req;
  // Retry engine control and status
  flit_fmt_e                              flit_fmt;
  logic                                   fec;
  logic                                   link_active;
  logic                                   tx_hold;
  logic                                   link_reset;
  logic                                   retry_empty;
  logic                                   rx_all_acked;
  logic                                   escalate_retrain;
  logic                                   escalate_linkerror;
  // Gearbox control and status
  logic                                   tx_open;
  logic                                   tx_idle;
  logic                                   rx_run;
  logic             [                2:0] gran_code;
  // FDI transmit activity
  logic                                   fdi_lp_valid;
  // Control
  ctrl_link_t                             link_ctrl;
  logic             [        TIMER_W-1:0] lsm_timeout;
  logic                                   fec_req;
  logic             [        TIMER_W-1:0] resend_timeout;
  logic             [        LIMIT_W-1:0] resend_limit;
  partner_phy_cap_t                       phy_partner;
  logic             [ATTEMPT_FIELD_W-1:0] phy_attempt;
  // Status, events and error report
  status_adapter_t                        status;
  logic                                   evt_pm_entry;
  logic                                   evt_pm_exit;
  logic                                   evt_stale_msg;
  logic                                   evt_pm_abort;
  logic                                   evt_pm_resend;
  err_report_t                            err_report;

endinterface
