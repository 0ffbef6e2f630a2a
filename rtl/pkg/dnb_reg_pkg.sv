// dnb_reg_pkg: register map of the Danube-D2D link controller and the records that connect the
// register block to the units. Holds every register address, field position and width, reset value
// and test-length timer value of the specification chapter "Register map", the access-type decode,
// the capability values derived from the configuration, and the structs ctrl_t (register block to
// units), status_t (units to register block), events_t (one-cycle counter events from the units)
// and err_report_t (first-error capture input). The C header sw/dnb_regs.h holds the same map; the
// three must agree.
package dnb_reg_pkg;

  import dnb_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------------------------

  localparam int REG_STRB_W = REG_DATA_W / 8;
  localparam int REG_OFFSET_W = 12;  // 4 KiB register space; PADDR[15:12] must be zero
  localparam int TIMER_W = 24;  // timer registers, in lclk cycles
  localparam int LIMIT_W = 8;  // count limits (resend limit, escalation limit, credit threshold)
  localparam int WEIGHT_W = 8;  // arbitration weight per packer class
  localparam int EQ_PRESET_W = 4;  // one equalization preset
  localparam int NUM_RATES = 3;  // GT2, GT4, GT8
  localparam int NUM_MODULE_SLOTS = 4;  // per-module register slots (modules 0..3)
  localparam int MODULE_IDX_W = 2;
  localparam int MODULE_CNT_W = 3;  // a module count 0..4
  localparam int MAX_SPARES = 4;
  localparam int SPARE_CNT_W = 3;  // a spare count 0..4
  localparam int LANE_IDX_W = 7;  // physical lane index within a module, 0..lanes+spares-1
  localparam int LANE_CNT_W = 7;  // a lane count 0..64
  localparam int LANE_ERR_W = 16;  // per-physical-lane error counter (saturating)
  // LTSM state code and training attempt number: ltsm_state_e and ATTEMPT_W of dnb_phy_pkg, which
  // the register block checks at elaboration (this package does not depend on dnb_phy_pkg).
  localparam int LTSM_STATE_FIELD_W = 5;
  localparam int LSM_STATE_W = $bits(lsm_state_e);
  localparam int ATTEMPT_FIELD_W = 8;
  localparam int CNT_W = 32;  // link counters, saturating
  localparam int TIMESTAMP_W = 64;  // free-running lclk cycle counter
  localparam int ERR_CODE_W = 8;
  localparam int ERR_CONTEXT_W = 32;
  localparam int EV_MULTI_W = 3;  // events that can occur up to 4 times per cycle (F68 flits)
  localparam int AXI_DATA_W_FIELD_W = 11;  // a protocol data width 0..1024 in a register field

  // ---------------------------------------------------------------------------------------------
  // Access types
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,  // unmapped: PSLVERR on read and write
    ACC_RO   = 3'd1,  // read-only: PSLVERR on write, no effect
    ACC_RW   = 3'd2,
    ACC_W1C  = 3'd3,  // write 1 to clear; RO fields in it ignore writes
    ACC_W1S  = 3'd4,  // write 1 to set (self-clearing command bits); reads 0
    ACC_RC   = 3'd5   // read to clear (defined; no release-1 register uses it)
  } reg_access_e;

  // ---------------------------------------------------------------------------------------------
  // Register addresses (byte addresses)
  // ---------------------------------------------------------------------------------------------

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;

  // Capabilities, read-only (0x000 - 0x03F)
  localparam reg_addr_t ADDR_VERSION = 16'h0000;
  localparam reg_addr_t ADDR_CAP_PHY = 16'h0004;
  localparam reg_addr_t ADDR_CAP_ADAPTER = 16'h0008;
  localparam reg_addr_t ADDR_CAP_PROTOCOL = 16'h000C;
  localparam reg_addr_t ADDR_CAP_USER = 16'h0010;
  localparam reg_addr_t ADDR_CAP_TAGS = 16'h0014;
  localparam reg_addr_t ADDR_CAP_BUFFERS = 16'h0018;
  localparam reg_addr_t ADDR_CAP_POOLS0 = 16'h001C;
  localparam reg_addr_t ADDR_CAP_POOLS1 = 16'h0020;
  localparam reg_addr_t ADDR_CAP_BEATS = 16'h0024;

  // Control (0x040 - 0x0FF)
  localparam reg_addr_t ADDR_LINK_CTRL = 16'h0040;
  localparam reg_addr_t ADDR_LINK_CMD = 16'h0044;
  localparam reg_addr_t ADDR_LINK_CFG = 16'h0048;
  localparam reg_addr_t ADDR_TRAIN_CFG = 16'h004C;
  localparam reg_addr_t ADDR_CRC_ERR_THRESHOLD = 16'h0050;
  localparam reg_addr_t ADDR_CNT_CTRL = 16'h0054;
  localparam reg_addr_t ADDR_SCRATCH = 16'h007C;

  // Timers (0x100 - 0x1BF): logical PHY training, adapter, protocol layer, sideband
  localparam reg_addr_t ADDR_TMR_SBINIT_TIMEOUT = 16'h0100;
  localparam reg_addr_t ADDR_TMR_MBINIT_TIMEOUT = 16'h0104;
  localparam reg_addr_t ADDR_TMR_MBTRAIN_TIMEOUT = 16'h0108;
  localparam reg_addr_t ADDR_TMR_LINKINIT_TIMEOUT = 16'h010C;
  localparam reg_addr_t ADDR_TMR_RESEND_TIMEOUT = 16'h0110;
  localparam reg_addr_t ADDR_TMR_RESEND_LIMIT = 16'h0114;
  localparam reg_addr_t ADDR_TMR_PLL_RELOCK = 16'h0118;
  localparam reg_addr_t ADDR_TMR_COMPARE_LENGTH = 16'h011C;
  localparam reg_addr_t ADDR_TMR_ACK_INTERVAL = 16'h0140;
  localparam reg_addr_t ADDR_TMR_NAK = 16'h0144;
  localparam reg_addr_t ADDR_TMR_REPLAY = 16'h0148;
  localparam reg_addr_t ADDR_TMR_ESCALATION_LIMIT = 16'h014C;
  localparam reg_addr_t ADDR_TMR_LSM_TIMEOUT = 16'h0150;
  localparam reg_addr_t ADDR_TMR_CREDIT_RETURN = 16'h0160;
  localparam reg_addr_t ADDR_TMR_CREDIT_THRESHOLD = 16'h0164;
  localparam reg_addr_t ADDR_TMR_PARTIAL_FLIT = 16'h0168;
  localparam reg_addr_t ADDR_TMR_REMOTE_TIMEOUT = 16'h0180;

  // Arbitration (0x1C0)
  localparam reg_addr_t ADDR_ARB_WEIGHT = 16'h01C0;

  // Equalization presets, one register per module slot (0x200 + 4 * module)
  localparam reg_addr_t ADDR_EQ_PRESET_BASE = 16'h0200;

  // Status, read-only (0x300 - 0x3FF)
  localparam reg_addr_t ADDR_LINK_STATUS = 16'h0300;
  localparam reg_addr_t ADDR_LINK_PARAMS = 16'h0304;
  localparam reg_addr_t ADDR_TRAIN_STATUS = 16'h0308;
  localparam reg_addr_t ADDR_LANE_REPAIR = 16'h030C;
  localparam reg_addr_t ADDR_REPAIR_MAP_BASE = 16'h0310;  // + 4 * module
  localparam reg_addr_t ADDR_PARTNER_CAP_PHY = 16'h0320;
  localparam reg_addr_t ADDR_PARTNER_LINK = 16'h0324;
  localparam reg_addr_t ADDR_PARTNER_POOLS0 = 16'h0328;
  localparam reg_addr_t ADDR_PARTNER_POOLS1 = 16'h032C;
  localparam reg_addr_t ADDR_TIME_LO = 16'h0330;
  localparam reg_addr_t ADDR_TIME_HI = 16'h0334;

  // Link counters, read-only, saturating (0x400 + 4 * counter index)
  localparam reg_addr_t ADDR_CNT_BASE = 16'h0400;

  // Per-physical-lane error counters (0x480)
  localparam reg_addr_t ADDR_LANE_SEL = 16'h0480;
  localparam reg_addr_t ADDR_LANE_ERR = 16'h0484;

  // First-error capture (0x500)
  localparam reg_addr_t ADDR_FERR_STATUS = 16'h0500;
  localparam reg_addr_t ADDR_FERR_CODE = 16'h0504;
  localparam reg_addr_t ADDR_FERR_TIME_LO = 16'h0508;
  localparam reg_addr_t ADDR_FERR_TIME_HI = 16'h050C;
  localparam reg_addr_t ADDR_FERR_CONTEXT = 16'h0510;
  localparam reg_addr_t ADDR_FERR_STATE = 16'h0514;
  localparam reg_addr_t ADDR_FERR_MORE_COUNT = 16'h0518;

  // Interrupts (0x600)
  localparam reg_addr_t ADDR_IRQ_STATUS = 16'h0600;
  localparam reg_addr_t ADDR_IRQ_ENABLE = 16'h0604;
  localparam reg_addr_t ADDR_IRQ_SET = 16'h0608;
  localparam reg_addr_t ADDR_IRQ_PENDING = 16'h060C;

  // Remote register access mailbox (0x700 - 0x7FF; refused to the partner's remote accesses)
  localparam reg_addr_t ADDR_MBOX_ADDR = 16'h0700;
  localparam reg_addr_t ADDR_MBOX_WDATA = 16'h0704;
  localparam reg_addr_t ADDR_MBOX_CMD = 16'h0708;
  localparam reg_addr_t ADDR_MBOX_STATUS = 16'h070C;
  localparam reg_addr_t ADDR_MBOX_RDATA = 16'h0710;
  localparam reg_addr_t ADDR_MBOX_FIRST = 16'h0700;
  localparam reg_addr_t ADDR_MBOX_LAST = 16'h07FF;

  // Margin region: margin sweeps and link health (0x900 - 0x9FF; fields in dnb_margin_pkg)
  localparam reg_addr_t ADDR_MARGIN_CTRL = 16'h0900;
  localparam reg_addr_t ADDR_MARGIN_LANES0 = 16'h0904;
  localparam reg_addr_t ADDR_MARGIN_LANES1 = 16'h0908;
  localparam reg_addr_t ADDR_MARGIN_LANES2 = 16'h090C;
  localparam reg_addr_t ADDR_MARGIN_WORDS = 16'h0910;
  localparam reg_addr_t ADDR_MARGIN_SETTLE = 16'h0914;
  localparam reg_addr_t ADDR_MARGIN_CMD = 16'h0918;
  localparam reg_addr_t ADDR_MARGIN_STATUS = 16'h091C;
  localparam reg_addr_t ADDR_MARGIN_RES_SEL = 16'h0920;
  localparam reg_addr_t ADDR_MARGIN_RES = 16'h0924;
  localparam reg_addr_t ADDR_HEALTH_CTRL = 16'h0930;
  localparam reg_addr_t ADDR_HEALTH_WINDOW = 16'h0934;
  localparam reg_addr_t ADDR_HEALTH_THRESHOLD = 16'h0938;
  localparam reg_addr_t ADDR_HEALTH_STATUS = 16'h0940;

  // FEC region (0x0800 - 0x083F)
  localparam reg_addr_t ADDR_FEC_CTRL = 16'h0800;
  localparam reg_addr_t ADDR_FEC_STATUS = 16'h0804;
  localparam reg_addr_t ADDR_FEC_THRESHOLD = 16'h0808;

  // Module failover region 0xA00 - 0xA3F
  localparam reg_addr_t ADDR_FAILOVER_STATUS = 16'h0A00;
  localparam reg_addr_t ADDR_FAILOVER_REASON = 16'h0A04;
  localparam reg_addr_t ADDR_FAILOVER_CMD = 16'h0A08;

  // ---------------------------------------------------------------------------------------------
  // Fields: <REGISTER>_<FIELD>_LSB and _W. Bits not listed are reserved: read 0, writes ignored.
  // ---------------------------------------------------------------------------------------------

  // VERSION
  localparam int VERSION_MINOR_LSB = 0;
  localparam int VERSION_MINOR_W = 8;
  localparam int VERSION_MAJOR_LSB = 8;
  localparam int VERSION_MAJOR_W = 8;
  localparam int VERSION_BLOCK_ID_LSB = 16;
  localparam int VERSION_BLOCK_ID_W = 16;
  localparam logic [15:0] BLOCK_ID = 16'hD2DB;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [REG_DATA_W-1:0] VERSION_RESET = {BLOCK_ID, VERSION_MAJOR, VERSION_MINOR};

  // CAP_PHY (also the layout of PARTNER_CAP_PHY)
  localparam int CAP_PHY_MODULES_LSB = 0;
  localparam int CAP_PHY_MODULES_W = 3;
  localparam int CAP_PHY_LANES_LSB = 4;
  localparam int CAP_PHY_LANES_W = 7;
  localparam int CAP_PHY_SPARES_LSB = 12;
  localparam int CAP_PHY_SPARES_W = 3;
  localparam int CAP_PHY_WORD_W_LSB = 16;
  localparam int CAP_PHY_WORD_W_W = 6;
  localparam int CAP_PHY_MAX_RATE_LSB = 24;
  localparam int CAP_PHY_MAX_RATE_W = 2;
  localparam int CAP_PHY_PKG_STYLE_LSB = 28;
  localparam int CAP_PHY_PKG_STYLE_W = 1;

  // CAP_ADAPTER
  localparam int CAP_ADAPTER_FORMATS_LSB = 0;
  localparam int CAP_ADAPTER_FORMATS_W = 3;
  localparam int CAP_ADAPTER_FDI_BYTES_LSB = 4;
  localparam int CAP_ADAPTER_FDI_BYTES_W = 10;
  localparam int CAP_ADAPTER_RDI_BYTES_LSB = 16;
  localparam int CAP_ADAPTER_RDI_BYTES_W = 10;

  // CAP_PROTOCOL
  localparam int CAP_PROTOCOL_AXI_DATA_W_LSB = 0;
  localparam int CAP_PROTOCOL_AXI_DATA_W_W = 11;
  localparam int CAP_PROTOCOL_AXI_ADDR_W_LSB = 16;
  localparam int CAP_PROTOCOL_AXI_ADDR_W_W = 7;
  localparam int CAP_PROTOCOL_AXI_ID_W_LSB = 24;
  localparam int CAP_PROTOCOL_AXI_ID_W_W = 4;

  // CAP_USER
  localparam int CAP_USER_AXI_USER_W_LSB = 0;
  localparam int CAP_USER_AXI_USER_W_W = 5;
  localparam int CAP_USER_AXIS_ID_W_LSB = 8;
  localparam int CAP_USER_AXIS_ID_W_W = 4;
  localparam int CAP_USER_AXIS_DEST_W_LSB = 16;
  localparam int CAP_USER_AXIS_DEST_W_W = 4;
  localparam int CAP_USER_AXIS_USER_W_LSB = 24;
  localparam int CAP_USER_AXIS_USER_W_W = 6;

  // CAP_TAGS
  localparam int CAP_TAGS_WR_TAGS_LSB = 0;
  localparam int CAP_TAGS_WR_TAGS_W = 9;
  localparam int CAP_TAGS_RD_TAGS_LSB = 16;
  localparam int CAP_TAGS_RD_TAGS_W = 9;

  // CAP_BUFFERS
  localparam int CAP_BUFFERS_RETRY_FLITS_LSB = 0;
  localparam int CAP_BUFFERS_RETRY_FLITS_W = 8;
  localparam int CAP_BUFFERS_DESKEW_DEPTH_LSB = 8;
  localparam int CAP_BUFFERS_DESKEW_DEPTH_W = 7;
  localparam int CAP_BUFFERS_SB_WORD_W_LSB = 16;
  localparam int CAP_BUFFERS_SB_WORD_W_W = 8;
  localparam int CAP_BUFFERS_SEQ_EXPLICIT_MAX_LSB = 24;
  localparam int CAP_BUFFERS_SEQ_EXPLICIT_MAX_W = 5;

  // CAP_POOLS0 / PARTNER_POOLS0 and CAP_POOLS1 / PARTNER_POOLS1: one CREDIT_W field per pool
  localparam int POOLS0_WREQ_HDR_LSB = 0;
  localparam int POOLS0_WREQ_DATA_LSB = 8;
  localparam int POOLS0_RREQ_HDR_LSB = 16;
  localparam int POOLS0_RSP_HDR_LSB = 24;
  localparam int POOLS1_RSP_DATA_LSB = 0;
  localparam int POOLS1_STRM_DATA_LSB = 8;
  localparam int POOL_FIELD_W = CREDIT_W;

  // CAP_BEATS
  localparam int CAP_BEATS_WDB_BEATS_LSB = 0;
  localparam int CAP_BEATS_WDB_BEATS_W = 16;
  localparam int CAP_BEATS_ROB_BEATS_LSB = 16;
  localparam int CAP_BEATS_ROB_BEATS_W = 16;

  // LINK_CTRL (RW)
  localparam int LINK_CTRL_LINK_EN_LSB = 0;
  localparam int LINK_CTRL_TEST_TIMERS_LSB = 1;
  localparam int LINK_CTRL_LOOPBACK_LSB = 2;
  localparam int LINK_CTRL_PM_REQ_LSB = 4;
  localparam int LINK_CTRL_PM_REQ_W = 2;
  localparam logic [REG_DATA_W-1:0] LINK_CTRL_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] LINK_CTRL_MASK = 32'h0000_0037;

  // Power-management request (LINK_CTRL.PM_REQ): the power state software wants the link in.
  typedef enum logic [1:0] {
    PM_REQ_NONE = 2'd0,  // stay in or return to ACTIVE (exit L1/L2)
    PM_REQ_L1   = 2'd1,
    PM_REQ_L2   = 2'd2,
    PM_REQ_RSVD = 2'd3   // treated as PM_REQ_NONE
  } pm_req_e;

  // LINK_CMD (W1S, self-clearing; reads 0)
  localparam int LINK_CMD_RETRAIN_LSB = 0;
  localparam int LINK_CMD_LINK_ERROR_LSB = 1;
  localparam logic [REG_DATA_W-1:0] LINK_CMD_MASK = 32'h0000_0003;

  // LINK_CFG (RW). Reset depends on the configuration: see link_cfg_reset().
  localparam int LINK_CFG_FORMAT_MASK_LSB = 0;
  localparam int LINK_CFG_FORMAT_MASK_W = 3;
  localparam int LINK_CFG_MAX_RATE_LSB = 4;
  localparam int LINK_CFG_MAX_RATE_W = 2;
  localparam int LINK_CFG_MAX_MODULES_LSB = 8;
  localparam int LINK_CFG_MAX_MODULES_W = 3;
  localparam int LINK_CFG_MAX_WIDTH_LSB = 12;
  localparam int LINK_CFG_MAX_WIDTH_W = 2;
  localparam int LINK_CFG_LOCAL_STACK_ID_LSB = 16;
  localparam logic [REG_DATA_W-1:0] LINK_CFG_MASK = 32'h0001_3737;

  // TRAIN_CFG (RW)
  localparam int TRAIN_CFG_LANE_ERR_LIMIT_LSB = 0;
  localparam int TRAIN_CFG_LANE_ERR_LIMIT_W = 16;
  localparam logic [REG_DATA_W-1:0] TRAIN_CFG_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] TRAIN_CFG_MASK = 32'h0000_FFFF;

  // CRC_ERR_THRESHOLD (RW): 0 disables the CRC_THRESHOLD interrupt
  localparam logic [REG_DATA_W-1:0] CRC_ERR_THRESHOLD_RESET = 32'd256;

  // CNT_CTRL (W1S, self-clearing; reads 0)
  localparam int CNT_CTRL_CLEAR_LSB = 0;
  localparam int CNT_CTRL_CLEAR_LANE_LSB = 1;
  localparam logic [REG_DATA_W-1:0] CNT_CTRL_MASK = 32'h0000_0003;

  // SCRATCH (RW)
  localparam logic [REG_DATA_W-1:0] SCRATCH_RESET = 32'h0000_0000;

  // Timer registers: VALUE in [TIMER_W-1:0] (cycles) or [LIMIT_W-1:0] (counts). _RESET is the
  // register's reset value, _TEST the effective value while LINK_CTRL.TEST_TIMERS is set.
  localparam int TMR_VALUE_LSB = 0;
  localparam logic [TIMER_W-1:0] TMR_SBINIT_TIMEOUT_RESET = 24'd4_000_000;  // 8 ms
  localparam logic [TIMER_W-1:0] TMR_SBINIT_TIMEOUT_TEST = 24'd20_000;
  localparam logic [TIMER_W-1:0] TMR_MBINIT_TIMEOUT_RESET = 24'd4_000_000;
  localparam logic [TIMER_W-1:0] TMR_MBINIT_TIMEOUT_TEST = 24'd10_000;
  localparam logic [TIMER_W-1:0] TMR_MBTRAIN_TIMEOUT_RESET = 24'd4_000_000;
  localparam logic [TIMER_W-1:0] TMR_MBTRAIN_TIMEOUT_TEST = 24'd10_000;
  localparam logic [TIMER_W-1:0] TMR_LINKINIT_TIMEOUT_RESET = 24'd4_000_000;
  localparam logic [TIMER_W-1:0] TMR_LINKINIT_TIMEOUT_TEST = 24'd10_000;
  localparam logic [TIMER_W-1:0] TMR_RESEND_TIMEOUT_RESET = 24'd50_000;  // 100 us
  localparam logic [TIMER_W-1:0] TMR_RESEND_TIMEOUT_TEST = 24'd1_000;
  localparam logic [LIMIT_W-1:0] TMR_RESEND_LIMIT_RESET = 8'd8;
  localparam logic [LIMIT_W-1:0] TMR_RESEND_LIMIT_TEST = 8'd4;
  localparam logic [TIMER_W-1:0] TMR_PLL_RELOCK_RESET = 24'd10_000;  // 20 us
  localparam logic [TIMER_W-1:0] TMR_PLL_RELOCK_TEST = 24'd200;
  localparam logic [TIMER_W-1:0] TMR_COMPARE_LENGTH_RESET = 24'd8_192;
  localparam logic [TIMER_W-1:0] TMR_COMPARE_LENGTH_TEST = 24'd128;
  localparam logic [TIMER_W-1:0] TMR_ACK_INTERVAL_RESET = 24'd8;
  localparam logic [TIMER_W-1:0] TMR_ACK_INTERVAL_TEST = 24'd8;
  localparam logic [TIMER_W-1:0] TMR_NAK_RESET = 24'd256;
  localparam logic [TIMER_W-1:0] TMR_NAK_TEST = 24'd128;
  localparam logic [TIMER_W-1:0] TMR_REPLAY_RESET = 24'd1_024;
  localparam logic [TIMER_W-1:0] TMR_REPLAY_TEST = 24'd256;
  localparam logic [LIMIT_W-1:0] TMR_ESCALATION_LIMIT_RESET = 8'd4;
  localparam logic [LIMIT_W-1:0] TMR_ESCALATION_LIMIT_TEST = 8'd4;
  localparam logic [TIMER_W-1:0] TMR_LSM_TIMEOUT_RESET = 24'd100_000;  // 200 us
  localparam logic [TIMER_W-1:0] TMR_LSM_TIMEOUT_TEST = 24'd5_000;
  localparam logic [TIMER_W-1:0] TMR_CREDIT_RETURN_RESET = 24'd32;
  localparam logic [TIMER_W-1:0] TMR_CREDIT_RETURN_TEST = 24'd32;
  localparam logic [LIMIT_W-1:0] TMR_CREDIT_THRESHOLD_RESET = 8'd8;
  localparam logic [LIMIT_W-1:0] TMR_CREDIT_THRESHOLD_TEST = 8'd8;
  localparam logic [TIMER_W-1:0] TMR_PARTIAL_FLIT_RESET = 24'd0;
  localparam logic [TIMER_W-1:0] TMR_PARTIAL_FLIT_TEST = 24'd0;
  localparam logic [TIMER_W-1:0] TMR_REMOTE_TIMEOUT_RESET = 24'd100_000;  // 200 us
  localparam logic [TIMER_W-1:0] TMR_REMOTE_TIMEOUT_TEST = 24'd5_000;

  // ARB_WEIGHT (RW): one WEIGHT_W field per packer class, in msg_class_e order; 0 acts as 1.
  // CRED weights the credit returns like the others; their wait is bounded (CRED_WAIT_MAX).
  localparam int ARB_WEIGHT_REQ_LSB = 0;
  localparam int ARB_WEIGHT_RSP_LSB = 8;
  localparam int ARB_WEIGHT_STRM_LSB = 16;
  localparam int ARB_WEIGHT_CRED_LSB = 24;
  localparam logic [REG_DATA_W-1:0] ARB_WEIGHT_RESET = 32'h0101_0101;

  // EQ_PRESET_M<m> (RW): TX and RX preset per rate, EQ_PRESET_W bits each
  localparam int EQ_PRESET_TX_GT2_LSB = 0;
  localparam int EQ_PRESET_TX_GT4_LSB = 4;
  localparam int EQ_PRESET_TX_GT8_LSB = 8;
  localparam int EQ_PRESET_RX_GT2_LSB = 16;
  localparam int EQ_PRESET_RX_GT4_LSB = 20;
  localparam int EQ_PRESET_RX_GT8_LSB = 24;
  localparam int EQ_PRESET_RX_LSB = 16;  // RX presets start here; rate r at + EQ_PRESET_W * r
  localparam logic [REG_DATA_W-1:0] EQ_PRESET_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] EQ_PRESET_MASK = 32'h0FFF_0FFF;

  // LINK_STATUS (RO)
  localparam int LINK_STATUS_LINK_UP_LSB = 0;
  localparam int LINK_STATUS_WIDTH_MISMATCH_LSB = 1;
  localparam int LINK_STATUS_PARTNER_VALID_LSB = 2;
  localparam int LINK_STATUS_SB_UP_LSB = 3;
  localparam int LINK_STATUS_LTSM_STATE_LSB = 8;
  localparam int LINK_STATUS_LTSM_STATE_W = LTSM_STATE_FIELD_W;
  localparam int LINK_STATUS_LSM_STATE_LSB = 16;
  localparam int LINK_STATUS_LSM_STATE_W = LSM_STATE_W;

  // LINK_PARAMS (RO): negotiated values, valid while LINK_STATUS.LINK_UP
  localparam int LINK_PARAMS_RATE_LSB = 0;
  localparam int LINK_PARAMS_RATE_W = 2;
  localparam int LINK_PARAMS_FORMAT_LSB = 4;
  localparam int LINK_PARAMS_FORMAT_W = 2;
  localparam int LINK_PARAMS_WIDTH_LSB = 8;
  localparam int LINK_PARAMS_WIDTH_W = 2;
  localparam int LINK_PARAMS_MODULE_MASK_LSB = 12;
  localparam int LINK_PARAMS_MODULE_MASK_W = NUM_MODULE_SLOTS;
  localparam int LINK_PARAMS_ACTIVE_LANES_LSB = 16;
  localparam int LINK_PARAMS_ACTIVE_LANES_W = LANE_CNT_W;
  localparam logic [REG_DATA_W-1:0] LINK_PARAMS_RESET = 32'h0000_0030;  // FORMAT = FMT_NONE

  // TRAIN_STATUS (RO)
  localparam int TRAIN_STATUS_ATTEMPT_LSB = 0;
  localparam int TRAIN_STATUS_ATTEMPT_W = ATTEMPT_FIELD_W;
  localparam int TRAIN_STATUS_REVERSED_LSB = 8;
  localparam int TRAIN_STATUS_REVERSED_W = NUM_MODULE_SLOTS;
  localparam int TRAIN_STATUS_TRAINERROR_STATE_LSB = 16;
  localparam int TRAIN_STATUS_TRAINERROR_STATE_W = LTSM_STATE_FIELD_W;

  // LANE_REPAIR (RO): repaired lane count of module m in [8m+2:8m]
  localparam int LANE_REPAIR_FIELD_STRIDE = 8;
  localparam int LANE_REPAIR_COUNT_W = SPARE_CNT_W;

  // REPAIR_MAP_M<m> (RO): entry k (k = 0..3) in [8k+7:8k]: [8k+6:8k] physical lane, [8k+7] valid
  localparam int REPAIR_MAP_ENTRY_STRIDE = 8;
  localparam int REPAIR_MAP_LANE_W = LANE_IDX_W;
  localparam int REPAIR_MAP_VALID_OFS = 7;

  // PARTNER_CAP_PHY (RO): layout of CAP_PHY. PARTNER_LINK (RO):
  localparam int PARTNER_LINK_FORMATS_LSB = 0;
  localparam int PARTNER_LINK_FORMATS_W = 3;
  localparam int PARTNER_LINK_STACK_ID_LSB = 4;
  localparam int PARTNER_LINK_AXI_DATA_W_LSB = 16;
  localparam int PARTNER_LINK_AXI_DATA_W_W = AXI_DATA_W_FIELD_W;

  // Link counters: ADDR_CNT_BASE + 4 * index
  typedef enum logic [4:0] {
    CNT_FLIT_TX = 5'd0,
    CNT_FLIT_RX = 5'd1,
    CNT_CRC_ERR = 5'd2,
    CNT_NAK_TX = 5'd3,
    CNT_NAK_RX = 5'd4,
    CNT_REPLAY = 5'd5,
    CNT_ESCALATION = 5'd6,
    CNT_FRAMING_ERR = 5'd7,
    CNT_SB_CRC_DROP = 5'd8,
    CNT_SB_STALE = 5'd9,
    CNT_ID_DROP = 5'd10,
    CNT_MSG_ERR = 5'd11,
    CNT_CREDIT_ERR = 5'd12,
    CNT_RETRAIN = 5'd13,
    CNT_LINKDOWN_SLVERR = 5'd14,
    CNT_AXI_RULE_ERR = 5'd15,
    CNT_STREAM_DROP = 5'd16,
    CNT_PM_ABORT = 5'd17,
    CNT_PM_RESEND = 5'd18,
    CNT_PARTNER_RESET = 5'd20,
    // F256 with FEC
    CNT_FEC_CORR_SYM = 5'd21,
    CNT_FEC_CORR_FLIT = 5'd22,
    CNT_FEC_UNCORR = 5'd23,
    // Module failover
    CNT_MODULE_FAILOVER = 5'd24,
    // Margin sweeps and link health
    CNT_MARGIN_SWEEP = 5'd28,  // sweeps ended normally
    CNT_MARGIN_ABORT = 5'd29,  // sweeps ended by an abort
    CNT_HEALTH_DEGRADE = 5'd30,  // events that marked one or more lanes degrading
    CNT_HEALTH_RETRAIN = 5'd31  // retrains asked by HEALTH_CTRL.AUTO_RETRAIN
  } cnt_idx_e;

  localparam int NUM_COUNTERS = 32;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // LANE_SEL (RW) and LANE_ERR (RO)
  localparam int LANE_SEL_LANE_LSB = 0;
  localparam int LANE_SEL_LANE_W = LANE_IDX_W;
  localparam int LANE_SEL_MODULE_LSB = 8;
  localparam int LANE_SEL_MODULE_W = MODULE_IDX_W;
  localparam logic [REG_DATA_W-1:0] LANE_SEL_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] LANE_SEL_MASK = 32'h0000_037F;
  localparam int LANE_ERR_COUNT_LSB = 0;
  localparam int LANE_ERR_COUNT_W = LANE_ERR_W;

  // FAILOVER_STATUS (RO), FAILOVER_REASON (RO: one reason per module), FAILOVER_CMD (W1S)
  localparam int FAILOVER_STATUS_ACTIVE_LSB = 0;
  localparam int FAILOVER_STATUS_FAILED_LSB = 4;
  localparam int FAILOVER_STATUS_NEG_LSB = 8;
  localparam int FAILOVER_REASON_W = 4;  // per module: [2:0] failover_reason_e, [3] partner
  localparam int FAILOVER_REASON_PEER_BIT = 3;
  localparam int FAILOVER_CMD_REJOIN_LSB = 0;
  localparam logic [REG_DATA_W-1:0] FAILOVER_CMD_MASK = 32'h0000_0001;

  typedef enum logic [2:0] {
    FO_REASON_NONE  = 3'd0,
    FO_REASON_LANES = 3'd1,  // more failed lanes than spares in the current region
    FO_REASON_VALID = 3'd2,  // valid lane or alignment failed
    FO_REASON_CLOCK = 3'd3   // receive forwarded clock not locked at the end of RETRAIN
  } failover_reason_e;

  // FERR_STATUS (W1C)
  localparam int FERR_STATUS_VALID_LSB = 0;
  localparam int FERR_STATUS_MORE_LSB = 1;
  // FERR_MORE_COUNT (RO): errors after the captured one, saturating
  localparam int FERR_MORE_COUNT_W = 16;
  // FERR_CODE (RO)
  localparam int FERR_CODE_CODE_LSB = 0;
  localparam int FERR_CODE_CODE_W = ERR_CODE_W;
  localparam int FERR_CODE_SOURCE_LSB = 8;
  localparam int FERR_CODE_SOURCE_W = 2;
  // FERR_STATE (RO): state of the link when the error was captured
  localparam int FERR_STATE_LTSM_STATE_LSB = 0;
  localparam int FERR_STATE_LTSM_STATE_W = LTSM_STATE_FIELD_W;
  localparam int FERR_STATE_LSM_STATE_LSB = 8;
  localparam int FERR_STATE_LSM_STATE_W = LSM_STATE_W;
  localparam int FERR_STATE_RATE_LSB = 12;
  localparam int FERR_STATE_RATE_W = 2;
  localparam int FERR_STATE_FORMAT_LSB = 16;
  localparam int FERR_STATE_FORMAT_W = 2;
  localparam int FERR_STATE_LINK_UP_LSB = 20;

  // Interrupt causes: bit positions in IRQ_STATUS, IRQ_ENABLE, IRQ_SET and IRQ_PENDING
  typedef enum logic [3:0] {
    IRQ_LINK_UP = 4'd0,
    IRQ_LINK_DOWN = 4'd1,
    IRQ_TRAIN_ERROR = 4'd2,
    IRQ_RETRAIN = 4'd3,
    IRQ_CRC_THRESHOLD = 4'd4,
    IRQ_REPLAY_ESCALATION = 4'd5,
    IRQ_REMOTE_DONE = 4'd6,
    IRQ_REMOTE_ERROR = 4'd7,
    IRQ_PM_ENTRY = 4'd8,
    IRQ_PM_EXIT = 4'd9,
    IRQ_FIRST_ERROR = 4'd10,
    IRQ_WIDTH_MISMATCH = 4'd11,
    IRQ_FEC_THRESHOLD = 4'd12,  // CNT_FEC_CORR_SYM reached FEC_THRESHOLD
    // Margin sweeps and link health
    IRQ_LINK_HEALTH = 4'd13,  // a lane marked degrading (HEALTH_STATUS)
    IRQ_MARGIN_DONE = 4'd14,  // a margin sweep ended
    IRQ_MODULE_FAILOVER = 4'd15  // a module failed over (FAILOVER_STATUS)
  } irq_cause_e;

  localparam int NUM_IRQ = 16;
  localparam logic [REG_DATA_W-1:0] IRQ_MASK = 32'h0000_FFFF;
  localparam logic [REG_DATA_W-1:0] IRQ_ENABLE_RESET = 32'h0000_0000;

  // FEC_CTRL (RW): FEC_REQ asks for F256 with FEC in the next parameter exchange. FEC_STATUS (RO):
  // FEC_ACTIVE (in use on the link), FEC_CAPABLE (the configuration has F256). FEC_THRESHOLD (RW):
  // IRQ_FEC_THRESHOLD when CNT_FEC_CORR_SYM steps from below it to at or above it (0: never).
  localparam int FEC_CTRL_FEC_REQ_LSB = 0;
  localparam logic [REG_DATA_W-1:0] FEC_CTRL_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] FEC_CTRL_MASK = 32'h0000_0001;
  localparam int FEC_STATUS_ACTIVE_LSB = 0;
  localparam int FEC_STATUS_CAPABLE_LSB = 1;
  localparam logic [REG_DATA_W-1:0] FEC_THRESHOLD_RESET = 32'd0;

  // MBOX_ADDR (RW)
  localparam int MBOX_ADDR_ADDR_LSB = 0;
  localparam int MBOX_ADDR_ADDR_W = REG_ADDR_W;
  localparam int MBOX_ADDR_STRB_LSB = 16;
  localparam int MBOX_ADDR_STRB_W = REG_STRB_W;
  localparam logic [REG_DATA_W-1:0] MBOX_ADDR_RESET = 32'h000F_0000;
  localparam logic [REG_DATA_W-1:0] MBOX_ADDR_MASK = 32'h000F_FFFC;
  // MBOX_CMD (W1S, self-clearing; reads 0). Both bits in one write: PSLVERR, nothing starts.
  localparam int MBOX_CMD_READ_LSB = 0;
  localparam int MBOX_CMD_WRITE_LSB = 1;
  // MBOX_STATUS (W1C; BUSY and ERR_CODE are RO)
  localparam int MBOX_STATUS_BUSY_LSB = 0;
  localparam int MBOX_STATUS_DONE_LSB = 1;
  localparam int MBOX_STATUS_ERROR_LSB = 2;
  localparam int MBOX_STATUS_ERR_CODE_LSB = 4;
  localparam int MBOX_STATUS_ERR_CODE_W = 2;

  // Outcome of a remote register access (MBOX_STATUS.ERR_CODE).
  typedef enum logic [1:0] {
    MBOX_OK = 2'd0,
    MBOX_TIMEOUT = 2'd1,  // no completion within TMR_REMOTE_TIMEOUT
    MBOX_REMOTE_ERROR = 2'd2,  // the partner answered with an error (its PSLVERR rules)
    MBOX_NO_SIDEBAND = 2'd3  // refused at once: the sideband is not initialized
  } mbox_status_e;

  // ---------------------------------------------------------------------------------------------
  // Error codes of the first-error capture (FERR_CODE.CODE); the high nibble names the unit
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ERR_SRC_ADAPTER = 2'd0,
    ERR_SRC_PHY = 2'd1,
    ERR_SRC_SIDEBAND = 2'd2,
    ERR_SRC_PROTOCOL = 2'd3
  } err_src_e;

  localparam int NUM_ERR_SRC = 4;

  typedef enum logic [ERR_CODE_W-1:0] {
    ERR_NONE = 8'h00,
    // Adapter: CRC and retry (context: [7:0] received sequence, [15:8] expected sequence)
    ERR_CRC = 8'h10,
    ERR_HDR_RSVD = 8'h11,  // reserved flit type or command; context: header bits [15:0]
    ERR_SEQ_GAP = 8'h12,
    ERR_ACK_INVALID = 8'h13,  // ack/nak of a sequence number not outstanding
    ERR_REPLAY_TIMEOUT = 8'h14,  // context: [7:0] oldest unacknowledged sequence
    ERR_ESCALATION = 8'h15,  // context: [7:0] consecutive replays
    ERR_NAK_TIMEOUT = 8'h16,  // context: [7:0] naked sequence (last good)
    // Adapter: link state manager (context: [2:0] LSM state, [15:8] sideband message code)
    ERR_PARAM_TIMEOUT = 8'h20,
    ERR_NO_COMMON_FORMAT = 8'h21,  // context: [2:0] local mask, [6:4] partner mask
    ERR_PM_TIMEOUT = 8'h22,
    ERR_PARTNER_LINKERROR = 8'h23,
    ERR_SW_LINKERROR = 8'h24,
    // Logical PHY and LTSM (context: [4:0] LTSM state, [15:8] attempt, [23:16] lane,
    // [25:24] module)
    ERR_TRAIN_TIMEOUT = 8'h30,
    ERR_RESEND_EXHAUSTED = 8'h31,
    ERR_CLOCK_REPAIR = 8'h32,
    ERR_VALID_REPAIR = 8'h33,
    ERR_REVERSAL = 8'h34,
    ERR_LANE_REPAIR = 8'h35,
    ERR_SPEED_DEGRADE = 8'h36,
    ERR_PLL_LOCK = 8'h37,
    ERR_DESKEW = 8'h38,
    ERR_FRAMING = 8'h39,
    ERR_CAP_MISMATCH = 8'h3A,
    ERR_MODULE_FAIL = 8'h3B,
    // Sideband controller (context: [15:0] packet header bits or the remote address)
    ERR_SB_CRC = 8'h50,
    ERR_SB_STALE = 8'h51,
    ERR_SB_OVERFLOW = 8'h52,
    ERR_SB_UNKNOWN = 8'h53,
    ERR_REMOTE_TIMEOUT = 8'h54,
    ERR_REMOTE_ERROR = 8'h55,
    ERR_REMOTE_REJECT = 8'h56,
    // Protocol layer (context: [3:0] message type or [1:0] protocol ID, [15:8] tag)
    ERR_PROTO_ID = 8'h60,
    ERR_STACK_ID = 8'h61,
    ERR_MSG_RSVD = 8'h62,
    ERR_CREDIT_OVERFLOW = 8'h63,  // context: [2:0] pool
    ERR_CREDIT_UNDERFLOW = 8'h64,
    ERR_WIDTH_MISMATCH = 8'h65,  // context: [10:0] partner data width
    ERR_LINKDOWN_SLVERR = 8'h66,  // context: [15:0] requests failed at this link down
    ERR_AXI_RULE = 8'h67  // context: [3:0] rule, [4] write, [15:8] AXI ID
  } err_code_e;

  // Further errors that one report stands for besides its own (reports merged into it in the
  // same cycle or while it waited in a crossing); 0 when the report is not valid. The first-error
  // capture adds them to FERR_MORE_COUNT. Saturates at ERR_MORE_MAX (255).
  localparam int ERR_MORE_W = 8;
  localparam logic [ERR_MORE_W-1:0] ERR_MORE_MAX = '1;

  // One error report per unit group; valid for one cycle per error (or per merge of errors).
  typedef struct packed {
    logic valid;
    err_code_e code;
    logic [ERR_CONTEXT_W-1:0] err_context;
    logic [ERR_MORE_W-1:0] more;
  } err_report_t;

  // Saturating sum of two counts of further errors and an increment.
  function automatic logic [ERR_MORE_W-1:0] err_more_add(logic [ERR_MORE_W-1:0] a,
                                                         logic [ERR_MORE_W-1:0] b, logic inc);
    logic [ERR_MORE_W:0] sum;
    sum = {1'b0, a} + {1'b0, b} + (ERR_MORE_W + 1)'(inc);
    return sum[ERR_MORE_W] ? ERR_MORE_MAX : sum[ERR_MORE_W-1:0];
  endfunction

  // Two reports of one cycle as one: keep when valid, else other; a valid report that is not
  // kept adds itself and its further errors to the kept one's.
  function automatic err_report_t err_merge(err_report_t keep, err_report_t other);
    err_report_t r;
    r = keep.valid ? keep : other;
    if (keep.valid && other.valid) begin
      r.more = err_more_add(keep.more, other.more, 1'b1);
    end
    return r;
  endfunction

  // Two reports of one cycle as one, the lower code kept (the first when the codes are equal).
  function automatic err_report_t err_merge_low(err_report_t a, err_report_t b);
    return (b.valid && (!a.valid || (b.code < a.code))) ? err_merge(b, a) : err_merge(a, b);
  endfunction

  typedef err_report_t [NUM_ERR_SRC-1:0] err_reports_t;  // indexed by err_src_e
  // One bit per source group (index err_src_e): a second report of the group in the same cycle
  typedef logic [NUM_ERR_SRC-1:0] err_src_mask_t;

  // ---------------------------------------------------------------------------------------------
  // Register block to units: effective control values (test-length select already applied,
  // format, rate and module limits already clipped to the configuration)
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic link_en;
    logic retrain_req;  // one-cycle pulse (LINK_CMD.RETRAIN)
    logic link_error_req;  // one-cycle pulse (LINK_CMD.LINK_ERROR)
    pm_req_e pm_req;  // PM_REQ_RSVD already mapped to PM_REQ_NONE
    logic loopback;
    logic [FMT_MASK_W-1:0] format_mask;  // LINK_CFG.FORMAT_MASK & cfg.formats
    rate_e max_rate;  // min(LINK_CFG.MAX_RATE, cfg.max_rate)
    logic [MODULE_CNT_W-1:0] max_modules;  // legal count (1, 2, 4) <= cfg.num_modules
    width_e max_width;  // WIDTH_RSVD already mapped to WIDTH_QUARTER
    logic local_stack_id;
  } ctrl_link_t;

  typedef struct packed {
    logic [TIMER_W-1:0] sbinit_timeout;
    logic [TIMER_W-1:0] mbinit_timeout;
    logic [TIMER_W-1:0] mbtrain_timeout;
    logic [TIMER_W-1:0] linkinit_timeout;
    logic [TIMER_W-1:0] resend_timeout;
    logic [LIMIT_W-1:0] resend_limit;
    logic [TIMER_W-1:0] pll_relock;
    logic [TIMER_W-1:0] compare_length;
    logic [LANE_ERR_W-1:0] lane_err_limit;  // errors a lane may show in one compare and pass
  } ctrl_ltsm_t;

  typedef logic [NUM_RATES-1:0][EQ_PRESET_W-1:0] eq_rates_t;  // indexed by rate_e

  typedef struct packed {
    eq_rates_t [NUM_MODULE_SLOTS-1:0] tx_preset;  // [module][rate]
    eq_rates_t [NUM_MODULE_SLOTS-1:0] rx_preset;
  } ctrl_eq_t;

  typedef struct packed {
    logic [MODULE_IDX_W-1:0] sel_module;  // LANE_SEL
    logic [LANE_IDX_W-1:0] sel_lane;
    logic err_clear;  // one-cycle pulse: clear every per-lane error counter (CNT_CTRL.CLEAR_LANE)
  } ctrl_lane_t;

  typedef struct packed {
    logic [TIMER_W-1:0] ack_interval;
    logic [TIMER_W-1:0] nak_timer;
    logic [TIMER_W-1:0] replay_timer;
    logic [LIMIT_W-1:0] escalation_limit;
    logic [TIMER_W-1:0] lsm_timeout;
    logic fec_req;  // FEC_CTRL.FEC_REQ: ask for F256 with FEC in the parameter exchange
  } ctrl_adapter_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight;  // indexed by msg_class_e
    logic [TIMER_W-1:0] partial_flit_timeout;
    logic [TIMER_W-1:0] credit_return_timer;
    logic [LIMIT_W-1:0] credit_return_threshold;
  } ctrl_proto_t;

  typedef struct packed {logic [TIMER_W-1:0] remote_timeout;} ctrl_sb_t;

  typedef struct packed {
    ctrl_link_t    link;
    ctrl_ltsm_t    ltsm;
    ctrl_eq_t      eq;
    ctrl_lane_t    lane;
    ctrl_adapter_t adapter;
    ctrl_proto_t   proto;
    ctrl_sb_t      sb;
  } ctrl_t;

  // ---------------------------------------------------------------------------------------------
  // Units to register block: status (levels)
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic valid;
    logic [LANE_IDX_W-1:0] lane;  // physical lane index within the module
  } repair_entry_t;

  // The partner's offer received in MBINIT.PARAM (SB_PARAM_REQ data, dnb_phy_pkg::phy_param_t):
  // modules, lanes per module and top rate as offered (after the partner's LINK_CFG limits).
  typedef struct packed {
    logic valid;  // received in the current training attempt
    pkg_style_e pkg_style;
    logic [MODULE_CNT_W-1:0] modules;
    logic [LANE_CNT_W-1:0] lanes;
    logic [SPARE_CNT_W-1:0] spares;
    logic [CAP_PHY_WORD_W_W-1:0] word_w;
    rate_e max_rate;
    logic [AXI_DATA_W_FIELD_W-1:0] axi_data_w;
  } partner_phy_cap_t;

  typedef struct packed {
    logic [LTSM_STATE_FIELD_W-1:0] ltsm_state;
    logic sb_up;  // sideband initialized (LTSM past SBINIT, not in RESET)
    rate_e rate;
    width_e width;
    logic [NUM_MODULE_SLOTS-1:0] module_mask;
    logic [LANE_CNT_W-1:0] active_lanes;  // data lanes in use per module
    logic [ATTEMPT_FIELD_W-1:0] attempt;
    logic [NUM_MODULE_SLOTS-1:0] reversed;
    logic [LTSM_STATE_FIELD_W-1:0]
        trainerror_state;  // state from which TRAINERROR was last entered
    logic [NUM_MODULE_SLOTS-1:0][SPARE_CNT_W-1:0] repaired;  // repaired lanes per module
    repair_entry_t [NUM_MODULE_SLOTS-1:0][MAX_SPARES-1:0] repair_map;  // ascending lane order
    logic [LANE_ERR_W-1:0] lane_err_count;  // counter of the lane ctrl_t.lane selects
    partner_phy_cap_t partner;
    logic [NUM_MODULE_SLOTS-1:0] fo_active;  // modules in use now (module_active)
    logic [NUM_MODULE_SLOTS-1:0] fo_failed;  // modules failed over and not rejoined
    logic [NUM_MODULE_SLOTS-1:0] fo_neg;  // negotiated modules
    logic [NUM_MODULE_SLOTS-1:0][FAILOVER_REASON_W-1:0] fo_reason;  // last reason per module
  } status_phy_t;

  // Partner parameters received in the adapter parameter exchange (LM_PARAM_REQ/RSP).
  typedef struct packed {
    logic valid;
    logic [FMT_MASK_W-1:0] formats;
    logic stack_id;
    credits_t pools;
  } partner_link_t;

  typedef struct packed {
    lsm_state_e lsm_state;
    logic link_up;  // as dnb_link_if.link_up
    logic width_mismatch;  // as dnb_link_if.width_mismatch
    flit_fmt_e format;  // FMT_NONE while the link is down
    logic fec;  // F256 with FEC in use (0 while the link is down)
    partner_link_t partner;
  } status_adapter_t;

  typedef struct packed {
    status_phy_t     phy;
    status_adapter_t adapter;
  } status_t;

  // ---------------------------------------------------------------------------------------------
  // Units to register block: counter events (lclk, one cycle each; a unit in another clock domain
  // crosses its events itself). Each field feeds one counter; the register block adds them.
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [EV_MULTI_W-1:0] flit_tx;  // flits sent on the RDI this cycle (payload, NOP, PDS, replay)
    logic [EV_MULTI_W-1:0] flit_rx;  // flits received with a good CRC (Raw: FDI beats)
    logic [EV_MULTI_W-1:0] crc_error;  // flit errors: bad CRC, framing error, reserved type
    logic nak_tx;
    logic nak_rx;
    logic replay;  // a replay started (also a restart by a nak during a replay)
    logic escalation;  // consecutive replays reached TMR_ESCALATION_LIMIT: retrain requested
    logic pm_entry;  // the LSM entered L1 or L2
    logic pm_exit;  // the LSM returned from L1 or L2 to ACTIVE
    logic stale_msg;  // the LSM discarded a link-management message it can never expect
    logic pm_abort;  // the LSM ended a PM entry because traffic waited at the FDI
    logic pm_resend;  // the LSM sent its LM_PM_ACK again in PM_ENTER (the first one was lost)
    logic [2:0] fec_corr_sym;  // FEC: symbols corrected in the received flit (0..4)
    logic fec_corr_flit;  // FEC: a received flit had at least one symbol corrected
    logic fec_uncorr;  // FEC: a received flit had an uncorrectable codeword
  } ev_adapter_t;

  typedef struct packed {
    logic framing_error;  // an RDI word flagged with a valid-lane framing error
    logic retrain;  // the LTSM entered RETRAIN
    logic train_error;  // the LTSM entered TRAINERROR
    logic stale_msg;  // the LTSM discarded a training message of an earlier attempt
    logic partner_reset;  // the partner's reset notice or SBINIT seen in ACTIVE, L1 or L2
    logic module_failover;  // a training exit took one or more modules out of the link
  } ev_phy_t;

  typedef struct packed {
    logic crc_drop;  // a received sideband packet dropped for a bad CRC
  } ev_sb_t;

  typedef struct packed {
    logic id_drop;  // a flit dropped for an unsupported protocol ID or a foreign stack ID
    logic msg_error;  // reserved message type, response of a tag not outstanding, RLAST wrong
    logic credit_error;  // a credit counter saturated (Raw format)
    logic slverr_wr;  // a write answered SLVERR because the link dropped
    logic slverr_rd;  // a read answered SLVERR because the link dropped (once per burst)
    logic axi_rule_error;  // an AXI request broke a rule and was answered locally, or WLAST wrong
    logic stream_drop;  // a stream transfer discarded because the link was not usable
  } ev_proto_t;

  typedef struct packed {
    ev_adapter_t adapter;
    ev_phy_t     phy;
    ev_sb_t      sb;
    ev_proto_t   proto;
  } events_t;

  // ---------------------------------------------------------------------------------------------
  // Remote register access: mailbox request to the sideband controller and its outcome
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] strb;
  } mbox_req_t;

  typedef struct packed {
    mbox_status_e status;
    logic [REG_DATA_W-1:0] rdata;
  } mbox_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------------------------

  // Places a non-negative integer into a field of a register value (configuration constants).
  function automatic logic [REG_DATA_W-1:0] put_field(int value, int lsb, int width);
    logic [REG_DATA_W-1:0] u;
    logic [REG_DATA_W-1:0] mask;
    u = unsigned'(value);
    mask = ~({REG_DATA_W{1'b1}} << width);
    return (u & mask) << lsb;
  endfunction

  // Capability register values of a configuration.
  function automatic logic [REG_DATA_W-1:0] cap_phy_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.num_modules, CAP_PHY_MODULES_LSB, CAP_PHY_MODULES_W);
    v |= put_field(cfg.lanes, CAP_PHY_LANES_LSB, CAP_PHY_LANES_W);
    v |= put_field(cfg.spares, CAP_PHY_SPARES_LSB, CAP_PHY_SPARES_W);
    v |= put_field(cfg.word_w, CAP_PHY_WORD_W_LSB, CAP_PHY_WORD_W_W);
    v[CAP_PHY_MAX_RATE_LSB+:CAP_PHY_MAX_RATE_W]   = cfg.max_rate;
    v[CAP_PHY_PKG_STYLE_LSB+:CAP_PHY_PKG_STYLE_W] = cfg.pkg_style;
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_adapter_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v[CAP_ADAPTER_FORMATS_LSB+:CAP_ADAPTER_FORMATS_W] = cfg.formats;
    v |= put_field(cfg.fdi_bytes, CAP_ADAPTER_FDI_BYTES_LSB, CAP_ADAPTER_FDI_BYTES_W);
    v |= put_field(rdi_bytes(cfg), CAP_ADAPTER_RDI_BYTES_LSB, CAP_ADAPTER_RDI_BYTES_W);
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_protocol_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.axi_data_w, CAP_PROTOCOL_AXI_DATA_W_LSB, CAP_PROTOCOL_AXI_DATA_W_W);
    v |= put_field(cfg.axi_addr_w, CAP_PROTOCOL_AXI_ADDR_W_LSB, CAP_PROTOCOL_AXI_ADDR_W_W);
    v |= put_field(cfg.axi_id_w, CAP_PROTOCOL_AXI_ID_W_LSB, CAP_PROTOCOL_AXI_ID_W_W);
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_user_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.axi_user_w, CAP_USER_AXI_USER_W_LSB, CAP_USER_AXI_USER_W_W);
    v |= put_field(cfg.axis_id_w, CAP_USER_AXIS_ID_W_LSB, CAP_USER_AXIS_ID_W_W);
    v |= put_field(cfg.axis_dest_w, CAP_USER_AXIS_DEST_W_LSB, CAP_USER_AXIS_DEST_W_W);
    v |= put_field(cfg.axis_user_w, CAP_USER_AXIS_USER_W_LSB, CAP_USER_AXIS_USER_W_W);
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_tags_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.wr_tags, CAP_TAGS_WR_TAGS_LSB, CAP_TAGS_WR_TAGS_W);
    v |= put_field(cfg.rd_tags, CAP_TAGS_RD_TAGS_LSB, CAP_TAGS_RD_TAGS_W);
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_buffers_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.retry_flits, CAP_BUFFERS_RETRY_FLITS_LSB, CAP_BUFFERS_RETRY_FLITS_W);
    v |= put_field(cfg.deskew_depth, CAP_BUFFERS_DESKEW_DEPTH_LSB, CAP_BUFFERS_DESKEW_DEPTH_W);
    v |= put_field(cfg.sb_word_w, CAP_BUFFERS_SB_WORD_W_LSB, CAP_BUFFERS_SB_WORD_W_W);
    v |= put_field(
        cfg.seq_explicit_max, CAP_BUFFERS_SEQ_EXPLICIT_MAX_LSB, CAP_BUFFERS_SEQ_EXPLICIT_MAX_W
    );
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_pools0_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.pool_wreq_hdr, POOLS0_WREQ_HDR_LSB, POOL_FIELD_W);
    v |= put_field(cfg.pool_wreq_data, POOLS0_WREQ_DATA_LSB, POOL_FIELD_W);
    v |= put_field(cfg.pool_rreq_hdr, POOLS0_RREQ_HDR_LSB, POOL_FIELD_W);
    v |= put_field(cfg.pool_rsp_hdr, POOLS0_RSP_HDR_LSB, POOL_FIELD_W);
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_pools1_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.pool_rsp_data, POOLS1_RSP_DATA_LSB, POOL_FIELD_W);
    v |= put_field(cfg.pool_strm_data, POOLS1_STRM_DATA_LSB, POOL_FIELD_W);
    return v;
  endfunction

  function automatic logic [REG_DATA_W-1:0] cap_beats_value(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v |= put_field(cfg.wdb_beats, CAP_BEATS_WDB_BEATS_LSB, CAP_BEATS_WDB_BEATS_W);
    v |= put_field(cfg.rob_beats, CAP_BEATS_ROB_BEATS_LSB, CAP_BEATS_ROB_BEATS_W);
    return v;
  endfunction

  // LINK_CFG reset: every supported format, the top rate, every module, full width, stack ID 0.
  function automatic logic [REG_DATA_W-1:0] link_cfg_reset(cfg_t cfg);
    logic [REG_DATA_W-1:0] v;
    v = '0;
    v[LINK_CFG_FORMAT_MASK_LSB+:LINK_CFG_FORMAT_MASK_W] = cfg.formats;
    v[LINK_CFG_MAX_RATE_LSB+:LINK_CFG_MAX_RATE_W] = cfg.max_rate;
    v |= put_field(cfg.num_modules, LINK_CFG_MAX_MODULES_LSB, LINK_CFG_MAX_MODULES_W);
    v[LINK_CFG_MAX_WIDTH_LSB+:LINK_CFG_MAX_WIDTH_W] = WIDTH_FULL;
    return v;
  endfunction

  // Per-module register slots exist for modules 0 .. cfg.num_modules-1 only.
  function automatic logic module_slot_present(cfg_t cfg, reg_addr_t addr, reg_addr_t base);
    int slot;
    slot = (int'(addr) - int'(base)) >>> 2;
    return slot < cfg.num_modules;
  endfunction

  // Access type of a word address (addr[1:0] is checked separately: nonzero is PSLVERR).
  function automatic reg_access_e reg_access(cfg_t cfg, reg_addr_t addr);
    reg_addr_t a;
    a = addr & ~reg_addr_t'(3);
    if (a >= ADDR_EQ_PRESET_BASE &&
        int'(a) < int'(ADDR_EQ_PRESET_BASE) + 4 * NUM_MODULE_SLOTS) begin
      return module_slot_present(cfg, a, ADDR_EQ_PRESET_BASE) ? ACC_RW : ACC_NONE;
    end
    if (a >= ADDR_REPAIR_MAP_BASE &&
        int'(a) < int'(ADDR_REPAIR_MAP_BASE) + 4 * NUM_MODULE_SLOTS) begin
      return module_slot_present(cfg, a, ADDR_REPAIR_MAP_BASE) ? ACC_RO : ACC_NONE;
    end
    if (a >= ADDR_CNT_BASE && int'(a) < int'(ADDR_CNT_BASE) + 4 * NUM_COUNTERS) return ACC_RO;
    case (a)
      ADDR_VERSION, ADDR_CAP_PHY, ADDR_CAP_ADAPTER, ADDR_CAP_PROTOCOL, ADDR_CAP_USER, ADDR_CAP_TAGS,
          ADDR_CAP_BUFFERS, ADDR_CAP_POOLS0, ADDR_CAP_POOLS1, ADDR_CAP_BEATS:
      return ACC_RO;
      ADDR_LINK_CTRL, ADDR_LINK_CFG, ADDR_TRAIN_CFG, ADDR_CRC_ERR_THRESHOLD, ADDR_SCRATCH:
      return ACC_RW;
      ADDR_LINK_CMD, ADDR_CNT_CTRL: return ACC_W1S;
      ADDR_TMR_SBINIT_TIMEOUT, ADDR_TMR_MBINIT_TIMEOUT, ADDR_TMR_MBTRAIN_TIMEOUT,
          ADDR_TMR_LINKINIT_TIMEOUT, ADDR_TMR_RESEND_TIMEOUT, ADDR_TMR_RESEND_LIMIT,
          ADDR_TMR_PLL_RELOCK, ADDR_TMR_COMPARE_LENGTH, ADDR_TMR_ACK_INTERVAL, ADDR_TMR_NAK,
          ADDR_TMR_REPLAY, ADDR_TMR_ESCALATION_LIMIT, ADDR_TMR_LSM_TIMEOUT, ADDR_TMR_CREDIT_RETURN,
          ADDR_TMR_CREDIT_THRESHOLD, ADDR_TMR_PARTIAL_FLIT, ADDR_TMR_REMOTE_TIMEOUT,
          ADDR_ARB_WEIGHT:
      return ACC_RW;
      ADDR_LINK_STATUS, ADDR_LINK_PARAMS, ADDR_TRAIN_STATUS, ADDR_LANE_REPAIR, ADDR_PARTNER_CAP_PHY,
          ADDR_PARTNER_LINK, ADDR_PARTNER_POOLS0, ADDR_PARTNER_POOLS1, ADDR_TIME_LO, ADDR_TIME_HI:
      return ACC_RO;
      ADDR_LANE_SEL: return ACC_RW;
      ADDR_LANE_ERR: return ACC_RO;
      ADDR_FERR_STATUS: return ACC_W1C;
      ADDR_FERR_CODE, ADDR_FERR_TIME_LO, ADDR_FERR_TIME_HI, ADDR_FERR_CONTEXT, ADDR_FERR_STATE,
          ADDR_FERR_MORE_COUNT:
      return ACC_RO;
      ADDR_IRQ_STATUS: return ACC_W1C;
      ADDR_IRQ_ENABLE: return ACC_RW;
      ADDR_IRQ_SET: return ACC_W1S;
      ADDR_IRQ_PENDING: return ACC_RO;
      ADDR_MBOX_ADDR, ADDR_MBOX_WDATA: return ACC_RW;
      ADDR_MBOX_CMD: return ACC_W1S;
      ADDR_MBOX_STATUS: return ACC_W1C;
      ADDR_MBOX_RDATA: return ACC_RO;
      // Margin region
      ADDR_MARGIN_CTRL, ADDR_MARGIN_LANES0, ADDR_MARGIN_LANES1, ADDR_MARGIN_LANES2,
          ADDR_MARGIN_WORDS, ADDR_MARGIN_SETTLE, ADDR_MARGIN_RES_SEL, ADDR_HEALTH_CTRL,
          ADDR_HEALTH_WINDOW, ADDR_HEALTH_THRESHOLD:
      return ACC_RW;
      ADDR_MARGIN_CMD: return ACC_W1S;
      ADDR_MARGIN_STATUS, ADDR_MARGIN_RES: return ACC_RO;
      ADDR_HEALTH_STATUS: return ACC_W1C;
      ADDR_FEC_CTRL, ADDR_FEC_THRESHOLD: return ACC_RW;
      ADDR_FEC_STATUS: return ACC_RO;
      ADDR_FAILOVER_STATUS, ADDR_FAILOVER_REASON: return ACC_RO;
      ADDR_FAILOVER_CMD: return ACC_W1S;
      default: return ACC_NONE;
    endcase
  endfunction

  // The partner's remote accesses may not reach the mailbox (no nested remote access).
  function automatic logic remote_allowed(reg_addr_t addr);
    return !(addr >= ADDR_MBOX_FIRST && addr <= ADDR_MBOX_LAST);
  endfunction

endpackage
