/* Akebia-EC register map */
#ifndef AKB_EC_REGS_H
#define AKB_EC_REGS_H

/* Register offsets (bytes) */
#define AKB_EC_ID             0x000u
#define AKB_EC_VERSION        0x004u
#define AKB_EC_BUILD          0x008u
#define AKB_EC_CTRL           0x010u
#define AKB_EC_IRQ_EN         0x014u
#define AKB_EC_STATUS         0x018u
#define AKB_EC_ERR_STICKY     0x01Cu
#define AKB_EC_ERR_FIRST      0x020u
#define AKB_EC_ERR_FIRST_MB   0x024u
#define AKB_EC_CNT_ERRORS     0x028u
#define AKB_EC_CNT_SLICES     0x040u
#define AKB_EC_CNT_NALS       0x044u
#define AKB_EC_CNT_MBS        0x048u
#define AKB_EC_CNT_BINS       0x04Cu
#define AKB_EC_CNT_BYTES      0x050u
#define AKB_EC_CNT_ABORTS     0x054u
#define AKB_EC_CNT_IN_BEATS   0x058u
#define AKB_EC_CNT_OUT_BEATS  0x05Cu
#define AKB_EC_CNT_BIN_CYCLES 0x060u
#define AKB_EC_FIRST_BIN_LAST 0x064u

/* Fixed values */
#define AKB_EC_ID_VALUE       0x414B4543u
#define AKB_EC_VERSION_VALUE  0x00010101u

/* BUILD */
#define AKB_EC_BUILD_CABAC          (1u << 0)
#define AKB_EC_BUILD_TRANSFORM_8X8  (1u << 1)
#define AKB_EC_BUILD_HIGH422        (1u << 2)
#define AKB_EC_BUILD_MAX_WIDTH_MBS_SHIFT  16
#define AKB_EC_BUILD_MAX_WIDTH_MBS_MASK   (0xFFFFu << AKB_EC_BUILD_MAX_WIDTH_MBS_SHIFT)

/* CTRL */
#define AKB_EC_CTRL_ENABLE    (1u << 0)
#define AKB_EC_CTRL_STAT_EN   (1u << 1)

/* STATUS */
#define AKB_EC_STATUS_IDLE       (1u << 0)
#define AKB_EC_STATUS_IN_RECORD  (1u << 1)

/* Error codes; ERR_STICKY and IRQ_EN use bit n for code n */
#define AKB_EC_ERR_KIND          1u
#define AKB_EC_ERR_FRAMING       2u
#define AKB_EC_ERR_UNSUPPORTED   3u
#define AKB_EC_ERR_DESC_FIELD    4u
#define AKB_EC_ERR_ENTRY         5u
#define AKB_EC_ERR_MB_ADDR       6u
#define AKB_EC_ERR_MB_TYPE       7u
#define AKB_EC_ERR_MB_FIELD      8u
#define AKB_EC_ERR_LEVEL         9u
#define AKB_EC_ERR_PCM_SAMPLE    10u
#define AKB_EC_ERR_EMPTY_8X8     11u
#define AKB_EC_ERR_LEVEL_PREFIX  12u
#define AKB_EC_ERR_PS_HEADER     13u

#define AKB_EC_ERR_BIT(code)     (1u << (code))
#define AKB_EC_ERR_STICKY_MASK   0x00003FFEu

/* ERR_FIRST */
#define AKB_EC_ERR_FIRST_CODE_MASK   0x0000000Fu
#define AKB_EC_ERR_FIRST_TAG_SHIFT   8
#define AKB_EC_ERR_FIRST_TAG_MASK    (0xFFu << AKB_EC_ERR_FIRST_TAG_SHIFT)
#define AKB_EC_ERR_FIRST_VALID       (1u << 31)

/* ERR_FIRST_MB */
#define AKB_EC_ERR_FIRST_MB_MASK     0x0003FFFFu

#endif /* AKB_EC_REGS_H */
