// dnb_lsm_px: parameter exchange and active handshake of the adapter link state manager.
// Function: the phases RESET.IDLE, TRAIN, PARAM, ACTIVATE and L2's ACTIVE handshake: sends
//   LM_PARAM_REQ and LM_ACTIVE_REQ with their resends, answers the partner's, records its
//   parameters (dnb_lsm_param: format selection PX2, check PX3, pools, stack ID, granule G) and
//   the implied responses; fixes the format and G at RESET.ACTIVATE and the width-conversion
//   values at link up. Drives the link status bundle (link_up, credits_load, epoch, format,
//   width_mismatch, narrow_log2, fec), the adapter status and the format, FEC and granule
//   controls. FEC (PX5) is asked for when fec_req is set, the configuration has F256 and F256 is
//   offered, and is in use when the partner asks too and F256 is the selected format.
// Latency: proposals are combinational; recorded values and flags are registered (t+1).
// Handshakes: none of its own (messages through the LINKMGMT unit).
module dnb_lsm_px #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // Shared LSM state and this unit's proposal
           dnb_lsm_state_if.px_unit                                     st,
           dnb_lsm_act_if.unit                                          px_act,
    // RDI state and receive activity for the implied LM_ACTIVE_RSP
    input  dnb_pkg::rdi_sts_e                                           pl_state_sts,
    input  logic                                                        mb_rx_valid,
    input  logic                                                        mb_rx_frame_err,
    // Control: LINK_EN, the format mask and the local stack ID (register block)
    input  logic                                                        link_en,
    input  logic                          [    dnb_pkg::FMT_MASK_W-1:0] format_mask,
    input  logic                                                        local_stack_id,
    input  logic                                                        fec_req,
    // The partner's capabilities from training: only valid and the protocol data width are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dnb_reg_pkg::partner_phy_cap_t                               phy_partner,
    /* verilator lint_on UNUSEDSIGNAL */
    // Link status bundle toward the protocol layer
           dnb_link_if.lsm                                              link,
    // Format and granule toward the retry engine and the gearboxes
    output dnb_pkg::flit_fmt_e                                          flit_fmt,
    output logic                                                        fec,
    output logic                          [dnb_lsm_pkg::RDI_CODE_W-1:0] gran_code,
    // Status
    output dnb_reg_pkg::status_adapter_t                                status
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_pkg::*;

  localparam logic LOCAL_FDI_256 = (CFG.fdi_bytes == F256_BYTES);
  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != 0;

  // Handshake flags and the values fixed for the time the link is up
  logic                          peer_act_q;  // partner's LM_ACTIVE_REQ answered
  logic                          own_act_q;  // own LM_ACTIVE_REQ answered (or implied)
  logic                          late_rsp_q;  // the real LM_ACTIVE_RSP is still to come
  flit_fmt_e                     sel_fmt_q;
  logic                          fec_q;
  logic      [   RDI_CODE_W-1:0] gran_code_q;
  logic                          width_mismatch_q;
  logic      [NARROW_LOG2_W-1:0] narrow_log2_q;
  logic      [      EPOCH_W-1:0] epoch_q;
  logic                          credits_load_q;

  // -------------------------------------------------------------------------------------------
  // Parameter record
  // -------------------------------------------------------------------------------------------

  logic                          paused;
  logic                          mb_seen;
  logic      [   FMT_MASK_W-1:0] local_mask;
  logic      [   FMT_MASK_W-1:0] head_sel;
  logic                          partner_valid;
  logic      [   FMT_MASK_W-1:0] partner_formats;
  logic                          partner_stack_id;
  credits_t                      partner_pools;
  logic      [   RDI_CODE_W-1:0] param_gran_code;
  logic                          local_fec;
  logic                          sel_fec;
  logic                          own_rsp;
  logic      [   FMT_MASK_W-1:0] sel_mask;
  logic                          rsp_mismatch;
  lm_param_t                     offer_data;
  logic                          a_record_req;
  logic                          a_own_rsp;
  logic      [   FMT_MASK_W-1:0] a_own_rsp_fmt;
  logic                          a_peer_act;
  logic                          a_own_act;
  logic                          a_implied;

  // RESET.PARAM and RESET.ACTIVATE pause while the PHY retrains: no message is sent.
  assign paused = (pl_state_sts == RDI_STS_RETRAIN);
  // A good mainband word: the partner is ACTIVE, so it has received this die's LM_ACTIVE_RSP.
  assign mb_seen = mb_rx_valid && !mb_rx_frame_err;
  assign local_mask = format_mask & CFG.formats;
  assign local_fec = HAS_F256 && fec_req && ((local_mask & FMT_MASK_F256) != '0);
  // Selection for the answer to the partner's LM_PARAM_REQ at the head.
  assign head_sel = fmt_select(
      local_mask, st.head_param.formats, st.head_param.fdi_256 == LOCAL_FDI_256
  );

  dnb_lsm_param #(
      .CFG(CFG)
  ) u_param (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (st.enter && (st.phase_d == PH_PARAM)),
      .record_req      (a_record_req),
      .req_data        (st.head_param),
      .record_rsp      (a_own_rsp),
      .rsp_formats     (a_own_rsp_fmt),
      .local_mask      (local_mask),
      .local_stack_id  (local_stack_id),
      .local_fec       (local_fec),
      .partner_valid   (partner_valid),
      .partner_formats (partner_formats),
      .partner_stack_id(partner_stack_id),
      .partner_pools   (partner_pools),
      .gran_code       (param_gran_code),
      .sel_fec         (sel_fec),
      .rsp_valid       (own_rsp),
      .sel_mask        (sel_mask),
      .rsp_mismatch    (rsp_mismatch),
      .own_data        (offer_data)
  );

  // The partner's protocol data width cannot be converted (chapter "Protocol layer", section
  // "Data-width conversion", DW3; equal widths convert): only then does the protocol layer
  // answer SLVERR.
  logic                     partner_width_unconvertible;
  // log2 of the local over the partner's data width when the partner's is narrower (converters)
  logic [NARROW_LOG2_W-1:0] partner_narrow_log2;
  assign partner_width_unconvertible = phy_partner.valid && !width_convertible(
      CFG.axi_data_w, int'(phy_partner.axi_data_w)
  );
  assign partner_narrow_log2 = phy_partner.valid ? narrow_code(
      CFG.axi_data_w, int'(phy_partner.axi_data_w)
  ) : '0;

  // -------------------------------------------------------------------------------------------
  // RESET.IDLE and RESET.TRAIN
  // -------------------------------------------------------------------------------------------

  lsm_act_t act_reset;

  always_comb begin
    act_reset = '0;
    if (st.ph[PH_IDLE]) begin
      if (st.h_linkerror) begin
        act_reset.pop = 1'b1;  // ignored in RESET
      end
      if (link_en && !link.proto_down_req) begin
        act_reset.go  = 1'b1;
        act_reset.nxt = PH_TRAIN;
      end
    end
    if (st.ph[PH_TRAIN]) begin
      if (st.h_linkerror) begin
        act_reset.pop = 1'b1;
      end
      if ((pl_state_sts == RDI_STS_ACTIVE) && st.can_send) begin
        act_reset.snd     = 1'b1;
        act_reset.snd_msg = lm_idx(LM_PARAM_REQ);
        act_reset.snd_sel = SD_OFFER;
        act_reset.go      = 1'b1;
        act_reset.nxt     = PH_PARAM;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // RESET.PARAM: the parameter exchange
  // -------------------------------------------------------------------------------------------

  lsm_act_t act_param;
  logic     fmt_head_err;
  logic     resends_out;
  logic     param_timeout;

  // The phase's two error rows, in the order of the transition table: no common format (the
  // partner's LM_PARAM_RSP selects another format than this die's, PX3; or the partner's
  // LM_PARAM_REQ at the head shares no format with this die's offer, PX2, read only while the
  // handshake is not complete, as is the answer to it below), then the timeout (the handshake
  // timer, or the resend timer with the resends used up). When both hold in one cycle, no common
  // format acts (LINKERROR, the pop, the reason of LM_LINKERROR) and the timeout is reported with
  // it as perr, so that the report of the cycle carries both. Without a format error, a REQ or
  // RSP received in the cycle the resends run out is taken first and the timeout holds in the
  // next cycle (the handshake timer's expiry goes before it).
  assign fmt_head_err  = st.h_param_req && (head_sel == '0) && !(partner_valid && own_rsp);
  assign resends_out   = st.resend_expired && !own_rsp && !st.resend_left;
  assign param_timeout = st.lsm_expired || resends_out;

  always_comb begin
    act_param     = '0;
    a_record_req  = 1'b0;
    a_own_rsp     = 1'b0;
    a_own_rsp_fmt = sel_mask;
    if (st.ph[PH_PARAM]) begin
      if (rsp_mismatch || fmt_head_err) begin
        act_param.pop           = fmt_head_err;
        act_param.le            = 1'b1;
        act_param.le_report     = 1'b1;
        act_param.le_code       = ERR_NO_COMMON_FORMAT;
        act_param.le_ctx_kind   = rsp_mismatch ? CTX_FMT_PARTNER : CTX_FMT_HEAD;
        act_param.perr          = param_timeout;
        act_param.perr_code     = ERR_PARAM_TIMEOUT;
        act_param.perr_ctx_kind = CTX_STATE_MSG;
        act_param.perr_ctx_msg  = lm_idx(LM_PARAM_REQ);
      end else if (st.lsm_expired) begin
        act_param.le         = 1'b1;
        act_param.le_report  = 1'b1;
        act_param.le_code    = ERR_PARAM_TIMEOUT;
        act_param.le_ctx_msg = lm_idx(LM_PARAM_REQ);
      end else if (partner_valid && own_rsp) begin
        if (st.can_send && !paused) begin
          act_param.snd     = 1'b1;
          act_param.snd_msg = lm_idx(LM_ACTIVE_REQ);
          act_param.go      = 1'b1;
          act_param.nxt     = PH_ACTIVATE;
        end
      end else if (st.h_param_req) begin
        if (st.can_send && !paused) begin
          act_param.pop     = 1'b1;
          a_record_req      = 1'b1;
          act_param.snd     = 1'b1;
          act_param.snd_msg = lm_idx(LM_PARAM_RSP);
          act_param.snd_sel = SD_OFFER_SEL;
        end
      end else if (st.h_param_rsp) begin
        act_param.pop = 1'b1;
        a_own_rsp     = 1'b1;
        a_own_rsp_fmt = st.head_param.formats;
      end else if (st.w_active_req && partner_valid) begin
        // The partner is in RESET.ACTIVATE: it has the answer to this die's request, whose
        // own answer (behind this message in the queue, or lost) is implied.
        a_own_rsp = 1'b1;
      end else if (resends_out) begin
        act_param.le         = 1'b1;
        act_param.le_report  = 1'b1;
        act_param.le_code    = ERR_PARAM_TIMEOUT;
        act_param.le_ctx_msg = lm_idx(LM_PARAM_REQ);
      end else if (st.resend_expired && !own_rsp && st.can_send && !paused) begin
        act_param.snd     = 1'b1;
        act_param.snd_msg = lm_idx(LM_PARAM_REQ);
        act_param.snd_sel = SD_OFFER;
        act_param.resend  = 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // RESET.ACTIVATE and L2's ACTIVE handshake
  // -------------------------------------------------------------------------------------------

  lsm_act_t act_activate;
  logic     l2;

  assign l2 = st.ph[PH_L2_ACTIVATE];

  always_comb begin
    act_activate = '0;
    a_peer_act   = 1'b0;
    a_own_act    = 1'b0;
    a_implied    = 1'b0;
    if (st.ph[PH_ACTIVATE] || st.ph[PH_L2_ACTIVATE]) begin
      if (st.lsm_expired) begin
        act_activate.le         = 1'b1;
        act_activate.le_report  = 1'b1;
        act_activate.le_code    = !l2 ? ERR_PARAM_TIMEOUT : ERR_PM_TIMEOUT;
        act_activate.le_ctx_msg = lm_idx(LM_ACTIVE_REQ);
      end else if (l2 && st.h_param_req) begin
        // The partner lost its state: link down, then the exchange anew (the REQ waits).
        act_activate.go  = 1'b1;
        act_activate.nxt = PH_TRAIN;
      end else if (peer_act_q && (own_act_q || mb_seen)) begin
        act_activate.go      = 1'b1;
        act_activate.nxt     = PH_RUN;
        a_implied            = !own_act_q;
        act_activate.pm_exit = l2;
        // PX4: the link comes up, and a protocol width mismatch is reported once per link up.
        if (!l2 && partner_width_unconvertible) begin
          act_activate.perr          = 1'b1;
          act_activate.perr_code     = ERR_WIDTH_MISMATCH;
          act_activate.perr_ctx_kind = CTX_WIDTH;
        end
      end else if (st.h_param_req) begin
        if (st.can_send && !paused) begin
          act_activate.pop     = 1'b1;
          act_activate.snd     = 1'b1;
          act_activate.snd_msg = lm_idx(LM_PARAM_RSP);
          act_activate.snd_sel = SD_OFFER_FMT;
        end
      end else if (st.h_active_req) begin
        if (st.can_send && !paused) begin
          act_activate.pop     = 1'b1;
          act_activate.snd     = 1'b1;
          act_activate.snd_msg = lm_idx(LM_ACTIVE_RSP);
          a_peer_act           = 1'b1;
        end
      end else if (st.h_active_rsp) begin
        act_activate.pop = 1'b1;
        a_own_act        = 1'b1;
      end else if (st.h_wake_req) begin
        if (st.can_send) begin
          act_activate.pop     = 1'b1;
          act_activate.snd     = 1'b1;
          act_activate.snd_msg = lm_idx(LM_WAKE_RSP);
        end
      end else if (st.h_wake_rsp) begin
        act_activate.pop = 1'b1;
      end else if (st.resend_expired && !own_act_q) begin
        if (!st.resend_left && !l2) begin
          act_activate.le         = 1'b1;
          act_activate.le_report  = 1'b1;
          act_activate.le_code    = ERR_PARAM_TIMEOUT;
          act_activate.le_ctx_msg = lm_idx(LM_ACTIVE_REQ);
        end else if (st.resend_left && st.can_send && !paused) begin
          act_activate.snd     = 1'b1;
          act_activate.snd_msg = lm_idx(LM_ACTIVE_REQ);
          act_activate.resend  = 1'b1;
        end
      end
    end
  end

  assign px_act.act = act_reset | act_param | act_activate;

  // -------------------------------------------------------------------------------------------
  // Flags
  // -------------------------------------------------------------------------------------------

  logic peer_act_d;
  logic own_act_d;
  logic late_rsp_d;
  logic up_d;

  assign up_d = phase_up(st.phase_d);

  always_comb begin
    peer_act_d = peer_act_q || a_peer_act;
    own_act_d  = own_act_q || a_own_act;
    if (st.enter && ((st.phase_d == PH_ACTIVATE) || (st.phase_d == PH_L2_ACTIVATE))) begin
      peer_act_d = 1'b0;
      own_act_d  = 1'b0;
    end
  end

  always_comb begin
    late_rsp_d = (late_rsp_q || a_implied) && !st.act.late_clear;
    if (!up_d) begin
      late_rsp_d = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  logic link_comes_up;

  assign link_comes_up = st.enter && (st.phase == PH_ACTIVATE) && (st.phase_d == PH_RUN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_act_q       <= 1'b0;
      own_act_q        <= 1'b0;
      late_rsp_q       <= 1'b0;
      sel_fmt_q        <= FMT_NONE;
      fec_q            <= 1'b0;
      gran_code_q      <= '0;
      width_mismatch_q <= 1'b0;
      narrow_log2_q    <= '0;
      epoch_q          <= '0;
      credits_load_q   <= 1'b0;
    end else begin
      peer_act_q <= peer_act_d;
      own_act_q  <= own_act_d;
      late_rsp_q <= late_rsp_d;
      // The format and the granule are fixed when the active handshake starts.
      if (st.enter && (st.phase_d == PH_ACTIVATE)) begin
        sel_fmt_q   <= fmt_of_mask(sel_mask);
        fec_q       <= sel_fec && (fmt_of_mask(sel_mask) == FMT_F256);
        gran_code_q <= param_gran_code;
      end
      if (link_comes_up) begin
        width_mismatch_q <= partner_width_unconvertible;
        narrow_log2_q    <= partner_narrow_log2;
      end else if (!up_d) begin
        width_mismatch_q <= 1'b0;
        narrow_log2_q    <= '0;
      end
      if (phase_up(st.phase) && !up_d) begin
        epoch_q <= epoch_q + 1'b1;
      end
      credits_load_q <= link_comes_up;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------------------------

  logic link_up;

  assign link_up = phase_up(st.phase);
  assign flit_fmt = st.link_reset ? FMT_NONE : sel_fmt_q;
  assign fec = !st.link_reset && fec_q;
  assign gran_code = gran_code_q;

  assign st.late_rsp = late_rsp_q;
  assign st.offer_data = offer_data;
  assign st.head_sel = head_sel;
  assign st.sel_fmt = sel_fmt_q;
  assign st.partner_formats = partner_formats;
  assign st.local_mask = local_mask;

  assign link.link_up = link_up;
  assign link.credits_load = credits_load_q;
  assign link.partner_pools = partner_pools;
  assign link.flit_fmt = link_up ? sel_fmt_q : FMT_NONE;
  assign link.epoch = epoch_q;
  assign link.width_mismatch = width_mismatch_q;
  assign link.narrow_log2 = narrow_log2_q;
  assign link.raw_mode = link_up && (sel_fmt_q == FMT_RAW);
  assign link.partner_stack_id = partner_stack_id;
  assign link.fec = link_up && fec_q;

  always_comb begin
    status                  = '0;
    status.lsm_state        = phase_state(st.phase);
    status.link_up          = link_up;
    status.width_mismatch   = width_mismatch_q;
    status.format           = link_up ? sel_fmt_q : FMT_NONE;
    status.fec              = link_up && fec_q;
    status.partner.valid    = partner_valid;
    status.partner.formats  = partner_formats;
    status.partner.stack_id = partner_stack_id;
    status.partner.pools    = partner_pools;
  end

endmodule
