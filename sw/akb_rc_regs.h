/* Akebia-RC register map */
#ifndef AKB_RC_REGS_H
#define AKB_RC_REGS_H

/* Register offsets (bytes) */
#define AKB_RC_ID              0x000u
#define AKB_RC_VERSION         0x004u
#define AKB_RC_CTRL            0x008u
#define AKB_RC_STATUS          0x00Cu
#define AKB_RC_ERR             0x010u
#define AKB_RC_ERR_FIRST       0x014u
#define AKB_RC_IRQ_EN          0x018u
#define AKB_RC_PARAMS          0x01Cu
#define AKB_RC_CMD             0x020u
#define AKB_RC_CFG_GEN         0x024u
#define AKB_RC_CFG(n)          (0x040u + 4u * (n))
#define AKB_RC_CFG_WORDS       12u
#define AKB_RC_CNT_REQUESTS    0x080u
#define AKB_RC_CNT_PICTURES    0x084u
#define AKB_RC_CNT_RECORDS     0x088u
#define AKB_RC_CNT_LOST        0x08Cu
#define AKB_RC_CNT_UNDERFLOWS  0x090u
#define AKB_RC_CNT_OVERFLOWS   0x094u
#define AKB_RC_CNT_STUFFING    0x098u

/* Fixed values */
#define AKB_RC_ID_VALUE        0x414B5243u
#define AKB_RC_VERSION_VALUE   0x00010001u

/* CTRL */
#define AKB_RC_CTRL_ENABLE     (1u << 0)

/* STATUS */
#define AKB_RC_STATUS_IDLE         (1u << 0)
#define AKB_RC_STATUS_IFQ_EMPTY    (1u << 1)
#define AKB_RC_STATUS_IFQ_FULL     (1u << 2)
#define AKB_RC_STATUS_IFQ_COUNT_SHIFT  8
#define AKB_RC_STATUS_IFQ_COUNT_MASK   (0xFFu << AKB_RC_STATUS_IFQ_COUNT_SHIFT)

/* PARAMS */
#define AKB_RC_PARAMS_NUM_STREAMS_MASK        0x000001FFu
#define AKB_RC_PARAMS_SLICES_IN_FLIGHT_SHIFT  16
#define AKB_RC_PARAMS_SLICES_IN_FLIGHT_MASK   (0x7Fu << AKB_RC_PARAMS_SLICES_IN_FLIGHT_SHIFT)

/* Error bits; ERR and IRQ_EN use bit n, ERR_FIRST and the slice response n + 1 */
#define AKB_RC_ERR_REQ_STREAM      0u
#define AKB_RC_ERR_REQ_DISABLED    1u
#define AKB_RC_ERR_REQ_TYPE        2u
#define AKB_RC_ERR_REQ_RANGE       3u
#define AKB_RC_ERR_REQ_ORDER       4u
#define AKB_RC_ERR_ACT_COUNT       5u
#define AKB_RC_ERR_STAT_LOST       6u
#define AKB_RC_ERR_STAT_STRAY      7u
#define AKB_RC_ERR_STAT_MBCOUNT    8u
#define AKB_RC_ERR_STAT_ABORTED    9u
#define AKB_RC_ERR_CMD_REFUSED     10u
#define AKB_RC_ERR_CPB_UNDERFLOW   11u
#define AKB_RC_ERR_BOUND_UNMET     12u

#define AKB_RC_ERR_BIT(n)          (1u << (n))
#define AKB_RC_ERR_MASK            0x00001FFFu

/* ERR_FIRST */
#define AKB_RC_ERR_FIRST_CODE_MASK     0x0000000Fu
#define AKB_RC_ERR_FIRST_STREAM_SHIFT  8
#define AKB_RC_ERR_FIRST_STREAM_MASK   (0xFFu << AKB_RC_ERR_FIRST_STREAM_SHIFT)
#define AKB_RC_ERR_FIRST_VALID         (1u << 31)

/* CMD */
#define AKB_RC_CMD_OP_MASK         0x00000007u
#define AKB_RC_CMD_STREAM_SHIFT    8
#define AKB_RC_CMD_STREAM_MASK     (0xFFu << AKB_RC_CMD_STREAM_SHIFT)
#define AKB_RC_CMD_REFUSED         (1u << 16)
#define AKB_RC_CMD_WORD(op, stream) \
  (((op) & AKB_RC_CMD_OP_MASK) | (((stream) & 0xFFu) << AKB_RC_CMD_STREAM_SHIFT))

#define AKB_RC_OP_COMMIT           1u
#define AKB_RC_OP_INIT             2u
#define AKB_RC_OP_ABANDON          3u
#define AKB_RC_OP_FLUSH_ALL        4u
#define AKB_RC_OP_READ             5u

/* CFG_GEN */
#define AKB_RC_CFG_GEN_MASK        0x0000FFFFu

/* CFG0 */
#define AKB_RC_CFG0_ENABLE          (1u << 0)
#define AKB_RC_CFG0_MODE_SHIFT      1
#define AKB_RC_CFG0_MODE_MASK       (0x3u << AKB_RC_CFG0_MODE_SHIFT)
#define AKB_RC_CFG0_BIT_DEPTH_SHIFT 3
#define AKB_RC_CFG0_BIT_DEPTH_MASK  (0x3u << AKB_RC_CFG0_BIT_DEPTH_SHIFT)
#define AKB_RC_CFG0_BU_STEP_SHIFT   5
#define AKB_RC_CFG0_BU_STEP_MASK    (0x7u << AKB_RC_CFG0_BU_STEP_SHIFT)
#define AKB_RC_CFG0_BU_TOL_SHIFT    8
#define AKB_RC_CFG0_BU_TOL_MASK     (0xFFu << AKB_RC_CFG0_BU_TOL_SHIFT)
#define AKB_RC_CFG0_BU_SIZE_SHIFT   16
#define AKB_RC_CFG0_BU_SIZE_MASK    (0xFFFFu << AKB_RC_CFG0_BU_SIZE_SHIFT)

#define AKB_RC_MODE_CQP             0u
#define AKB_RC_MODE_CBR             1u
#define AKB_RC_MODE_VBR             2u

/* CFG1 to CFG4 are whole words: rate_bits, peak_bits, cpb_size, cpb_init */
#define AKB_RC_CFG_RATE_BITS        1u
#define AKB_RC_CFG_PEAK_BITS        2u
#define AKB_RC_CFG_CPB_SIZE         3u
#define AKB_RC_CFG_CPB_INIT         4u

/* CFG5 */
#define AKB_RC_CFG5_TMIN_MASK       0x00FFFFFFu
#define AKB_RC_CFG5_MAX_DQP_SHIFT   24
#define AKB_RC_CFG5_MAX_DQP_MASK    (0x3Fu << AKB_RC_CFG5_MAX_DQP_SHIFT)

/* CFG6 and CFG7: signed 12-bit ratios, alpha, smooth */
#define AKB_RC_CFG6_RATIO_I_MASK    0x00000FFFu
#define AKB_RC_CFG6_RATIO_P_SHIFT   12
#define AKB_RC_CFG6_RATIO_P_MASK    (0xFFFu << AKB_RC_CFG6_RATIO_P_SHIFT)
#define AKB_RC_CFG7_RATIO_B_MASK    0x00000FFFu
#define AKB_RC_CFG7_ALPHA_SHIFT     12
#define AKB_RC_CFG7_ALPHA_MASK      (0x3FFu << AKB_RC_CFG7_ALPHA_SHIFT)
#define AKB_RC_CFG7_SMOOTH_SHIFT    22
#define AKB_RC_CFG7_SMOOTH_MASK     (0x1FFu << AKB_RC_CFG7_SMOOTH_SHIFT)

/* CFG8 */
#define AKB_RC_CFG8_ACT_WEIGHT_MASK   0x000001FFu
#define AKB_RC_CFG8_GAIN_SHIFT        9
#define AKB_RC_CFG8_GAIN_MASK         (0x1FFu << AKB_RC_CFG8_GAIN_SHIFT)
#define AKB_RC_CFG8_AQ_STRENGTH_SHIFT 18
#define AKB_RC_CFG8_AQ_STRENGTH_MASK  (0x3Fu << AKB_RC_CFG8_AQ_STRENGTH_SHIFT)
#define AKB_RC_CFG8_AQ_LIMIT_SHIFT    24
#define AKB_RC_CFG8_AQ_LIMIT_MASK     (0xFu << AKB_RC_CFG8_AQ_LIMIT_SHIFT)
#define AKB_RC_CFG8_VBR_DECAY_SHIFT   28
#define AKB_RC_CFG8_VBR_DECAY_MASK    (0xFu << AKB_RC_CFG8_VBR_DECAY_SHIFT)

/* CFG9, CFG10 and CFG11 hold the QP set of I, P and B (7-bit signed each) */
#define AKB_RC_CFG_QP_I             9u
#define AKB_RC_CFG_QP_P             10u
#define AKB_RC_CFG_QP_B             11u
#define AKB_RC_CFG_QP_MIN_SHIFT     0
#define AKB_RC_CFG_QP_MAX_SHIFT     8
#define AKB_RC_CFG_QP_CONST_SHIFT   16
#define AKB_RC_CFG_QP_INIT_SHIFT    24
#define AKB_RC_CFG_QP_FIELD_MASK    0x7Fu

#endif /* AKB_RC_REGS_H */
