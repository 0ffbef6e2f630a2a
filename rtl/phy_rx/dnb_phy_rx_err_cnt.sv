// dnb_phy_rx_err_cnt: per-physical-lane error counters of the pattern compare.
//
// Function: one 16-bit saturating counter per data and spare lane of every module (receive
//   physical numbering), counting error words while the compare counts: in CMP_LANEID words that
//   are neither the lane's identity nor its mirror ID, in the PRBS windows PRBS error words. For
//   the lane ID pass decisions two more counters per lane count the words that are not identity
//   and not mirror. All clear at every compare start and on lane_ctrl.err_clear, and reset to 0.
//   Each counter's "above cmp_err_limit" flag is registered for the compare results. The counter
//   selected by lane_ctrl (sel_module, sel_lane) is presented on lane_err_count, 0 for a
//   selection outside the configuration. A second select (mgn_sel_*, the margin engine's lane)
//   presents its counter on mgn_err_count the same way.
// Latency: a check result counts one cycle after chk_valid; the above-limit flags follow one
//   cycle later; lane_err_count and mgn_err_count follow a select change within 3 cycles
//   (select register, lane mux, module mux).
// Handshakes: none.
module dnb_phy_rx_err_cnt #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int ERR_W = dnb_reg_pkg::LANE_ERR_W
) (
    // Clock and reset
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    // Clear (compare start) and the counting enables of the compare
    input  logic                                                           clear,
    input  logic                                                           count_laneid,
    input  logic                    [                       NM-1:0]        count_prbs,
    input  logic                    [                    ERR_W-1:0]        err_limit,
    // Check results per lane, valid while chk_valid of the module
    input  logic                    [                       NM-1:0]        chk_valid,
    input  logic                    [                       NM-1:0][P-1:0] id_ok,
    input  logic                    [                       NM-1:0][P-1:0] mirror_ok,
    input  logic                    [                       NM-1:0][P-1:0] prbs_err,
    // Counts above the limit
    output logic                    [                       NM-1:0][P-1:0] err_over,
    output logic                    [                       NM-1:0][P-1:0] id_over,
    output logic                    [                       NM-1:0][P-1:0] mirror_over,
    // Register access: select and clear, selected counter
    input  dnb_reg_pkg::ctrl_lane_t                                        lane_ctrl,
    output logic                    [                    ERR_W-1:0]        lane_err_count,
    // Margin engine: select (module, lane) and selected counter
    input  logic                    [dnb_reg_pkg::MODULE_IDX_W-1:0]        mgn_sel_module,
    input  logic                    [  dnb_reg_pkg::LANE_IDX_W-1:0]        mgn_sel_lane,
    output logic                    [                    ERR_W-1:0]        mgn_err_count
);

  import dnb_reg_pkg::*;

  localparam logic [ERR_W-1:0] SAT = '1;

  logic [NM-1:0][P-1:0][ERR_W-1:0] err_cnt_q;
  logic [NM-1:0][P-1:0][ERR_W-1:0] id_cnt_q;
  logic [NM-1:0][P-1:0][ERR_W-1:0] mirror_cnt_q;
  logic [NM-1:0][P-1:0]            err_over_q;
  logic [NM-1:0][P-1:0]            id_over_q;
  logic [NM-1:0][P-1:0]            mirror_over_q;
  logic                            clear_all;

  assign clear_all = clear || lane_ctrl.err_clear;

  for (genvar m = 0; m < NM; m++) begin : g_mod
    for (genvar x = 0; x < P; x++) begin : g_lane
      logic inc_err;
      logic inc_id;
      logic inc_mirror;
      assign inc_id = chk_valid[m] && count_laneid && !id_ok[m][x];
      assign inc_mirror = chk_valid[m] && count_laneid && !mirror_ok[m][x];
      assign inc_err = (inc_id && inc_mirror) || (chk_valid[m] && count_prbs[m] && prbs_err[m][x]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          err_cnt_q[m][x]    <= '0;
          id_cnt_q[m][x]     <= '0;
          mirror_cnt_q[m][x] <= '0;
        end else if (clear_all) begin
          err_cnt_q[m][x]    <= '0;
          id_cnt_q[m][x]     <= '0;
          mirror_cnt_q[m][x] <= '0;
        end else begin
          if (inc_err && err_cnt_q[m][x] != SAT) begin
            err_cnt_q[m][x] <= err_cnt_q[m][x] + 1'b1;
          end
          if (inc_id && id_cnt_q[m][x] != SAT) begin
            id_cnt_q[m][x] <= id_cnt_q[m][x] + 1'b1;
          end
          if (inc_mirror && mirror_cnt_q[m][x] != SAT) begin
            mirror_cnt_q[m][x] <= mirror_cnt_q[m][x] + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          err_over_q[m][x]    <= 1'b0;
          id_over_q[m][x]     <= 1'b0;
          mirror_over_q[m][x] <= 1'b0;
        end else begin
          err_over_q[m][x]    <= (err_cnt_q[m][x] > err_limit);
          id_over_q[m][x]     <= (id_cnt_q[m][x] > err_limit);
          mirror_over_q[m][x] <= (mirror_cnt_q[m][x] > err_limit);
        end
      end
    end
  end

  assign err_over    = err_over_q;
  assign id_over     = id_over_q;
  assign mirror_over = mirror_over_q;

  // Selected counter: select register, per-module lane mux, module mux.
  logic [MODULE_IDX_W-1:0]            sel_module_q;
  logic [MODULE_IDX_W-1:0]            sel_module_d2_q;
  logic [  LANE_IDX_W-1:0]            sel_lane_q;
  logic                               in_range_q;
  logic                               in_range_d2_q;
  logic [          NM-1:0][ERR_W-1:0] lane_mux_q;
  logic [       ERR_W-1:0]            count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_module_q    <= '0;
      sel_module_d2_q <= '0;
      sel_lane_q      <= '0;
      in_range_q      <= 1'b0;
      in_range_d2_q   <= 1'b0;
      lane_mux_q      <= '0;
      count_q         <= '0;
    end else begin
      sel_module_q    <= lane_ctrl.sel_module;
      sel_lane_q      <= lane_ctrl.sel_lane;
      in_range_q      <= (int'(lane_ctrl.sel_module) < NM) && (int'(lane_ctrl.sel_lane) < P);
      sel_module_d2_q <= sel_module_q;
      in_range_d2_q   <= in_range_q;
      for (int m = 0; m < NM; m++) begin
        lane_mux_q[m] <= '0;
        for (int x = 0; x < P; x++) begin
          if (int'(sel_lane_q) == x) begin
            lane_mux_q[m] <= err_cnt_q[m][x];
          end
        end
      end
      count_q <= '0;
      for (int m = 0; m < NM; m++) begin
        if (in_range_d2_q && int'(sel_module_d2_q) == m) begin
          count_q <= lane_mux_q[m];
        end
      end
    end
  end

  assign lane_err_count = count_q;

  // Counter of the margin engine's lane: the same select register, lane mux and module mux.
  logic [MODULE_IDX_W-1:0]            mgn_module_q;
  logic [MODULE_IDX_W-1:0]            mgn_module_d2_q;
  logic [  LANE_IDX_W-1:0]            mgn_lane_q;
  logic [          NM-1:0][ERR_W-1:0] mgn_mux_q;
  logic [       ERR_W-1:0]            mgn_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mgn_module_q    <= '0;
      mgn_module_d2_q <= '0;
      mgn_lane_q      <= '0;
      mgn_mux_q       <= '0;
      mgn_count_q     <= '0;
    end else begin
      mgn_module_q    <= mgn_sel_module;
      mgn_lane_q      <= mgn_sel_lane;
      mgn_module_d2_q <= mgn_module_q;
      for (int m = 0; m < NM; m++) begin
        mgn_mux_q[m] <= '0;
        for (int x = 0; x < P; x++) begin
          if (int'(mgn_lane_q) == x) begin
            mgn_mux_q[m] <= err_cnt_q[m][x];
          end
        end
      end
      mgn_count_q <= '0;
      for (int m = 0; m < NM; m++) begin
        if (int'(mgn_module_d2_q) == m) begin
          mgn_count_q <= mgn_mux_q[m];
        end
      end
    end
  end

  assign mgn_err_count = mgn_count_q;

endmodule
