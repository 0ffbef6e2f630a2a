// dnb_ltsm_negotiate: capability exchange of MBINIT.PARAM.
//
// Function: samples the link control at the start of MBINIT.PARAM and forms the local offer
//   (phy_param_t). From the partner's offer it computes the negotiation of chapter "Link training
//   state machine", MBINIT.PARAM: rate target (lower rate), active modules M (lower count), base
//   lanes Lb (lower offer) and base width, usable spares Sc, whether reversal may be detected, the
//   block size, and whether a narrower width than the base is eligible (both dies' gearboxes stay
//   at most 8). ok is 0 when a rule fails, word_w or version differ: ERR_CAP_MISMATCH. The
//   partner's fields are presented as partner_cap from the partner's PARAM_REQ on.
// Latency: done rises 3 cycles after compute and stays until clear or the next compute.
// Handshakes: none; sample and compute are one-cycle pulses.
module dnb_ltsm_negotiate #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // Local offer
    input  logic                                                     sample,
    input  dnb_reg_pkg::ctrl_link_t                                  link_ctrl,
    output dnb_phy_pkg::phy_param_t                                  local_offer,
    // Partner's offer
    input  logic                                                     clear,
    input  logic                                                     compute,
    input  dnb_phy_pkg::phy_param_t                                  partner_offer,
    // Results, valid while done
    output logic                                                     done,
    output logic                                                     ok,
    output dnb_pkg::rate_e                                           rate_target,
    output logic                          [     CFG.num_modules-1:0] module_mask,
    output logic                          [                     1:0] modules_log2,
    output dnb_pkg::width_e                                          base_width,
    output logic                          [dnb_ltsm_pkg::LCNT_W-1:0] base_lanes,
    output logic                          [                     2:0] spares,
    output logic                                                     allow_reversal,
    output logic                                                     narrow_ok,
    output logic                          [                     1:0] blk_words_log2,
    // Partner capabilities for the status registers
    output dnb_reg_pkg::partner_phy_cap_t                            partner_cap
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  localparam int NM = CFG.num_modules;
  localparam logic [LCNT_W-1:0] N = LCNT_W'(CFG.lanes);
  localparam logic [2:0] S = 3'(CFG.spares);
  localparam logic [4:0] WORD_W = 5'(CFG.word_w);
  localparam logic [2:0] N_LOG2 = lanes_log2(N);
  localparam logic [1:0] NM_LOG2 = (NM == 4) ? 2'd2 : ((NM == 2) ? 2'd1 : 2'd0);
  // log2(rdi_bytes / 32) with rdi_bytes = NM * N * 2.
  localparam logic [2:0] RDI_CODE = 3'(32'(NM_LOG2) + 32'(N_LOG2) - 32'd4);

  if (NM < 1 || NM > 4 || !(CFG.lanes == 16 || CFG.lanes == 64) || CFG.spares > 4) begin : g_bad_cfg
    $error("dnb_ltsm_negotiate: configuration outside the release limits");
  end

  // ---------------------------------------------------------------------------------------------
  // Local offer
  // ---------------------------------------------------------------------------------------------

  phy_param_t offer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= '0;
    end else if (sample) begin
      offer_q                <= '0;
      offer_q.version        <= PHY_PARAM_VERSION;
      offer_q.formats        <= link_ctrl.format_mask;
      offer_q.phys_lanes_cfg <= N;
      offer_q.word_w         <= WORD_W;
      offer_q.rdi_code       <= RDI_CODE;
      offer_q.axi_data_w     <= 11'(CFG.axi_data_w);
      offer_q.pkg_style      <= CFG.pkg_style;
      offer_q.spares         <= S;
      offer_q.lanes          <= N >> 2'(link_ctrl.max_width);
      offer_q.modules        <= link_ctrl.max_modules;
      offer_q.max_rate       <= link_ctrl.max_rate;
    end
  end

  assign local_offer = offer_q;

  // ---------------------------------------------------------------------------------------------
  // Partner's offer and the three-stage computation
  // ---------------------------------------------------------------------------------------------

  phy_param_t       peer_q;
  logic             peer_valid_q;
  logic       [1:0] stage_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_valid_q <= 1'b0;
      stage_q      <= '0;
    end else if (clear) begin
      peer_valid_q <= 1'b0;
      stage_q      <= '0;
    end else begin
      if (compute) peer_valid_q <= 1'b1;
      stage_q <= {stage_q[0], compute};
    end
  end

  // Datapath register: loaded by compute, used only while peer_valid_q.
  always_ff @(posedge clk) begin
    if (compute) peer_q <= partner_offer;
  end

  // Stage 1: minima and logarithms.
  logic  [LCNT_W-1:0] lanes_min;
  logic  [       2:0] modules_min;
  logic  [       2:0] spares_min;
  rate_e              rate_min;
  logic  [       2:0] rdi_code_peer;

  assign lanes_min     = (offer_q.lanes < peer_q.lanes) ? offer_q.lanes : peer_q.lanes;
  assign modules_min   = (offer_q.modules < peer_q.modules) ? offer_q.modules : peer_q.modules;
  assign spares_min    = (S < peer_q.spares) ? S : peer_q.spares;
  assign rate_min      = (offer_q.max_rate < peer_q.max_rate) ? offer_q.max_rate : peer_q.max_rate;
  assign rdi_code_peer = peer_q.rdi_code;

  logic  [LCNT_W-1:0] lb_q;
  logic  [       2:0] lb_log2_q;
  logic               lb_pow2_q;
  logic  [       2:0] m_q;
  logic  [       2:0] sc_q;
  rate_e              rate_q;
  logic  [LCNT_W-1:0] np_max_q;
  logic               same_lanes_q;
  logic               peer_fields_ok_q;
  logic               blk_ok_q;
  logic  [       1:0] blk_q;
  logic  [       2:0] code_peer_q;

  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      lb_q <= lanes_min;
      lb_log2_q <= lanes_log2(lanes_min);
      lb_pow2_q <= lanes_is_pow2(lanes_min);
      m_q <= modules_min;
      sc_q <= spares_min;
      rate_q <= rate_min;
      np_max_q <= (peer_q.phys_lanes_cfg > N) ? peer_q.phys_lanes_cfg : N;
      same_lanes_q <= (peer_q.phys_lanes_cfg == N) && (peer_q.spares == S);
      peer_fields_ok_q <= (peer_q.version == PHY_PARAM_VERSION) && (peer_q.word_w == WORD_W) &&
          (peer_q.max_rate != RATE_RSVD) &&
          ((peer_q.modules == 3'd1) || (peer_q.modules == 3'd2) || (peer_q.modules == 3'd4));
      blk_ok_q <= (rdi_code_peer <= RDI_CODE) || (rdi_code_peer - RDI_CODE <= 3'd3);
      blk_q <= (rdi_code_peer > RDI_CODE) ? 2'(rdi_code_peer - RDI_CODE) : 2'd0;
      code_peer_q <= rdi_code_peer;
    end
  end

  // Stage 2: widths and gearboxes, all as logarithms (G = 2^(4 + code - log2 M - log2 L)).
  logic [1:0] m_log2;
  logic [3:0] width_log2;  // log2(N / Lb), valid when Lb <= N
  logic [4:0] gear_local_base;
  logic [4:0] gear_local_half;
  logic [4:0] gear_peer_half;
  logic       lanes_half_ok;

  assign m_log2          = (m_q == 3'd4) ? 2'd2 : ((m_q == 3'd2) ? 2'd1 : 2'd0);
  assign width_log2      = 4'(N_LOG2) - 4'(lb_log2_q);
  // Local gearbox at base width: 4 + code - log2 M - log2 Lb <= 3, i.e. code + 1 <= m + lb.
  assign gear_local_base = 5'(RDI_CODE) + 5'd1;
  assign gear_local_half = 5'(RDI_CODE) + 5'd2;
  assign gear_peer_half  = 5'(code_peer_q) + 5'd2;
  assign lanes_half_ok   = (lb_q >> 1) >= (np_max_q >> 2);

  logic         ok_q;
  logic   [1:0] m_log2_q;
  width_e       base_width_q;
  logic         narrow_ok_q;
  logic         done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (clear || compute) begin
      done_q <= 1'b0;
    end else if (stage_q[1]) begin
      done_q <= 1'b1;
    end
  end

  // The negotiated module count is reset (module_mask is module 0 until the first negotiation):
  // module_mask reaches FAILOVER_STATUS.NEG_MASK at every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_log2_q <= '0;
    end else if (stage_q[1]) begin
      m_log2_q <= m_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[1]) begin
      ok_q <= peer_fields_ok_q && lb_pow2_q && (lb_q <= N) && (width_log2 <= 4'd2) && blk_ok_q &&
          (5'(m_log2) + 5'(lb_log2_q) >= gear_local_base) && (m_q != '0);
      base_width_q <= width_e'(width_log2[1:0]);
      // A narrower width: its width code exists, the lanes stay at least a quarter of the wider
      // module, and the gearbox of each die stays at most 8.
      narrow_ok_q <= (width_log2 <= 4'd1) && lanes_half_ok && (lb_log2_q != '0) &&
          (5'(m_log2) + 5'(lb_log2_q) >= gear_local_half) &&
          (5'(m_log2) + 5'(lb_log2_q) >= gear_peer_half);
    end
  end

  assign done           = done_q;
  assign ok             = ok_q;
  assign rate_target    = rate_q;
  assign modules_log2   = m_log2_q;
  assign base_width     = base_width_q;
  assign base_lanes     = lb_q;
  assign spares         = sc_q;
  assign allow_reversal = same_lanes_q;
  assign narrow_ok      = narrow_ok_q;
  assign blk_words_log2 = blk_q;

  for (genvar m = 0; m < NM; m++) begin : g_mask
    assign module_mask[m] = (m_log2_q == 2'd2) || ((m_log2_q == 2'd1) && (m < 2)) || (m == 0);
  end

  // ---------------------------------------------------------------------------------------------
  // Partner capabilities (status)
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    partner_cap            = '0;
    partner_cap.valid      = peer_valid_q;
    partner_cap.pkg_style  = peer_valid_q ? peer_q.pkg_style : PKG_STANDARD;
    partner_cap.modules    = peer_valid_q ? peer_q.modules : '0;
    partner_cap.lanes      = peer_valid_q ? peer_q.lanes : '0;
    partner_cap.spares     = peer_valid_q ? peer_q.spares : '0;
    partner_cap.word_w     = peer_valid_q ? {1'b0, peer_q.word_w} : '0;
    partner_cap.max_rate   = peer_valid_q ? peer_q.max_rate : RATE_GT2;
    partner_cap.axi_data_w = peer_valid_q ? peer_q.axi_data_w : '0;
  end

  (* maybe_unused *) logic unused_peer_fields;
  assign unused_peer_fields =
      ^{peer_q.rsvd56, peer_q.rsvd45, peer_q.formats, link_ctrl.link_en, link_ctrl.retrain_req,
        link_ctrl.link_error_req, link_ctrl.pm_req, link_ctrl.loopback, link_ctrl.local_stack_id};

endmodule
