// dnb_tb_die: one die of the two-die testbench: the DUT of configuration CFG (the Baseband-DFE or
// RF-control wrapper, or the configurable top for any other configuration), connected to the
// testbench interfaces of its clocks and resets, AXI4 subordinate and manager ports, AXI4-Stream
// input and output and APB port, and to flat AFE ports toward the front-end and channel model.
// The testbench interfaces may be wider than the die's ports (a mixed pair): the die uses their
// low bits and drives the upper bits of its outputs to 0.
`include "dnb_tb_dut_ports.svh"

module dnb_tb_die
  import dnb_tb_pkg::*;
#(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clocks and resets
           dnb_tb_clkrst_if                                                 clk,
    // AXI4 subordinate and manager ports, AXI4-Stream input and output, APB port
           dnb_tb_axi_if                                                    s_axi,
           dnb_tb_axi_if                                                    m_axi,
           dnb_tb_axis_if                                                   s_axis,
           dnb_tb_axis_if                                                   m_axis,
           dnb_tb_apb_if                                                    apb,
    // AFE: mainband transmit
    output logic            [CFG.num_modules*(CFG.lanes+CFG.spares)*16-1:0] afe_tx_data,
    output logic            [                       CFG.num_modules*16-1:0] afe_tx_valid,
    output logic            [                       CFG.num_modules*16-1:0] afe_tx_track,
    input  logic                                                            afe_tx_strobe,
    output logic            [   CFG.num_modules*(CFG.lanes+CFG.spares)-1:0] afe_tx_lane_en,
    // AFE: mainband receive
    input  logic            [CFG.num_modules*(CFG.lanes+CFG.spares)*16-1:0] afe_rx_data,
    input  logic            [                       CFG.num_modules*16-1:0] afe_rx_valid,
    input  logic            [                       CFG.num_modules*16-1:0] afe_rx_track,
    input  logic            [                          CFG.num_modules-1:0] afe_rx_strobe,
    output logic            [   CFG.num_modules*(CFG.lanes+CFG.spares)-1:0] afe_rx_lane_en,
    input  logic            [                          CFG.num_modules-1:0] afe_rx_clk_lock,
    // AFE: sideband
    output logic            [            CFG.num_modules*CFG.sb_word_w-1:0] afe_sb_tx_data,
    input  logic            [            CFG.num_modules*CFG.sb_word_w-1:0] afe_sb_rx_data,
    // AFE: rate, PLL, equalization and power
    output logic            [                                          1:0] afe_rate,
    output logic                                                            afe_pll_relock_req,
    input  logic                                                            afe_pll_lock,
    output logic            [                        CFG.num_modules*4-1:0] afe_tx_eq_preset,
    output logic            [                        CFG.num_modules*4-1:0] afe_rx_eq_preset,
    output logic            [                        CFG.num_modules*2-1:0] afe_mb_power,
    // AFE: receiver margin offsets
    output logic            [ CFG.num_modules*(CFG.lanes+CFG.spares)*5-1:0] afe_rx_phase_ofs,
    output logic            [ CFG.num_modules*(CFG.lanes+CFG.spares)*5-1:0] afe_rx_vref_ofs
);

  // The die's widths (chapter "Top-level ports")
  localparam int DW = CFG.axi_data_w;
  localparam int SW = DW / 8;
  localparam int AW = CFG.axi_addr_w;
  localparam int IW = CFG.axi_id_w;
  localparam int MIW = MAXI_ID_W;
  localparam int UW = CFG.axi_user_w;
  localparam int TIW = CFG.axis_id_w;
  localparam int TDW = CFG.axis_dest_w;
  localparam int TUW = CFG.axis_user_w;

  if (DW > AXI_DATA_W || AW > AXI_ADDR_W || IW > AXI_ID_W || UW > AXI_USER_W || TIW > AXIS_ID_W ||
      TDW > AXIS_DEST_W || TUW > AXIS_USER_W) begin : g_bad_widths
    $error("dnb_tb_die: the testbench interfaces are narrower than the die's ports");
  end

  // The DUT
  if (CFG == dnb_pkg::CFG_BASEBAND_DFE) begin : g_bbdfe
    dnb_d2d_bbdfe u_dut (`DNB_TB_DUT_PORTS);
  end else if (CFG == dnb_pkg::CFG_RF_CONTROL) begin : g_rfctl
    dnb_d2d_rfctl u_dut (`DNB_TB_DUT_PORTS);
  end else begin : g_other
    dnb_d2d_top #(.CFG(CFG)) u_dut (`DNB_TB_DUT_PORTS);
  end

  // Upper bits of the DUT's outputs toward wider testbench interfaces
  if (AXI_DATA_W > DW) begin : g_pad_data
    assign s_axi.rdata[AXI_DATA_W-1:DW] = '0;
    assign m_axi.wdata[AXI_DATA_W-1:DW] = '0;
    assign m_axi.wstrb[AXI_DATA_W/8-1:SW] = '0;
    assign m_axis.tdata[AXI_DATA_W-1:DW] = '0;
    assign m_axis.tstrb[AXI_DATA_W/8-1:SW] = '0;
    assign m_axis.tkeep[AXI_DATA_W/8-1:SW] = '0;
  end
  if (AXI_ADDR_W > AW) begin : g_pad_addr
    assign m_axi.awaddr[AXI_ADDR_W-1:AW] = '0;
    assign m_axi.araddr[AXI_ADDR_W-1:AW] = '0;
  end
  if (AXI_ID_W > IW) begin : g_pad_id
    assign s_axi.bid[AXI_ID_W-1:IW] = '0;
    assign s_axi.rid[AXI_ID_W-1:IW] = '0;
  end
  if (AXI_USER_W > UW) begin : g_pad_user
    assign s_axi.buser[AXI_USER_W-1:UW]  = '0;
    assign s_axi.ruser[AXI_USER_W-1:UW]  = '0;
    assign m_axi.awuser[AXI_USER_W-1:UW] = '0;
    assign m_axi.wuser[AXI_USER_W-1:UW]  = '0;
    assign m_axi.aruser[AXI_USER_W-1:UW] = '0;
  end
  if (AXIS_ID_W > TIW) begin : g_pad_tid
    assign m_axis.tid[AXIS_ID_W-1:TIW] = '0;
  end
  if (AXIS_DEST_W > TDW) begin : g_pad_tdest
    assign m_axis.tdest[AXIS_DEST_W-1:TDW] = '0;
  end
  if (AXIS_USER_W > TUW) begin : g_pad_tuser
    assign m_axis.tuser[AXIS_USER_W-1:TUW] = '0;
  end

endmodule
