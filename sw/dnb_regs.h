/*
 * dnb_regs.h - register map of the Danube-D2D die-to-die link controller.
 *
 * Byte offsets from the block's APB base, field shifts and masks (masks in register position),
 * reset values and test-length timer values. Written by hand: it must be kept in step with the
 * specification chapter "Register map" (doc/spec/registers.rst), which is the source, and with the
 * SystemVerilog package dnb_reg_pkg (rtl/pkg/dnb_reg_pkg.sv). Change the chapter first.
 *
 * Conventions: DNB_REG_<REG> is the byte offset of a register; DNB_<REG>_<FIELD>_SHIFT and
 * DNB_<REG>_<FIELD>_MASK locate a field; DNB_<REG>_RESET is a reset value. All registers are
 * 32 bits wide and must be accessed as aligned 32-bit words.
 */
#ifndef DNB_REGS_H
#define DNB_REGS_H

#define DNB_REG_SPACE_BYTES 0x1000u

/* ---------------------------------------------------------------------------------------------
 * Capabilities (RO)
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_VERSION      0x000u
#define DNB_REG_CAP_PHY      0x004u
#define DNB_REG_CAP_ADAPTER  0x008u
#define DNB_REG_CAP_PROTOCOL 0x00Cu
#define DNB_REG_CAP_USER     0x010u
#define DNB_REG_CAP_TAGS     0x014u
#define DNB_REG_CAP_BUFFERS  0x018u
#define DNB_REG_CAP_POOLS0   0x01Cu
#define DNB_REG_CAP_POOLS1   0x020u
#define DNB_REG_CAP_BEATS    0x024u

#define DNB_VERSION_MINOR_SHIFT    0u
#define DNB_VERSION_MINOR_MASK     0x000000FFu
#define DNB_VERSION_MAJOR_SHIFT    8u
#define DNB_VERSION_MAJOR_MASK     0x0000FF00u
#define DNB_VERSION_BLOCK_ID_SHIFT 16u
#define DNB_VERSION_BLOCK_ID_MASK  0xFFFF0000u
#define DNB_BLOCK_ID               0xD2DBu
#define DNB_VERSION_RESET          0xD2DB0100u

/* CAP_PHY; also the layout of PARTNER_CAP_PHY */
#define DNB_CAP_PHY_MODULES_SHIFT   0u
#define DNB_CAP_PHY_MODULES_MASK    0x00000007u
#define DNB_CAP_PHY_LANES_SHIFT     4u
#define DNB_CAP_PHY_LANES_MASK      0x000007F0u
#define DNB_CAP_PHY_SPARES_SHIFT    12u
#define DNB_CAP_PHY_SPARES_MASK     0x00007000u
#define DNB_CAP_PHY_WORD_W_SHIFT    16u
#define DNB_CAP_PHY_WORD_W_MASK     0x003F0000u
#define DNB_CAP_PHY_MAX_RATE_SHIFT  24u
#define DNB_CAP_PHY_MAX_RATE_MASK   0x03000000u
#define DNB_CAP_PHY_PKG_STYLE_SHIFT 28u
#define DNB_CAP_PHY_PKG_STYLE_MASK  0x10000000u

#define DNB_CAP_ADAPTER_FORMATS_SHIFT   0u
#define DNB_CAP_ADAPTER_FORMATS_MASK    0x00000007u
#define DNB_CAP_ADAPTER_FDI_BYTES_SHIFT 4u
#define DNB_CAP_ADAPTER_FDI_BYTES_MASK  0x00003FF0u
#define DNB_CAP_ADAPTER_RDI_BYTES_SHIFT 16u
#define DNB_CAP_ADAPTER_RDI_BYTES_MASK  0x03FF0000u

#define DNB_CAP_PROTOCOL_AXI_DATA_W_SHIFT 0u
#define DNB_CAP_PROTOCOL_AXI_DATA_W_MASK  0x000007FFu
#define DNB_CAP_PROTOCOL_AXI_ADDR_W_SHIFT 16u
#define DNB_CAP_PROTOCOL_AXI_ADDR_W_MASK  0x007F0000u
#define DNB_CAP_PROTOCOL_AXI_ID_W_SHIFT   24u
#define DNB_CAP_PROTOCOL_AXI_ID_W_MASK    0x0F000000u

#define DNB_CAP_USER_AXI_USER_W_SHIFT  0u
#define DNB_CAP_USER_AXI_USER_W_MASK   0x0000001Fu
#define DNB_CAP_USER_AXIS_ID_W_SHIFT   8u
#define DNB_CAP_USER_AXIS_ID_W_MASK    0x00000F00u
#define DNB_CAP_USER_AXIS_DEST_W_SHIFT 16u
#define DNB_CAP_USER_AXIS_DEST_W_MASK  0x000F0000u
#define DNB_CAP_USER_AXIS_USER_W_SHIFT 24u
#define DNB_CAP_USER_AXIS_USER_W_MASK  0x3F000000u

#define DNB_CAP_TAGS_WR_TAGS_SHIFT 0u
#define DNB_CAP_TAGS_WR_TAGS_MASK  0x000001FFu
#define DNB_CAP_TAGS_RD_TAGS_SHIFT 16u
#define DNB_CAP_TAGS_RD_TAGS_MASK  0x01FF0000u

#define DNB_CAP_BUFFERS_RETRY_FLITS_SHIFT      0u
#define DNB_CAP_BUFFERS_RETRY_FLITS_MASK       0x000000FFu
#define DNB_CAP_BUFFERS_DESKEW_DEPTH_SHIFT     8u
#define DNB_CAP_BUFFERS_DESKEW_DEPTH_MASK      0x00007F00u
#define DNB_CAP_BUFFERS_SB_WORD_W_SHIFT        16u
#define DNB_CAP_BUFFERS_SB_WORD_W_MASK         0x00FF0000u
#define DNB_CAP_BUFFERS_SEQ_EXPLICIT_MAX_SHIFT 24u
#define DNB_CAP_BUFFERS_SEQ_EXPLICIT_MAX_MASK  0x1F000000u

/* CAP_POOLS0/1; also the layout of PARTNER_POOLS0/1 */
#define DNB_POOLS0_WREQ_HDR_SHIFT  0u
#define DNB_POOLS0_WREQ_HDR_MASK   0x000000FFu
#define DNB_POOLS0_WREQ_DATA_SHIFT 8u
#define DNB_POOLS0_WREQ_DATA_MASK  0x0000FF00u
#define DNB_POOLS0_RREQ_HDR_SHIFT  16u
#define DNB_POOLS0_RREQ_HDR_MASK   0x00FF0000u
#define DNB_POOLS0_RSP_HDR_SHIFT   24u
#define DNB_POOLS0_RSP_HDR_MASK    0xFF000000u
#define DNB_POOLS1_RSP_DATA_SHIFT  0u
#define DNB_POOLS1_RSP_DATA_MASK   0x000000FFu
#define DNB_POOLS1_STRM_DATA_SHIFT 8u
#define DNB_POOLS1_STRM_DATA_MASK  0x0000FF00u

#define DNB_CAP_BEATS_WDB_BEATS_SHIFT 0u
#define DNB_CAP_BEATS_WDB_BEATS_MASK  0x0000FFFFu
#define DNB_CAP_BEATS_ROB_BEATS_SHIFT 16u
#define DNB_CAP_BEATS_ROB_BEATS_MASK  0xFFFF0000u

/* Encodings shared by several fields */
#define DNB_RATE_GT2      0u
#define DNB_RATE_GT4      1u
#define DNB_RATE_GT8      2u
#define DNB_FMT_MASK_RAW  0x1u
#define DNB_FMT_MASK_F68  0x2u
#define DNB_FMT_MASK_F256 0x4u
#define DNB_FMT_RAW       0u /* LINK_PARAMS.FORMAT and FERR_STATE.FORMAT */
#define DNB_FMT_F68       1u
#define DNB_FMT_F256      2u
#define DNB_FMT_NONE      3u
#define DNB_WIDTH_FULL    0u
#define DNB_WIDTH_HALF    1u
#define DNB_WIDTH_QUARTER 2u

/* ---------------------------------------------------------------------------------------------
 * Control
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_LINK_CTRL         0x040u /* RW  */
#define DNB_REG_LINK_CMD          0x044u /* W1S */
#define DNB_REG_LINK_CFG          0x048u /* RW  */
#define DNB_REG_TRAIN_CFG         0x04Cu /* RW  */
#define DNB_REG_CRC_ERR_THRESHOLD 0x050u /* RW  */
#define DNB_REG_CNT_CTRL          0x054u /* W1S */
#define DNB_REG_SCRATCH           0x07Cu /* RW  */

#define DNB_LINK_CTRL_LINK_EN_SHIFT     0u
#define DNB_LINK_CTRL_LINK_EN_MASK      0x00000001u
#define DNB_LINK_CTRL_TEST_TIMERS_SHIFT 1u
#define DNB_LINK_CTRL_TEST_TIMERS_MASK  0x00000002u
#define DNB_LINK_CTRL_LOOPBACK_SHIFT    2u
#define DNB_LINK_CTRL_LOOPBACK_MASK     0x00000004u
#define DNB_LINK_CTRL_PM_REQ_SHIFT      4u
#define DNB_LINK_CTRL_PM_REQ_MASK       0x00000030u
#define DNB_LINK_CTRL_RESET             0x00000000u
#define DNB_PM_REQ_NONE                 0u
#define DNB_PM_REQ_L1                   1u
#define DNB_PM_REQ_L2                   2u

#define DNB_LINK_CMD_RETRAIN_SHIFT    0u
#define DNB_LINK_CMD_RETRAIN_MASK     0x00000001u
#define DNB_LINK_CMD_LINK_ERROR_SHIFT 1u
#define DNB_LINK_CMD_LINK_ERROR_MASK  0x00000002u

/* LINK_CFG reset depends on the configuration: FORMAT_MASK = CAP_ADAPTER.FORMATS,
 * MAX_RATE = CAP_PHY.MAX_RATE, MAX_MODULES = CAP_PHY.MODULES, MAX_WIDTH = 0, LOCAL_STACK_ID = 0. */
#define DNB_LINK_CFG_FORMAT_MASK_SHIFT    0u
#define DNB_LINK_CFG_FORMAT_MASK_MASK     0x00000007u
#define DNB_LINK_CFG_MAX_RATE_SHIFT       4u
#define DNB_LINK_CFG_MAX_RATE_MASK        0x00000030u
#define DNB_LINK_CFG_MAX_MODULES_SHIFT    8u
#define DNB_LINK_CFG_MAX_MODULES_MASK     0x00000700u
#define DNB_LINK_CFG_MAX_WIDTH_SHIFT      12u
#define DNB_LINK_CFG_MAX_WIDTH_MASK       0x00003000u
#define DNB_LINK_CFG_LOCAL_STACK_ID_SHIFT 16u
#define DNB_LINK_CFG_LOCAL_STACK_ID_MASK  0x00010000u
#define DNB_LINK_CFG_RESET_BBDFE          0x00000227u /* Baseband-DFE */
#define DNB_LINK_CFG_RESET_RFCTL          0x00000113u /* RF-control */

#define DNB_TRAIN_CFG_LANE_ERR_LIMIT_SHIFT 0u
#define DNB_TRAIN_CFG_LANE_ERR_LIMIT_MASK  0x0000FFFFu
#define DNB_TRAIN_CFG_RESET                0x00000000u

#define DNB_CRC_ERR_THRESHOLD_RESET 256u

#define DNB_CNT_CTRL_CLEAR_SHIFT      0u
#define DNB_CNT_CTRL_CLEAR_MASK       0x00000001u
#define DNB_CNT_CTRL_CLEAR_LANE_SHIFT 1u
#define DNB_CNT_CTRL_CLEAR_LANE_MASK  0x00000002u

#define DNB_SCRATCH_RESET 0x00000000u

/* ---------------------------------------------------------------------------------------------
 * Timers (RW). VALUE in [23:0] (lclk cycles) or [7:0] (counts). _RESET: register reset value;
 * _TEST: effective value while LINK_CTRL.TEST_TIMERS is set.
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_TMR_SBINIT_TIMEOUT   0x100u
#define DNB_REG_TMR_MBINIT_TIMEOUT   0x104u
#define DNB_REG_TMR_MBTRAIN_TIMEOUT  0x108u
#define DNB_REG_TMR_LINKINIT_TIMEOUT 0x10Cu
#define DNB_REG_TMR_RESEND_TIMEOUT   0x110u
#define DNB_REG_TMR_RESEND_LIMIT     0x114u
#define DNB_REG_TMR_PLL_RELOCK       0x118u
#define DNB_REG_TMR_COMPARE_LENGTH   0x11Cu
#define DNB_REG_TMR_ACK_INTERVAL     0x140u
#define DNB_REG_TMR_NAK              0x144u
#define DNB_REG_TMR_REPLAY           0x148u
#define DNB_REG_TMR_ESCALATION_LIMIT 0x14Cu
#define DNB_REG_TMR_LSM_TIMEOUT      0x150u
#define DNB_REG_TMR_CREDIT_RETURN    0x160u
#define DNB_REG_TMR_CREDIT_THRESHOLD 0x164u
#define DNB_REG_TMR_PARTIAL_FLIT     0x168u
#define DNB_REG_TMR_REMOTE_TIMEOUT   0x180u

#define DNB_TMR_VALUE_SHIFT 0u
#define DNB_TMR_VALUE_MASK  0x00FFFFFFu /* timers */
/* counts: RESEND_LIMIT, ESCALATION_LIMIT, CREDIT_THRESHOLD */
#define DNB_TMR_COUNT_MASK  0x000000FFu

#define DNB_TMR_SBINIT_TIMEOUT_RESET   4000000u
#define DNB_TMR_SBINIT_TIMEOUT_TEST    20000u
#define DNB_TMR_MBINIT_TIMEOUT_RESET   4000000u
#define DNB_TMR_MBINIT_TIMEOUT_TEST    10000u
#define DNB_TMR_MBTRAIN_TIMEOUT_RESET  4000000u
#define DNB_TMR_MBTRAIN_TIMEOUT_TEST   10000u
#define DNB_TMR_LINKINIT_TIMEOUT_RESET 4000000u
#define DNB_TMR_LINKINIT_TIMEOUT_TEST  10000u
#define DNB_TMR_RESEND_TIMEOUT_RESET   50000u
#define DNB_TMR_RESEND_TIMEOUT_TEST    1000u
#define DNB_TMR_RESEND_LIMIT_RESET     8u
#define DNB_TMR_RESEND_LIMIT_TEST      4u
#define DNB_TMR_PLL_RELOCK_RESET       10000u
#define DNB_TMR_PLL_RELOCK_TEST        200u
#define DNB_TMR_COMPARE_LENGTH_RESET   8192u
#define DNB_TMR_COMPARE_LENGTH_TEST    128u
#define DNB_TMR_ACK_INTERVAL_RESET     8u
#define DNB_TMR_ACK_INTERVAL_TEST      8u
#define DNB_TMR_NAK_RESET              256u
#define DNB_TMR_NAK_TEST               128u
#define DNB_TMR_REPLAY_RESET           1024u
#define DNB_TMR_REPLAY_TEST            256u
#define DNB_TMR_ESCALATION_LIMIT_RESET 4u
#define DNB_TMR_ESCALATION_LIMIT_TEST  4u
#define DNB_TMR_LSM_TIMEOUT_RESET      100000u
#define DNB_TMR_LSM_TIMEOUT_TEST       5000u
#define DNB_TMR_CREDIT_RETURN_RESET    32u
#define DNB_TMR_CREDIT_RETURN_TEST     32u
#define DNB_TMR_CREDIT_THRESHOLD_RESET 8u
#define DNB_TMR_CREDIT_THRESHOLD_TEST  8u
#define DNB_TMR_PARTIAL_FLIT_RESET     0u
#define DNB_TMR_PARTIAL_FLIT_TEST      0u
#define DNB_TMR_REMOTE_TIMEOUT_RESET   100000u
#define DNB_TMR_REMOTE_TIMEOUT_TEST    5000u

/* ---------------------------------------------------------------------------------------------
 * Arbitration weights and equalization presets (RW)
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_ARB_WEIGHT         0x1C0u
#define DNB_ARB_WEIGHT_REQ_SHIFT   0u
#define DNB_ARB_WEIGHT_REQ_MASK    0x000000FFu
#define DNB_ARB_WEIGHT_RSP_SHIFT   8u
#define DNB_ARB_WEIGHT_RSP_MASK    0x0000FF00u
#define DNB_ARB_WEIGHT_STRM_SHIFT  16u
#define DNB_ARB_WEIGHT_STRM_MASK   0x00FF0000u
#define DNB_ARB_WEIGHT_CRED_SHIFT  24u
#define DNB_ARB_WEIGHT_CRED_MASK   0xFF000000u
#define DNB_ARB_WEIGHT_RESET       0x01010101u

#define DNB_NUM_MODULE_SLOTS         4u
#define DNB_REG_EQ_PRESET(m)         (0x200u + 4u * (unsigned)(m))
#define DNB_EQ_PRESET_TX_GT2_SHIFT   0u
#define DNB_EQ_PRESET_TX_GT2_MASK    0x0000000Fu
#define DNB_EQ_PRESET_TX_GT4_SHIFT   4u
#define DNB_EQ_PRESET_TX_GT4_MASK    0x000000F0u
#define DNB_EQ_PRESET_TX_GT8_SHIFT   8u
#define DNB_EQ_PRESET_TX_GT8_MASK    0x00000F00u
#define DNB_EQ_PRESET_RX_GT2_SHIFT   16u
#define DNB_EQ_PRESET_RX_GT2_MASK    0x000F0000u
#define DNB_EQ_PRESET_RX_GT4_SHIFT   20u
#define DNB_EQ_PRESET_RX_GT4_MASK    0x00F00000u
#define DNB_EQ_PRESET_RX_GT8_SHIFT   24u
#define DNB_EQ_PRESET_RX_GT8_MASK    0x0F000000u
#define DNB_EQ_PRESET_RESET          0x00000000u

/* ---------------------------------------------------------------------------------------------
 * Status (RO)
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_LINK_STATUS     0x300u
#define DNB_REG_LINK_PARAMS     0x304u
#define DNB_REG_TRAIN_STATUS    0x308u
#define DNB_REG_LANE_REPAIR     0x30Cu
#define DNB_REG_REPAIR_MAP(m)   (0x310u + 4u * (unsigned)(m))
#define DNB_REG_PARTNER_CAP_PHY 0x320u /* layout of CAP_PHY */
#define DNB_REG_PARTNER_LINK    0x324u
#define DNB_REG_PARTNER_POOLS0  0x328u /* layout of CAP_POOLS0 */
#define DNB_REG_PARTNER_POOLS1  0x32Cu /* layout of CAP_POOLS1 */
#define DNB_REG_TIME_LO         0x330u
#define DNB_REG_TIME_HI         0x334u

#define DNB_LINK_STATUS_LINK_UP_SHIFT        0u
#define DNB_LINK_STATUS_LINK_UP_MASK         0x00000001u
#define DNB_LINK_STATUS_WIDTH_MISMATCH_SHIFT 1u
#define DNB_LINK_STATUS_WIDTH_MISMATCH_MASK  0x00000002u
#define DNB_LINK_STATUS_PARTNER_VALID_SHIFT  2u
#define DNB_LINK_STATUS_PARTNER_VALID_MASK   0x00000004u
#define DNB_LINK_STATUS_SB_UP_SHIFT          3u
#define DNB_LINK_STATUS_SB_UP_MASK           0x00000008u
#define DNB_LINK_STATUS_LTSM_STATE_SHIFT     8u
#define DNB_LINK_STATUS_LTSM_STATE_MASK      0x00001F00u
#define DNB_LINK_STATUS_LSM_STATE_SHIFT      16u
#define DNB_LINK_STATUS_LSM_STATE_MASK       0x00070000u

/* LTSM_STATE encoding (LINK_STATUS, TRAIN_STATUS.TRAINERROR_STATE, FERR_STATE); the source is the
 * chapter "Link training state machine" (dnb_phy_pkg::ltsm_state_e). */
#define DNB_LTSM_RESET              0u
#define DNB_LTSM_SBINIT             1u
#define DNB_LTSM_MBINIT_PARAM       2u
#define DNB_LTSM_MBINIT_CAL         3u
#define DNB_LTSM_MBINIT_REPAIRCLK   4u
#define DNB_LTSM_MBINIT_REPAIRVAL   5u
#define DNB_LTSM_MBINIT_REVERSAL    6u
#define DNB_LTSM_MBINIT_REPAIRMB    7u
#define DNB_LTSM_RETRAIN            8u
#define DNB_LTSM_MBTRAIN_SPEEDCHANGE  9u
#define DNB_LTSM_MBTRAIN_DATATRAIN  10u
#define DNB_LTSM_MBTRAIN_REPAIR     11u
#define DNB_LTSM_MBTRAIN_SPEEDDEGRADE 12u
#define DNB_LTSM_LINKINIT           13u
#define DNB_LTSM_ACTIVE             14u
#define DNB_LTSM_L1                 15u
#define DNB_LTSM_L2                 16u
#define DNB_LTSM_TRAINERROR         17u

/* LSM_STATE encoding */
#define DNB_LSM_RESET     0u
#define DNB_LSM_ACTIVE    1u
#define DNB_LSM_L1        2u
#define DNB_LSM_L2        3u
#define DNB_LSM_RETRAIN   4u
#define DNB_LSM_LINKERROR 5u

#define DNB_LINK_PARAMS_RATE_SHIFT         0u
#define DNB_LINK_PARAMS_RATE_MASK          0x00000003u
#define DNB_LINK_PARAMS_FORMAT_SHIFT       4u
#define DNB_LINK_PARAMS_FORMAT_MASK        0x00000030u
#define DNB_LINK_PARAMS_WIDTH_SHIFT        8u
#define DNB_LINK_PARAMS_WIDTH_MASK         0x00000300u
#define DNB_LINK_PARAMS_MODULE_MASK_SHIFT  12u
#define DNB_LINK_PARAMS_MODULE_MASK_MASK   0x0000F000u
#define DNB_LINK_PARAMS_ACTIVE_LANES_SHIFT 16u
#define DNB_LINK_PARAMS_ACTIVE_LANES_MASK  0x007F0000u
#define DNB_LINK_PARAMS_RESET              0x00000030u

#define DNB_TRAIN_STATUS_ATTEMPT_SHIFT          0u
#define DNB_TRAIN_STATUS_ATTEMPT_MASK           0x000000FFu
#define DNB_TRAIN_STATUS_REVERSED_SHIFT         8u
#define DNB_TRAIN_STATUS_REVERSED_MASK          0x00000F00u
#define DNB_TRAIN_STATUS_TRAINERROR_STATE_SHIFT 16u
#define DNB_TRAIN_STATUS_TRAINERROR_STATE_MASK  0x001F0000u

/* LANE_REPAIR: count of module m at bits [8m+2:8m] */
#define DNB_LANE_REPAIR_SHIFT(m) (8u * (unsigned)(m))
#define DNB_LANE_REPAIR_MASK(m)  (0x7u << DNB_LANE_REPAIR_SHIFT(m))

/* REPAIR_MAP_M<m>: entry k at bits [8k+7:8k]: lane [8k+6:8k], valid [8k+7] */
#define DNB_REPAIR_MAP_LANE_SHIFT(k)  (8u * (unsigned)(k))
#define DNB_REPAIR_MAP_LANE_MASK(k)   (0x7Fu << DNB_REPAIR_MAP_LANE_SHIFT(k))
#define DNB_REPAIR_MAP_VALID_MASK(k)  (0x80u << DNB_REPAIR_MAP_LANE_SHIFT(k))

#define DNB_PARTNER_LINK_FORMATS_SHIFT    0u
#define DNB_PARTNER_LINK_FORMATS_MASK     0x00000007u
#define DNB_PARTNER_LINK_STACK_ID_SHIFT   4u
#define DNB_PARTNER_LINK_STACK_ID_MASK    0x00000010u
#define DNB_PARTNER_LINK_AXI_DATA_W_SHIFT 16u
#define DNB_PARTNER_LINK_AXI_DATA_W_MASK  0x07FF0000u

/* ---------------------------------------------------------------------------------------------
 * Link counters (RO, saturating 32-bit, cleared by CNT_CTRL.CLEAR)
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_CNT_BASE          0x400u
#define DNB_REG_CNT(i)            (DNB_REG_CNT_BASE + 4u * (unsigned)(i))
#define DNB_CNT_FLIT_TX           0u
#define DNB_CNT_FLIT_RX           1u
#define DNB_CNT_CRC_ERR           2u
#define DNB_CNT_NAK_TX            3u
#define DNB_CNT_NAK_RX            4u
#define DNB_CNT_REPLAY            5u
#define DNB_CNT_ESCALATION        6u
#define DNB_CNT_FRAMING_ERR       7u
#define DNB_CNT_SB_CRC_DROP       8u
#define DNB_CNT_SB_STALE          9u
#define DNB_CNT_ID_DROP           10u
#define DNB_CNT_MSG_ERR           11u
#define DNB_CNT_CREDIT_ERR        12u
#define DNB_CNT_RETRAIN           13u
#define DNB_CNT_LINKDOWN_SLVERR   14u
#define DNB_CNT_AXI_RULE_ERR      15u
#define DNB_CNT_STREAM_DROP       16u
#define DNB_CNT_PM_ABORT          17u
#define DNB_CNT_PM_RESEND         18u
#define DNB_CNT_PARTNER_RESET     20u
#define DNB_CNT_FEC_CORR_SYM      21u
#define DNB_CNT_FEC_CORR_FLIT     22u
#define DNB_CNT_FEC_UNCORR        23u
#define DNB_CNT_MODULE_FAILOVER   24u
#define DNB_CNT_MARGIN_SWEEP      28u
#define DNB_CNT_MARGIN_ABORT      29u
#define DNB_CNT_HEALTH_DEGRADE    30u
#define DNB_CNT_HEALTH_RETRAIN    31u
#define DNB_NUM_COUNTERS          32u /* 19 and 25..27 reserved, read 0 */
#define DNB_CNT_MAX               0xFFFFFFFFu

/* ---------------------------------------------------------------------------------------------
 * Per-physical-lane error counters
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_LANE_SEL            0x480u /* RW */
#define DNB_REG_LANE_ERR            0x484u /* RO */
#define DNB_LANE_SEL_LANE_SHIFT     0u
#define DNB_LANE_SEL_LANE_MASK      0x0000007Fu
#define DNB_LANE_SEL_MODULE_SHIFT   8u
#define DNB_LANE_SEL_MODULE_MASK    0x00000300u
#define DNB_LANE_SEL_RESET          0x00000000u
#define DNB_LANE_ERR_COUNT_SHIFT    0u
#define DNB_LANE_ERR_COUNT_MASK     0x0000FFFFu

/* ---------------------------------------------------------------------------------------------
 * First-error capture
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_FERR_STATUS  0x500u /* W1C */
#define DNB_REG_FERR_CODE    0x504u
#define DNB_REG_FERR_TIME_LO 0x508u
#define DNB_REG_FERR_TIME_HI 0x50Cu
#define DNB_REG_FERR_CONTEXT 0x510u
#define DNB_REG_FERR_STATE   0x514u
#define DNB_REG_FERR_MORE_COUNT 0x518u /* errors after the captured one, saturating 16 bits */

#define DNB_FERR_STATUS_VALID_SHIFT     0u
#define DNB_FERR_STATUS_VALID_MASK      0x00000001u
#define DNB_FERR_STATUS_MORE_SHIFT      1u
#define DNB_FERR_STATUS_MORE_MASK       0x00000002u
#define DNB_FERR_CODE_CODE_SHIFT        0u
#define DNB_FERR_CODE_CODE_MASK         0x000000FFu
#define DNB_FERR_CODE_SOURCE_SHIFT      8u
#define DNB_FERR_CODE_SOURCE_MASK       0x00000300u
#define DNB_FERR_STATE_LTSM_STATE_SHIFT 0u
#define DNB_FERR_STATE_LTSM_STATE_MASK  0x0000001Fu
#define DNB_FERR_STATE_LSM_STATE_SHIFT  8u
#define DNB_FERR_STATE_LSM_STATE_MASK   0x00000700u
#define DNB_FERR_STATE_RATE_SHIFT       12u
#define DNB_FERR_STATE_RATE_MASK        0x00003000u
#define DNB_FERR_STATE_FORMAT_SHIFT     16u
#define DNB_FERR_STATE_FORMAT_MASK      0x00030000u
#define DNB_FERR_STATE_LINK_UP_SHIFT    20u
#define DNB_FERR_STATE_LINK_UP_MASK     0x00100000u

/* FERR_CODE.SOURCE */
#define DNB_ERR_SRC_ADAPTER  0u
#define DNB_ERR_SRC_PHY      1u
#define DNB_ERR_SRC_SIDEBAND 2u
#define DNB_ERR_SRC_PROTOCOL 3u

/* FERR_CODE.CODE */
#define DNB_ERR_NONE              0x00u
#define DNB_ERR_CRC               0x10u
#define DNB_ERR_HDR_RSVD          0x11u
#define DNB_ERR_SEQ_GAP           0x12u
#define DNB_ERR_ACK_INVALID       0x13u
#define DNB_ERR_REPLAY_TIMEOUT    0x14u
#define DNB_ERR_ESCALATION        0x15u
#define DNB_ERR_NAK_TIMEOUT       0x16u
#define DNB_ERR_PARAM_TIMEOUT     0x20u
#define DNB_ERR_NO_COMMON_FORMAT  0x21u
#define DNB_ERR_PM_TIMEOUT        0x22u
#define DNB_ERR_PARTNER_LINKERROR 0x23u
#define DNB_ERR_SW_LINKERROR      0x24u
#define DNB_ERR_TRAIN_TIMEOUT     0x30u
#define DNB_ERR_RESEND_EXHAUSTED  0x31u
#define DNB_ERR_CLOCK_REPAIR      0x32u
#define DNB_ERR_VALID_REPAIR      0x33u
#define DNB_ERR_REVERSAL          0x34u
#define DNB_ERR_LANE_REPAIR       0x35u
#define DNB_ERR_SPEED_DEGRADE     0x36u
#define DNB_ERR_PLL_LOCK          0x37u
#define DNB_ERR_DESKEW            0x38u
#define DNB_ERR_FRAMING           0x39u
#define DNB_ERR_CAP_MISMATCH      0x3Au
#define DNB_ERR_MODULE_FAIL       0x3Bu
#define DNB_ERR_SB_CRC            0x50u
#define DNB_ERR_SB_STALE          0x51u
#define DNB_ERR_SB_OVERFLOW       0x52u
#define DNB_ERR_SB_UNKNOWN        0x53u
#define DNB_ERR_REMOTE_TIMEOUT    0x54u
#define DNB_ERR_REMOTE_ERROR      0x55u
#define DNB_ERR_REMOTE_REJECT     0x56u
#define DNB_ERR_PROTO_ID          0x60u
#define DNB_ERR_STACK_ID          0x61u
#define DNB_ERR_MSG_RSVD          0x62u
#define DNB_ERR_CREDIT_OVERFLOW   0x63u
#define DNB_ERR_CREDIT_UNDERFLOW  0x64u
#define DNB_ERR_WIDTH_MISMATCH    0x65u
#define DNB_ERR_LINKDOWN_SLVERR   0x66u
#define DNB_ERR_AXI_RULE          0x67u

/* ---------------------------------------------------------------------------------------------
 * Interrupts
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_IRQ_STATUS  0x600u /* W1C */
#define DNB_REG_IRQ_ENABLE  0x604u /* RW  */
#define DNB_REG_IRQ_SET     0x608u /* W1S */
#define DNB_REG_IRQ_PENDING 0x60Cu /* RO  */

#define DNB_IRQ_LINK_UP           (1u << 0)
#define DNB_IRQ_LINK_DOWN         (1u << 1)
#define DNB_IRQ_TRAIN_ERROR       (1u << 2)
#define DNB_IRQ_RETRAIN           (1u << 3)
#define DNB_IRQ_CRC_THRESHOLD     (1u << 4)
#define DNB_IRQ_REPLAY_ESCALATION (1u << 5)
#define DNB_IRQ_REMOTE_DONE       (1u << 6)
#define DNB_IRQ_REMOTE_ERROR      (1u << 7)
#define DNB_IRQ_PM_ENTRY          (1u << 8)
#define DNB_IRQ_PM_EXIT           (1u << 9)
#define DNB_IRQ_FIRST_ERROR       (1u << 10)
#define DNB_IRQ_WIDTH_MISMATCH    (1u << 11)
#define DNB_IRQ_FEC_THRESHOLD     (1u << 12)
#define DNB_IRQ_LINK_HEALTH       (1u << 13)
#define DNB_IRQ_MARGIN_DONE       (1u << 14)
#define DNB_IRQ_MODULE_FAILOVER   (1u << 15)
#define DNB_IRQ_ALL               0x0000FFFFu
#define DNB_NUM_IRQ               16u
#define DNB_IRQ_ENABLE_RESET      0x00000000u

/* ---------------------------------------------------------------------------------------------
 * Remote register access mailbox (refused to the partner's remote accesses)
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_MBOX_ADDR   0x700u /* RW  */
#define DNB_REG_MBOX_WDATA  0x704u /* RW  */
#define DNB_REG_MBOX_CMD    0x708u /* W1S */
#define DNB_REG_MBOX_STATUS 0x70Cu /* W1C; BUSY and ERR_CODE RO */
#define DNB_REG_MBOX_RDATA  0x710u /* RO  */

#define DNB_MBOX_ADDR_ADDR_SHIFT       0u
#define DNB_MBOX_ADDR_ADDR_MASK        0x0000FFFCu
#define DNB_MBOX_ADDR_STRB_SHIFT       16u
#define DNB_MBOX_ADDR_STRB_MASK        0x000F0000u
#define DNB_MBOX_ADDR_RESET            0x000F0000u
#define DNB_MBOX_CMD_READ_SHIFT        0u
#define DNB_MBOX_CMD_READ_MASK         0x00000001u
#define DNB_MBOX_CMD_WRITE_SHIFT       1u
#define DNB_MBOX_CMD_WRITE_MASK        0x00000002u
#define DNB_MBOX_STATUS_BUSY_SHIFT     0u
#define DNB_MBOX_STATUS_BUSY_MASK      0x00000001u
#define DNB_MBOX_STATUS_DONE_SHIFT     1u
#define DNB_MBOX_STATUS_DONE_MASK      0x00000002u
#define DNB_MBOX_STATUS_ERROR_SHIFT    2u
#define DNB_MBOX_STATUS_ERROR_MASK     0x00000004u
#define DNB_MBOX_STATUS_ERR_CODE_SHIFT 4u
#define DNB_MBOX_STATUS_ERR_CODE_MASK  0x00000030u
#define DNB_MBOX_OK                    0u
#define DNB_MBOX_TIMEOUT               1u
#define DNB_MBOX_REMOTE_ERROR          2u
#define DNB_MBOX_NO_SIDEBAND           3u
#define DNB_MBOX_FIRST                 0x700u /* remote accesses to FIRST..LAST are refused */
#define DNB_MBOX_LAST                  0x7FFu

/* ---------------------------------------------------------------------------------------------
 * Margin region: margin sweeps and link health (0x900 - 0x9FF)
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_MARGIN_CTRL      0x900u /* RW  */
#define DNB_REG_MARGIN_LANES(k)  (0x904u + 4u * (unsigned)(k)) /* RW, k = 0..2 */
#define DNB_REG_MARGIN_WORDS     0x910u /* RW (timer) */
#define DNB_REG_MARGIN_SETTLE    0x914u /* RW (timer) */
#define DNB_REG_MARGIN_CMD       0x918u /* W1S */
#define DNB_REG_MARGIN_STATUS    0x91Cu /* RO  */
#define DNB_REG_MARGIN_RES_SEL   0x920u /* RW  */
#define DNB_REG_MARGIN_RES       0x924u /* RO  */
#define DNB_REG_HEALTH_CTRL      0x930u /* RW  */
#define DNB_REG_HEALTH_WINDOW    0x934u /* RW (timer) */
#define DNB_REG_HEALTH_THRESHOLD 0x938u /* RW  */
#define DNB_REG_HEALTH_STATUS    0x940u /* RO, DEGRADED W1C */

#define DNB_MARGIN_CTRL_MODE_SHIFT        0u
#define DNB_MARGIN_CTRL_MODE_MASK         0x00000001u
#define DNB_MARGIN_CTRL_TX_PRBS_SHIFT     1u
#define DNB_MARGIN_CTRL_TX_PRBS_MASK      0x00000002u
#define DNB_MARGIN_CTRL_MODULE_SHIFT      2u
#define DNB_MARGIN_CTRL_MODULE_MASK       0x0000000Cu
#define DNB_MARGIN_CTRL_PHASE_STEPS_SHIFT 8u
#define DNB_MARGIN_CTRL_PHASE_STEPS_MASK  0x00000F00u
#define DNB_MARGIN_CTRL_VREF_STEPS_SHIFT  12u
#define DNB_MARGIN_CTRL_VREF_STEPS_MASK   0x0000F000u
#define DNB_MARGIN_CTRL_ERR_LIMIT_SHIFT   16u
#define DNB_MARGIN_CTRL_ERR_LIMIT_MASK    0xFFFF0000u
#define DNB_MARGIN_CTRL_RESET             0x00008800u
#define DNB_MARGIN_MODE_TRAIN             0u
#define DNB_MARGIN_MODE_ACTIVE            1u
#define DNB_MARGIN_CMD_START_MASK         0x00000001u
#define DNB_MARGIN_CMD_ABORT_MASK         0x00000002u
#define DNB_MARGIN_STATUS_BUSY_MASK       0x00000001u
#define DNB_MARGIN_STATUS_DONE_MASK       0x00000002u
#define DNB_MARGIN_STATUS_ABORTED_MASK    0x00000004u
#define DNB_MARGIN_STATUS_REFUSED_MASK    0x00000008u
#define DNB_MARGIN_STATUS_LANE_SHIFT      8u
#define DNB_MARGIN_STATUS_LANE_MASK       0x00007F00u
#define DNB_MARGIN_RES_SEL_LANE_SHIFT     0u
#define DNB_MARGIN_RES_SEL_LANE_MASK      0x0000007Fu
#define DNB_MARGIN_RES_SEL_DIR_SHIFT      8u
#define DNB_MARGIN_RES_SEL_DIR_MASK       0x00000300u
#define DNB_MARGIN_RES_SEL_STEP_SHIFT     10u
#define DNB_MARGIN_RES_SEL_STEP_MASK      0x00003C00u
#define DNB_MARGIN_DIR_LEFT               0u
#define DNB_MARGIN_DIR_RIGHT              1u
#define DNB_MARGIN_DIR_DOWN               2u
#define DNB_MARGIN_DIR_UP                 3u
/* Results RAM summary word (step 0) */
#define DNB_MARGIN_SUM_MEASURED_MASK      0x00008000u
#define DNB_MARGIN_SUM_NO_EDGE_MASK       0x00004000u
#define DNB_MARGIN_SUM_SKIPPED_MASK       0x00002000u
#define DNB_MARGIN_SUM_MARGIN_SHIFT       0u
#define DNB_MARGIN_SUM_MARGIN_MASK        0x0000000Fu
#define DNB_HEALTH_CTRL_EN_MASK           0x00000001u
#define DNB_HEALTH_CTRL_AUTO_RETRAIN_MASK 0x00000002u
#define DNB_HEALTH_CTRL_MIN_MARGIN_SHIFT  8u
#define DNB_HEALTH_CTRL_MIN_MARGIN_MASK   0x00000F00u
#define DNB_HEALTH_CTRL_RESET             0x00000200u
#define DNB_HEALTH_STATUS_DEGRADED_MASK   0x00000001u
#define DNB_HEALTH_STATUS_MODULE_SHIFT    8u
#define DNB_HEALTH_STATUS_MODULE_MASK     0x00000300u
#define DNB_HEALTH_STATUS_LANE_SHIFT      16u
#define DNB_HEALTH_STATUS_LANE_MASK       0x007F0000u

/* ---------------------------------------------------------------------------------------------
 * FEC region (0x800 - 0x83F): F256 with FEC
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_FEC_CTRL      0x800u /* RW  */
#define DNB_REG_FEC_STATUS    0x804u /* RO  */
#define DNB_REG_FEC_THRESHOLD 0x808u /* RW  */

#define DNB_FEC_CTRL_FEC_REQ_SHIFT    0u
#define DNB_FEC_CTRL_FEC_REQ_MASK     0x00000001u
#define DNB_FEC_STATUS_ACTIVE_SHIFT   0u
#define DNB_FEC_STATUS_ACTIVE_MASK    0x00000001u
#define DNB_FEC_STATUS_CAPABLE_SHIFT  1u
#define DNB_FEC_STATUS_CAPABLE_MASK   0x00000002u

/* Extract and insert a field: DNB_FIELD_GET(DNB_LINK_STATUS_LSM_STATE, value). */
#define DNB_FIELD_GET(f, v) (((v) & f##_MASK) >> f##_SHIFT)
#define DNB_FIELD_PUT(f, x) (((unsigned)(x) << f##_SHIFT) & f##_MASK)

/* ---------------------------------------------------------------------------------------------
 * Module failover region 0xA00 - 0xA3F
 * ------------------------------------------------------------------------------------------- */
#define DNB_REG_FAILOVER_STATUS 0xA00u /* RO  */
#define DNB_REG_FAILOVER_REASON 0xA04u /* RO  */
#define DNB_REG_FAILOVER_CMD    0xA08u /* W1S */

#define DNB_FAILOVER_STATUS_ACTIVE_SHIFT 0u
#define DNB_FAILOVER_STATUS_ACTIVE_MASK  0x0000000Fu
#define DNB_FAILOVER_STATUS_FAILED_SHIFT 4u
#define DNB_FAILOVER_STATUS_FAILED_MASK  0x000000F0u
#define DNB_FAILOVER_STATUS_NEG_SHIFT    8u
#define DNB_FAILOVER_STATUS_NEG_MASK     0x00000F00u
/* FAILOVER_REASON: 4 bits per module at [4m+3:4m]; [2:0] reason, [3] found by the partner */
#define DNB_FAILOVER_REASON_SHIFT(m)     (4u * (m))
#define DNB_FAILOVER_REASON_MASK         0x7u
#define DNB_FAILOVER_REASON_PARTNER      0x8u
#define DNB_FAILOVER_REASON_NONE         0u
#define DNB_FAILOVER_REASON_LANES        1u
#define DNB_FAILOVER_REASON_VALID        2u
#define DNB_FAILOVER_REASON_CLOCK        3u
#define DNB_FAILOVER_CMD_REJOIN          0x00000001u

#endif /* DNB_REGS_H */
