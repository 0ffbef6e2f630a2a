// dnb_phy_rx_margin_sva: bound checker of the margin engine (dnb_phy_rx_margin).
//
// Checks (chapter "Logical PHY", "Margin engine"; chapter "Analog front-end ports", "Receiver
//   margin offsets"): every offset is 0 while no sweep runs and the cycle after an abort; at
//   most one lane has a nonzero offset, and on it at most one axis; an offset stays within the
//   step maximum; in MARGIN_ACTIVE a nonzero offset only on a lane that carries no data; offsets
//   change only while no compare runs. Handshakes: cmp_start, done and res_valid one-cycle
//   pulses; cmp_start only while busy and never while a compare is outstanding; the compare
//   select stable from cmp_start to cmp_done; done only at the end of a sweep (busy before,
//   not after); res_valid 3 cycles after res_rd.
// Bound by the margin_sweep unit bench to every dnb_phy_rx_margin instance.
module dnb_phy_rx_margin_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int OFS_W = dnb_margin_pkg::MARGIN_OFS_W,
    localparam int MOD_W = dnb_phy_pkg::PHY_MODULE_IDX_W,
    localparam int LANE_W = (P > 1) ? $clog2(P) : 1
) (
    // Clock and reset
    input logic                                                 clk,
    input logic                                                 rst_n,
    // Control and status of the engine
    input logic                                                 sweep_abort,
    input dnb_margin_pkg::margin_mode_e                         mode_q,
    input logic                         [        NM-1:0][P-1:0] idle_lanes,
    input logic                                                 busy,
    input logic                                                 done,
    // Offsets toward the AFE
    input logic                         [NM*P*OFS_W-1:0]        afe_rx_phase_ofs,
    input logic                         [NM*P*OFS_W-1:0]        afe_rx_vref_ofs,
    // Compare handshake
    input logic                                                 cmp_start,
    input logic                                                 cmp_done,
    input logic                         [     MOD_W-1:0]        cmp_sel_module,
    input logic                         [    LANE_W-1:0]        cmp_sel_lane,
    // Results read
    input logic                                                 res_rd,
    input logic                                                 res_valid
);

  localparam int MAG_MAX = dnb_margin_pkg::MARGIN_STEP_MAX;

  logic [NM*P-1:0] nz_lane;
  logic [NM*P-1:0] both_axes;
  logic [NM*P-1:0] over_max;
  logic [NM*P-1:0] not_idle;
  logic            any_nz;
  logic            cmp_out_q;  // a compare is outstanding

  always_comb begin
    for (int i = 0; i < NM * P; i++) begin
      logic signed [OFS_W-1:0] ph;
      logic signed [OFS_W-1:0] vr;
      ph = $signed(afe_rx_phase_ofs[i*OFS_W+:OFS_W]);
      vr = $signed(afe_rx_vref_ofs[i*OFS_W+:OFS_W]);
      nz_lane[i] = (ph != 0) || (vr != 0);
      both_axes[i] = (ph != 0) && (vr != 0);
      over_max[i] = (ph > MAG_MAX) || (ph < -MAG_MAX) || (vr > MAG_MAX) || (vr < -MAG_MAX);
      not_idle[i] = !idle_lanes[i/P][i%P];
    end
  end

  assign any_nz = (nz_lane != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_out_q <= 1'b0;
    end else if (cmp_start) begin
      cmp_out_q <= 1'b1;
    end else if (cmp_done) begin
      cmp_out_q <= 1'b0;
    end
  end

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !any_nz);

  a_abort_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_abort |=> !any_nz);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(nz_lane));

  a_one_axis :
  assert property (@(posedge clk) disable iff (!rst_n) both_axes == '0);

  a_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) over_max == '0);

  a_active_idle_only :
  assert property (
      @(posedge clk) disable iff (!rst_n) (busy && mode_q == dnb_margin_pkg::MARGIN_ACTIVE) |->
          ((nz_lane & not_idle) == '0));

  a_ofs_stable_in_cmp :
  assert property (
      @(posedge clk) disable iff (!rst_n) (cmp_out_q && !cmp_done && !sweep_abort) |=> $stable(
      afe_rx_phase_ofs
  ) && $stable(
      afe_rx_vref_ofs
  ));

  a_cmp_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_start |=> !cmp_start);

  a_cmp_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_start |-> busy);

  a_cmp_start_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_start |-> !cmp_out_q);

  a_cmp_sel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (cmp_out_q && !cmp_done) |-> $stable(
      cmp_sel_module
  ) && $stable(
      cmp_sel_lane
  ));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_end :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(busy) && !busy);

  a_res_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == $past(res_rd, 3));

endmodule
