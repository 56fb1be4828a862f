#ifndef GW_REGS_H
#define GW_REGS_H

/* register offsets from the block base */
#define GW_ID              0x000u
#define GW_CTRL            0x004u
#define GW_STATUS          0x008u
#define GW_IRQ_STATUS      0x00Cu
#define GW_IRQ_ENABLE      0x010u
#define GW_ERR_STATUS      0x014u
#define GW_ERR_LAYER       0x018u
#define GW_ERR_ADDR        0x01Cu
#define GW_ERR_CHECK       0x020u
#define GW_CYCLE           0x024u
#define GW_D_IN_BASE       0x040u
#define GW_D_OUT_BASE      0x044u
#define GW_D_WGT_BASE      0x048u
#define GW_D_PARAM_BASE    0x04Cu
#define GW_D_IN_ROW_PITCH  0x050u
#define GW_D_IN_CH_PITCH   0x054u
#define GW_D_OUT_ROW_PITCH 0x058u
#define GW_D_OUT_CH_PITCH  0x05Cu
#define GW_D_SHAPE         0x060u
#define GW_D_CHANNELS      0x064u
#define GW_D_MODE          0x068u
#define GW_D_TAG           0x06Cu
#define GW_PUSH            0x070u
#define GW_REC_INFO        0x080u
#define GW_REC_SATURATED   0x084u
#define GW_REC_ACTIVE      0x088u
#define GW_REC_BUSY        0x08Cu
#define GW_REC_FIRST_BEAT  0x090u
#define GW_REC_LAST_BEAT   0x094u
#define GW_REC_POP         0x098u

#define GW_ID_VALUE 0x47570100u

#define GW_QUEUE_DEPTH 8u

/* CTRL */
#define GW_CTRL_ABORT (1u << 0)

/* STATUS */
#define GW_STATUS_BUSY           (1u << 0)
#define GW_STATUS_DRAINING       (1u << 1)
#define GW_STATUS_FULL           (1u << 2)
#define GW_STATUS_PENDING_SHIFT  4
#define GW_STATUS_PENDING_MASK   (0xFu << GW_STATUS_PENDING_SHIFT)
#define GW_STATUS_RECORDS_SHIFT  8
#define GW_STATUS_RECORDS_MASK   (0xFu << GW_STATUS_RECORDS_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define GW_IRQ_DONE  (1u << 0)
#define GW_IRQ_ERROR (1u << 1)

/* ERR_STATUS, bit n is set by a record of cause n */
#define GW_ERR_MALFORMED   (1u << 0)
#define GW_ERR_WEIGHT_CODE (1u << 1)
#define GW_ERR_PARAM       (1u << 2)
#define GW_ERR_SLVERR      (1u << 3)
#define GW_ERR_DECERR      (1u << 4)
#define GW_ERR_ABORT       (1u << 5)
#define GW_ERR_ALL         0x3Fu

/* ERR_LAYER and REC_INFO */
#define GW_TAG_SHIFT      0
#define GW_TAG_MASK       (0xFFFFu << GW_TAG_SHIFT)
#define GW_CAUSE_SHIFT    16
#define GW_CAUSE_MASK     (0xFu << GW_CAUSE_SHIFT)
#define GW_REC_INFO_VALID (1u << 31)

/* D_SHAPE */
#define GW_SHAPE_WIDTH_SHIFT   0
#define GW_SHAPE_WIDTH_MASK    (0x3FFu << GW_SHAPE_WIDTH_SHIFT)
#define GW_SHAPE_HEIGHT_SHIFT  16
#define GW_SHAPE_HEIGHT_MASK   (0x3FFu << GW_SHAPE_HEIGHT_SHIFT)
#define GW_SHAPE_RESERVED      0xFC00FC00u
#define GW_MAP_MAX             512u

/* D_CHANNELS */
#define GW_CHANNELS_IN_SHIFT   0
#define GW_CHANNELS_IN_MASK    (0x7FFu << GW_CHANNELS_IN_SHIFT)
#define GW_CHANNELS_OUT_SHIFT  16
#define GW_CHANNELS_OUT_MASK   (0x7FFu << GW_CHANNELS_OUT_SHIFT)
#define GW_CHANNELS_RESERVED   0xF800F800u
#define GW_CHANNELS_MAX        1024u

/* D_MODE */
#define GW_MODE_KERNEL_SHIFT   0
#define GW_MODE_KERNEL_MASK    (0x3u << GW_MODE_KERNEL_SHIFT)
#define GW_KERNEL_3X3          0u
#define GW_KERNEL_1X1          1u
#define GW_KERNEL_DW3X3        2u
#define GW_MODE_STRIDE2        (1u << 4)
#define GW_MODE_POOL           (1u << 5)
#define GW_MODE_PAD_TOP        (1u << 8)
#define GW_MODE_PAD_BOTTOM     (1u << 9)
#define GW_MODE_PAD_LEFT       (1u << 10)
#define GW_MODE_PAD_RIGHT      (1u << 11)
#define GW_MODE_ZX_SHIFT       16
#define GW_MODE_ZX_MASK        (0xFFu << GW_MODE_ZX_SHIFT)
#define GW_MODE_RESERVED       0xFF00F0CCu

/* D_TAG */
#define GW_TAG_RESERVED 0xFFFF0000u

/* completion causes */
#define GW_CAUSE_OK          0u
#define GW_CAUSE_WEIGHT_CODE 1u
#define GW_CAUSE_PARAM       2u
#define GW_CAUSE_SLVERR      3u
#define GW_CAUSE_DECERR      4u
#define GW_CAUSE_ABORT       5u
#define GW_CAUSE_CANCELLED   6u

/* ERR_CHECK codes of a refused push */
#define GW_CHECK_NONE     0u
#define GW_CHECK_BLOCKED  1u
#define GW_CHECK_NO_SLOT  2u
#define GW_CHECK_RESERVED 3u
#define GW_CHECK_LIMIT    4u
#define GW_CHECK_CHANNELS 5u
#define GW_CHECK_PAD      6u
#define GW_CHECK_EMPTY    7u
#define GW_CHECK_WRAP     8u
#define GW_CHECK_OVERLAP  9u

/* layout of the weight blob and the parameter table */
#define GW_LANES              16u
#define GW_BLOCK_BYTES        1152u
#define GW_DW_BLOCK_BYTES     288u
#define GW_CHUNK_3X3          4u
#define GW_CHUNK_1X1          36u
#define GW_PARAM_RECORD_BYTES 16u
#define GW_PARAM_GROUP_BYTES  256u

#endif
