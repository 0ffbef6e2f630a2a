// dnb_regs_status: status registers (LINK_STATUS, LINK_PARAMS, TRAIN_STATUS, LANE_REPAIR,
// REPAIR_MAP_M<m>, PARTNER_*, LANE_ERR) and the status-edge interrupt causes.
//
// Function: the status record of the units is registered once (status_q, a datapath register
//   that follows the inputs every cycle); every status read value is a field placement of it.
//   LINK_STATUS.PARTNER_VALID = phy.partner.valid & adapter.partner.valid. Fields of module
//   slots the configuration lacks read 0. LANE_ERR reads 0 for a selection outside the
//   configuration (module >= num_modules or lane >= lanes + spares). Edge detection on the
//   registered link_up and width_mismatch (previous values reset to 0) gives the LINK_UP,
//   LINK_DOWN and WIDTH_MISMATCH causes.
// Latency: a status change of cycle n is readable from cycle n + 1; the edge causes pulse in
//   cycle n + 1.
// Handshakes: none.
module dnb_regs_status #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // lclk domain
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    // Status of the units and the lane select in force
    input  dnb_reg_pkg::status_t                                       status,
    input  logic                 [      dnb_reg_pkg::MODULE_IDX_W-1:0] sel_module,
    input  logic                 [        dnb_reg_pkg::LANE_IDX_W-1:0] sel_lane,
    // Registered link state (for the first-error capture)
    output logic                 [dnb_reg_pkg::LTSM_STATE_FIELD_W-1:0] ltsm_state_q,
    output dnb_pkg::lsm_state_e                                        lsm_state_q,
    output dnb_pkg::rate_e                                             rate_q,
    output dnb_pkg::flit_fmt_e                                         format_q,
    output logic                                                       link_up_q,
    // Interrupt causes
    output logic                                                       link_up_rise,
    output logic                                                       link_up_fall,
    output logic                                                       width_mismatch_rise,
    // Read values
    output dnb_regs_pkg::word_t                                        rd_link_status,
    output dnb_regs_pkg::word_t                                        rd_link_params,
    output dnb_regs_pkg::word_t                                        rd_train_status,
    output dnb_regs_pkg::word_t                                        rd_lane_repair,
    output dnb_regs_pkg::word_t  [  dnb_reg_pkg::NUM_MODULE_SLOTS-1:0] rd_repair_map,
    output dnb_regs_pkg::word_t                                        rd_partner_cap_phy,
    output dnb_regs_pkg::word_t                                        rd_partner_link,
    output dnb_regs_pkg::word_t                                        rd_partner_pools0,
    output dnb_regs_pkg::word_t                                        rd_partner_pools1,
    output dnb_regs_pkg::word_t                                        rd_lane_err,
    // Module failover region
    output dnb_regs_pkg::word_t                                        rd_failover_status,
    output dnb_regs_pkg::word_t                                        rd_failover_reason
);

  localparam int NMS = dnb_reg_pkg::NUM_MODULE_SLOTS;
  localparam int LANES_PER_MODULE = CFG.lanes + CFG.spares;

  dnb_reg_pkg::status_t st_q;
  logic                 link_up_prev_q;
  logic                 width_mismatch_prev_q;

  // Datapath register: follows the status inputs every cycle.
  always_ff @(posedge clk) begin
    st_q <= status;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_prev_q        <= 1'b0;
      width_mismatch_prev_q <= 1'b0;
    end else begin
      link_up_prev_q        <= st_q.adapter.link_up;
      width_mismatch_prev_q <= st_q.adapter.width_mismatch;
    end
  end

  assign ltsm_state_q        = st_q.phy.ltsm_state;
  assign lsm_state_q         = st_q.adapter.lsm_state;
  assign rate_q              = st_q.phy.rate;
  assign format_q            = st_q.adapter.format;
  assign link_up_q           = st_q.adapter.link_up;
  assign link_up_rise        = st_q.adapter.link_up && !link_up_prev_q;
  assign link_up_fall        = !st_q.adapter.link_up && link_up_prev_q;
  assign width_mismatch_rise = st_q.adapter.width_mismatch && !width_mismatch_prev_q;

  // ---------------------------------------------------------------------------------------------
  // Read values
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    rd_link_status = '0;
    rd_link_status[dnb_reg_pkg::LINK_STATUS_LINK_UP_LSB] = st_q.adapter.link_up;
    rd_link_status[dnb_reg_pkg::LINK_STATUS_WIDTH_MISMATCH_LSB] = st_q.adapter.width_mismatch;
    rd_link_status[dnb_reg_pkg::LINK_STATUS_PARTNER_VALID_LSB] = st_q.phy.partner.valid &&
        st_q.adapter.partner.valid;
    rd_link_status[dnb_reg_pkg::LINK_STATUS_SB_UP_LSB] = st_q.phy.sb_up;
    rd_link_status[dnb_reg_pkg::LINK_STATUS_LTSM_STATE_LSB+:dnb_reg_pkg::LINK_STATUS_LTSM_STATE_W] =
        st_q.phy.ltsm_state;
    rd_link_status[dnb_reg_pkg::LINK_STATUS_LSM_STATE_LSB+:dnb_reg_pkg::LINK_STATUS_LSM_STATE_W] =
        st_q.adapter.lsm_state;
  end

  always_comb begin
    rd_link_params = '0;
    rd_link_params[dnb_reg_pkg::LINK_PARAMS_RATE_LSB+:dnb_reg_pkg::LINK_PARAMS_RATE_W] =
        st_q.phy.rate;
    rd_link_params[dnb_reg_pkg::LINK_PARAMS_FORMAT_LSB+:dnb_reg_pkg::LINK_PARAMS_FORMAT_W] =
        st_q.adapter.format;
    rd_link_params[dnb_reg_pkg::LINK_PARAMS_WIDTH_LSB+:dnb_reg_pkg::LINK_PARAMS_WIDTH_W] =
        st_q.phy.width;
    rd_link_params[dnb_reg_pkg::LINK_PARAMS_MODULE_MASK_LSB+:
                   dnb_reg_pkg::LINK_PARAMS_MODULE_MASK_W] = st_q.phy.module_mask;
    rd_link_params[dnb_reg_pkg::LINK_PARAMS_ACTIVE_LANES_LSB+:
                   dnb_reg_pkg::LINK_PARAMS_ACTIVE_LANES_W] = st_q.phy.active_lanes;
  end

  // Module failover region: active, failed-over and negotiated masks; one reason per module.
  always_comb begin
    rd_failover_status = '0;
    rd_failover_status[dnb_reg_pkg::FAILOVER_STATUS_ACTIVE_LSB+:NMS] = st_q.phy.fo_active;
    rd_failover_status[dnb_reg_pkg::FAILOVER_STATUS_FAILED_LSB+:NMS] = st_q.phy.fo_failed;
    rd_failover_status[dnb_reg_pkg::FAILOVER_STATUS_NEG_LSB+:NMS] = st_q.phy.fo_neg;
    rd_failover_reason = '0;
    for (int m = 0; m < NMS; m++) begin
      rd_failover_reason[m*dnb_reg_pkg::FAILOVER_REASON_W+:dnb_reg_pkg::FAILOVER_REASON_W] =
          st_q.phy.fo_reason[m];
    end
  end

  always_comb begin
    rd_train_status = '0;
    rd_train_status[dnb_reg_pkg::TRAIN_STATUS_ATTEMPT_LSB+:dnb_reg_pkg::TRAIN_STATUS_ATTEMPT_W] =
        st_q.phy.attempt;
    rd_train_status[dnb_reg_pkg::TRAIN_STATUS_REVERSED_LSB+:dnb_reg_pkg::TRAIN_STATUS_REVERSED_W] =
        st_q.phy.reversed;
    rd_train_status[dnb_reg_pkg::TRAIN_STATUS_TRAINERROR_STATE_LSB+:
                    dnb_reg_pkg::TRAIN_STATUS_TRAINERROR_STATE_W] = st_q.phy.trainerror_state;
  end

  always_comb begin
    rd_lane_repair = '0;
    rd_repair_map  = '0;
    for (int m = 0; m < NMS; m++) begin
      if (m < CFG.num_modules) begin
        rd_lane_repair[dnb_reg_pkg::LANE_REPAIR_FIELD_STRIDE*m+:dnb_reg_pkg::LANE_REPAIR_COUNT_W] =
            st_q.phy.repaired[m];
        for (int k = 0; k < dnb_reg_pkg::MAX_SPARES; k++) begin
          rd_repair_map[m][dnb_reg_pkg::REPAIR_MAP_ENTRY_STRIDE*k+:dnb_reg_pkg::REPAIR_MAP_LANE_W] =
              st_q.phy.repair_map[m][k].lane;
          rd_repair_map[m][dnb_reg_pkg::REPAIR_MAP_ENTRY_STRIDE*k+
                           dnb_reg_pkg::REPAIR_MAP_VALID_OFS] = st_q.phy.repair_map[m][k].valid;
        end
      end
    end
  end

  always_comb begin
    rd_partner_cap_phy = '0;
    rd_partner_cap_phy[dnb_reg_pkg::CAP_PHY_MODULES_LSB+:dnb_reg_pkg::CAP_PHY_MODULES_W] =
        st_q.phy.partner.modules;
    rd_partner_cap_phy[dnb_reg_pkg::CAP_PHY_LANES_LSB+:dnb_reg_pkg::CAP_PHY_LANES_W] =
        st_q.phy.partner.lanes;
    rd_partner_cap_phy[dnb_reg_pkg::CAP_PHY_SPARES_LSB+:dnb_reg_pkg::CAP_PHY_SPARES_W] =
        st_q.phy.partner.spares;
    rd_partner_cap_phy[dnb_reg_pkg::CAP_PHY_WORD_W_LSB+:dnb_reg_pkg::CAP_PHY_WORD_W_W] =
        st_q.phy.partner.word_w;
    rd_partner_cap_phy[dnb_reg_pkg::CAP_PHY_MAX_RATE_LSB+:dnb_reg_pkg::CAP_PHY_MAX_RATE_W] =
        st_q.phy.partner.max_rate;
    rd_partner_cap_phy[dnb_reg_pkg::CAP_PHY_PKG_STYLE_LSB+:dnb_reg_pkg::CAP_PHY_PKG_STYLE_W] =
        st_q.phy.partner.pkg_style;
  end

  always_comb begin
    rd_partner_link = '0;
    rd_partner_link[dnb_reg_pkg::PARTNER_LINK_FORMATS_LSB+:dnb_reg_pkg::PARTNER_LINK_FORMATS_W] =
        st_q.adapter.partner.formats;
    rd_partner_link[dnb_reg_pkg::PARTNER_LINK_STACK_ID_LSB] = st_q.adapter.partner.stack_id;
    rd_partner_link[dnb_reg_pkg::PARTNER_LINK_AXI_DATA_W_LSB+:
                    dnb_reg_pkg::PARTNER_LINK_AXI_DATA_W_W] = st_q.phy.partner.axi_data_w;
  end

  always_comb begin
    rd_partner_pools0 = '0;
    rd_partner_pools0[dnb_reg_pkg::POOLS0_WREQ_HDR_LSB+:dnb_reg_pkg::POOL_FIELD_W] =
        st_q.adapter.partner.pools.wreq_hdr;
    rd_partner_pools0[dnb_reg_pkg::POOLS0_WREQ_DATA_LSB+:dnb_reg_pkg::POOL_FIELD_W] =
        st_q.adapter.partner.pools.wreq_data;
    rd_partner_pools0[dnb_reg_pkg::POOLS0_RREQ_HDR_LSB+:dnb_reg_pkg::POOL_FIELD_W] =
        st_q.adapter.partner.pools.rreq_hdr;
    rd_partner_pools0[dnb_reg_pkg::POOLS0_RSP_HDR_LSB+:dnb_reg_pkg::POOL_FIELD_W] =
        st_q.adapter.partner.pools.rsp_hdr;
    rd_partner_pools1 = '0;
    rd_partner_pools1[dnb_reg_pkg::POOLS1_RSP_DATA_LSB+:dnb_reg_pkg::POOL_FIELD_W] =
        st_q.adapter.partner.pools.rsp_data;
    rd_partner_pools1[dnb_reg_pkg::POOLS1_STRM_DATA_LSB+:dnb_reg_pkg::POOL_FIELD_W] =
        st_q.adapter.partner.pools.strm_data;
  end

  // LANE_ERR: the PHY's count of the selected lane, 0 for a selection the configuration lacks.
  logic sel_in_range;

  assign sel_in_range = (int'(sel_module) < CFG.num_modules) && (int'(sel_lane) < LANES_PER_MODULE);

  always_comb begin
    rd_lane_err = '0;
    if (sel_in_range) begin
      rd_lane_err[dnb_reg_pkg::LANE_ERR_COUNT_LSB+:dnb_reg_pkg::LANE_ERR_COUNT_W] =
          st_q.phy.lane_err_count;
    end
  end

endmodule
