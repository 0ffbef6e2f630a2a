// dnb_tb_pkg: base layer of the class-based test environment of the two-die testbench.
// Holds the configurations of the two dies (selected at compile time: no define gives two
// Baseband-DFE dies, DNB_TB_RFCTL two RF-control dies, DNB_TB_MIXED a Baseband-DFE die A and an
// RF-control die B, DNB_TB_M4X16, DNB_TB_M1X64 and DNB_TB_M2X16 two dies of that test configuration
// of dnb_tb_cfgs_pkg), the widths of the testbench interfaces (the larger of the two dies, so one
// virtual interface type serves both), the virtual interface types, the register map constants the
// tests use (typed in from the specification chapter "Register map", independently of the design's
// packages), and the base classes: log, knobs (dnb_tb_cfg), component base class (dnb_component),
// per-die handles (dnb_die) and the APB4 driver. The environment and test base
// classes that build on it are in dnb_env_pkg.
package dnb_tb_pkg;

  // ---------------------------------------------------------------------------------------------
  // Configurations of the two dies
  // ---------------------------------------------------------------------------------------------
`ifdef DNB_TB_RFCTL
  localparam dnb_pkg::cfg_t TB_CFG_A = dnb_pkg::CFG_RF_CONTROL;
  localparam dnb_pkg::cfg_t TB_CFG_B = dnb_pkg::CFG_RF_CONTROL;
  localparam string TB_PAIR_NAME = "RF-control pair";
`elsif DNB_TB_MIXED
  localparam dnb_pkg::cfg_t TB_CFG_A = dnb_pkg::CFG_BASEBAND_DFE;
  localparam dnb_pkg::cfg_t TB_CFG_B = dnb_pkg::CFG_RF_CONTROL;
  localparam string TB_PAIR_NAME = "Baseband-DFE and RF-control (mixed pair)";
`elsif DNB_TB_M4X16
  localparam dnb_pkg::cfg_t TB_CFG_A = dnb_tb_cfgs_pkg::SEL_CFG;
  localparam dnb_pkg::cfg_t TB_CFG_B = dnb_tb_cfgs_pkg::SEL_CFG;
  localparam string TB_PAIR_NAME = "pair of four 16-lane modules (test configuration)";
`elsif DNB_TB_M1X64
  localparam dnb_pkg::cfg_t TB_CFG_A = dnb_tb_cfgs_pkg::SEL_CFG;
  localparam dnb_pkg::cfg_t TB_CFG_B = dnb_tb_cfgs_pkg::SEL_CFG;
  localparam string TB_PAIR_NAME = "pair of one 64-lane module (test configuration)";
`elsif DNB_TB_M2X16
  localparam dnb_pkg::cfg_t TB_CFG_A = dnb_tb_cfgs_pkg::SEL_CFG;
  localparam dnb_pkg::cfg_t TB_CFG_B = dnb_tb_cfgs_pkg::SEL_CFG;
  localparam string TB_PAIR_NAME = "pair of two 16-lane modules, no spares (test configuration)";
`else
  localparam dnb_pkg::cfg_t TB_CFG_A = dnb_pkg::CFG_BASEBAND_DFE;
  localparam dnb_pkg::cfg_t TB_CFG_B = dnb_pkg::CFG_BASEBAND_DFE;
  localparam string TB_PAIR_NAME = "Baseband-DFE pair";
`endif

  localparam int NUM_DIES = 2;
  localparam int DIE_A = 0;
  localparam int DIE_B = 1;

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Widths of the testbench interfaces: the larger die's. A die with a narrower port uses the low
  // bits; the upper bits toward the testbench read 0.
  localparam int AXI_ADDR_W = max_int(TB_CFG_A.axi_addr_w, TB_CFG_B.axi_addr_w);
  localparam int AXI_DATA_W = max_int(TB_CFG_A.axi_data_w, TB_CFG_B.axi_data_w);
  localparam int AXI_ID_W = max_int(TB_CFG_A.axi_id_w, TB_CFG_B.axi_id_w);
  localparam int AXI_USER_W = max_int(TB_CFG_A.axi_user_w, TB_CFG_B.axi_user_w);
  localparam int MAXI_ID_W = 8;  // manager port ID = tag, 8 bits in every configuration
  localparam int AXIS_ID_W = max_int(TB_CFG_A.axis_id_w, TB_CFG_B.axis_id_w);
  localparam int AXIS_DEST_W = max_int(TB_CFG_A.axis_dest_w, TB_CFG_B.axis_dest_w);
  localparam int AXIS_USER_W = max_int(TB_CFG_A.axis_user_w, TB_CFG_B.axis_user_w);

  typedef virtual dnb_tb_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W),
      .USER_W(AXI_USER_W)
  ) s_axi_vif_t;
  typedef virtual dnb_tb_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (MAXI_ID_W),
      .USER_W(AXI_USER_W)
  ) m_axi_vif_t;
  typedef virtual dnb_tb_axis_if #(
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXIS_ID_W),
      .DEST_W(AXIS_DEST_W),
      .USER_W(AXIS_USER_W)
  ) axis_vif_t;
  typedef virtual dnb_tb_apb_if apb_vif_t;
  typedef virtual dnb_tb_afe_if afe_vif_t;
  typedef virtual dnb_tb_clkrst_if clkrst_vif_t;

  // ---------------------------------------------------------------------------------------------
  // Register map (specification chapter "Register map"): addresses and fields the tests use
  // ---------------------------------------------------------------------------------------------
  typedef logic [15:0] reg_addr_t;
  typedef logic [31:0] reg_data_t;

  localparam reg_addr_t REG_VERSION = 16'h0000;
  localparam reg_addr_t REG_CAP_PHY = 16'h0004;
  localparam reg_addr_t REG_CAP_ADAPTER = 16'h0008;
  localparam reg_addr_t REG_LINK_CTRL = 16'h0040;
  localparam reg_addr_t REG_LINK_CMD = 16'h0044;
  localparam reg_addr_t REG_LINK_CFG = 16'h0048;
  localparam reg_addr_t REG_TRAIN_CFG = 16'h004C;
  localparam reg_addr_t REG_CNT_CTRL = 16'h0054;
  localparam reg_addr_t REG_SCRATCH = 16'h007C;
  localparam reg_addr_t REG_TMR_SBINIT_TIMEOUT = 16'h0100;
  localparam reg_addr_t REG_TMR_MBINIT_TIMEOUT = 16'h0104;
  localparam reg_addr_t REG_TMR_MBTRAIN_TIMEOUT = 16'h0108;
  localparam reg_addr_t REG_TMR_LINKINIT_TIMEOUT = 16'h010C;
  localparam reg_addr_t REG_TMR_RESEND_TIMEOUT = 16'h0110;
  localparam reg_addr_t REG_TMR_RESEND_LIMIT = 16'h0114;
  localparam reg_addr_t REG_TMR_PLL_RELOCK = 16'h0118;
  localparam reg_addr_t REG_TMR_COMPARE_LENGTH = 16'h011C;
  localparam reg_addr_t REG_EQ_PRESET_M0 = 16'h0200;  // + 4 * module
  localparam reg_addr_t REG_LINK_STATUS = 16'h0300;
  localparam reg_addr_t REG_LINK_PARAMS = 16'h0304;
  localparam reg_addr_t REG_TRAIN_STATUS = 16'h0308;
  localparam reg_addr_t REG_LANE_REPAIR = 16'h030C;
  localparam reg_addr_t REG_REPAIR_MAP_M0 = 16'h0310;  // + 4 * module
  localparam reg_addr_t REG_TIME_LO = 16'h0330;
  localparam reg_addr_t REG_TIME_HI = 16'h0334;
  localparam reg_addr_t REG_CNT_BASE = 16'h0400;  // + 4 * counter
  localparam reg_addr_t REG_FERR_STATUS = 16'h0500;
  localparam reg_addr_t REG_FERR_CODE = 16'h0504;
  localparam reg_addr_t REG_FERR_CONTEXT = 16'h0510;
  localparam reg_addr_t REG_FERR_STATE = 16'h0514;
  localparam reg_addr_t REG_IRQ_STATUS = 16'h0600;
  localparam reg_addr_t REG_IRQ_ENABLE = 16'h0604;
  localparam reg_addr_t REG_IRQ_PENDING = 16'h060C;

  localparam reg_data_t VERSION_VALUE = 32'hD2DB_0100;  // BLOCK_ID 0xD2DB, version 1.0

  // LINK_CTRL
  localparam int LINK_CTRL_LINK_EN = 0;
  localparam int LINK_CTRL_TEST_TIMERS = 1;
  localparam int LINK_CTRL_LOOPBACK = 2;
  localparam int LINK_CTRL_PM_REQ_LSB = 4;
  // LINK_CMD
  localparam int LINK_CMD_RETRAIN = 0;
  localparam int LINK_CMD_LINK_ERROR = 1;
  // LINK_STATUS
  localparam int LINK_STATUS_LINK_UP = 0;
  localparam int LINK_STATUS_WIDTH_MISMATCH = 1;
  localparam int LINK_STATUS_PARTNER_VALID = 2;
  localparam int LINK_STATUS_SB_UP = 3;
  localparam int LINK_STATUS_LTSM_LSB = 8;  // 5 bits
  localparam int LINK_STATUS_LSM_LSB = 16;  // 3 bits
  // LINK_PARAMS
  localparam int LINK_PARAMS_RATE_LSB = 0;  // 2 bits
  localparam int LINK_PARAMS_FORMAT_LSB = 4;  // 2 bits
  localparam int LINK_PARAMS_WIDTH_LSB = 8;  // 2 bits
  localparam int LINK_PARAMS_MODULES_LSB = 12;  // 4 bits, mask
  localparam int LINK_PARAMS_LANES_LSB = 16;  // 7 bits
  // TRAIN_STATUS
  localparam int TRAIN_STATUS_ATTEMPT_LSB = 0;  // 8 bits
  localparam int TRAIN_STATUS_REVERSED_LSB = 8;  // 4 bits
  localparam int TRAIN_STATUS_TE_STATE_LSB = 16;  // 5 bits
  // FERR_STATUS
  localparam int FERR_STATUS_VALID = 0;

  // Interrupt causes (bit positions in IRQ_STATUS, IRQ_ENABLE, IRQ_PENDING)
  localparam int IRQ_LINK_UP = 0;
  localparam int IRQ_LINK_DOWN = 1;
  localparam int IRQ_TRAIN_ERROR = 2;
  localparam int IRQ_RETRAIN = 3;
  localparam int IRQ_CAUSES = 16;  // causes 0 to 15 (chapter "Register map", "Interrupts")

  // LTSM state codes (chapter "Link training state machine")
  localparam int LTSM_RESET = 0;
  localparam int LTSM_SBINIT = 1;
  localparam int LTSM_ACTIVE = 14;
  localparam int LTSM_TRAINERROR = 17;
  // Adapter LSM state codes (LINK_STATUS.LSM_STATE)
  localparam int LSM_RESET = 0;
  localparam int LSM_ACTIVE = 1;
  // Encodings of LINK_PARAMS
  localparam int RATE_GT2 = 0;
  localparam int RATE_GT4 = 1;
  localparam int RATE_GT8 = 2;
  localparam int FORMAT_RAW = 0;
  localparam int FORMAT_F68 = 1;
  localparam int FORMAT_F256 = 2;
  localparam int FORMAT_NONE = 3;
  localparam int WIDTH_FULL = 0;
  localparam int WIDTH_HALF = 1;
  localparam int WIDTH_QUARTER = 2;

  // Deskew limit of the logical PHY in words: min(deskew_depth, 32) - 4 (chapter "Logical PHY").
  function automatic int deskew_limit_words(dnb_pkg::cfg_t cfg);
    return ((cfg.deskew_depth < 32) ? cfg.deskew_depth : 32) - 4;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Base classes
  // ---------------------------------------------------------------------------------------------
  `include "dnb_tb_log.svh"
  `include "dnb_tb_cfg.svh"
  `include "dnb_component.svh"
  `include "dnb_apb_driver.svh"
  `include "dnb_die.svh"

endpackage
