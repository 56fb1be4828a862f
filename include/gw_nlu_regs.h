#ifndef GW_NLU_REGS_H
#define GW_NLU_REGS_H

/* register offsets from the block base */
#define GW_NLU_ID              0x000u
#define GW_NLU_CTRL            0x004u
#define GW_NLU_STATUS          0x008u
#define GW_NLU_IRQ_STATUS      0x00Cu
#define GW_NLU_IRQ_ENABLE      0x010u
#define GW_NLU_ERR_STATUS      0x014u
#define GW_NLU_ERR_DESC        0x018u
#define GW_NLU_ERR_ADDR        0x01Cu
#define GW_NLU_ERR_CHECK       0x020u
#define GW_NLU_CYCLE           0x024u
#define GW_NLU_D_IN_BASE       0x040u
#define GW_NLU_D_OUT_BASE      0x044u
#define GW_NLU_D_IN_ROW_PITCH  0x048u
#define GW_NLU_D_IN_CH_PITCH   0x04Cu
#define GW_NLU_D_OUT_ROW_PITCH 0x050u
#define GW_NLU_D_OUT_CH_PITCH  0x054u
#define GW_NLU_D_SHAPE         0x058u
#define GW_NLU_D_CHANNELS      0x05Cu
#define GW_NLU_D_FUNC          0x060u
#define GW_NLU_D_SCALE         0x064u
#define GW_NLU_D_OUT_ZERO      0x068u
#define GW_NLU_D_TAG           0x06Cu
#define GW_NLU_PUSH            0x070u
#define GW_NLU_REC_INFO        0x080u
#define GW_NLU_REC_SATURATED   0x084u
#define GW_NLU_REC_CYCLES      0x088u
#define GW_NLU_REC_POP         0x08Cu

#define GW_NLU_ID_VALUE 0x47572100u

#define GW_NLU_QUEUE_DEPTH 8u

/* CTRL */
#define GW_NLU_CTRL_ABORT (1u << 0)

/* STATUS */
#define GW_NLU_STATUS_BUSY          (1u << 0)
#define GW_NLU_STATUS_DRAINING      (1u << 1)
#define GW_NLU_STATUS_FULL          (1u << 2)
#define GW_NLU_STATUS_PENDING_SHIFT 4
#define GW_NLU_STATUS_PENDING_MASK  (0xFu << GW_NLU_STATUS_PENDING_SHIFT)
#define GW_NLU_STATUS_RECORDS_SHIFT 8
#define GW_NLU_STATUS_RECORDS_MASK  (0xFu << GW_NLU_STATUS_RECORDS_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define GW_NLU_IRQ_DONE  (1u << 0)
#define GW_NLU_IRQ_ERROR (1u << 1)

/* ERR_STATUS, bit n is set by a record of cause n */
#define GW_NLU_ERR_MALFORMED (1u << 0)
#define GW_NLU_ERR_SLVERR    (1u << 3)
#define GW_NLU_ERR_DECERR    (1u << 4)
#define GW_NLU_ERR_ABORT     (1u << 5)
#define GW_NLU_ERR_ALL       0x39u

/* ERR_DESC and REC_INFO */
#define GW_NLU_TAG_SHIFT      0
#define GW_NLU_TAG_MASK       (0xFFFFu << GW_NLU_TAG_SHIFT)
#define GW_NLU_CAUSE_SHIFT    16
#define GW_NLU_CAUSE_MASK     (0xFu << GW_NLU_CAUSE_SHIFT)
#define GW_NLU_REC_INFO_VALID (1u << 31)

/* D_SHAPE */
#define GW_NLU_SHAPE_WIDTH_SHIFT  0
#define GW_NLU_SHAPE_WIDTH_MASK   (0x3FFu << GW_NLU_SHAPE_WIDTH_SHIFT)
#define GW_NLU_SHAPE_HEIGHT_SHIFT 16
#define GW_NLU_SHAPE_HEIGHT_MASK  (0x3FFu << GW_NLU_SHAPE_HEIGHT_SHIFT)
#define GW_NLU_SHAPE_RESERVED     0xFC00FC00u
#define GW_NLU_MAP_MAX            512u

/* D_CHANNELS */
#define GW_NLU_CHANNELS_SHIFT    0
#define GW_NLU_CHANNELS_MASK     (0x7FFu << GW_NLU_CHANNELS_SHIFT)
#define GW_NLU_CHANNELS_RESERVED 0xFFFFF800u
#define GW_NLU_CHANNELS_MAX      1024u

/* D_FUNC */
#define GW_NLU_FUNC_CODE_SHIFT 0
#define GW_NLU_FUNC_CODE_MASK  (0x7u << GW_NLU_FUNC_CODE_SHIFT)
#define GW_NLU_FUNC_SIGMOID    0u
#define GW_NLU_FUNC_TANH       1u
#define GW_NLU_FUNC_SOFTMAX_C  2u
#define GW_NLU_FUNC_SOFTMAX_S  3u
#define GW_NLU_FUNC_OUT16      (1u << 4)
#define GW_NLU_FUNC_Q_SHIFT    8
#define GW_NLU_FUNC_Q_MASK     (0x1Fu << GW_NLU_FUNC_Q_SHIFT)
#define GW_NLU_FUNC_ZX_SHIFT   16
#define GW_NLU_FUNC_ZX_MASK    (0xFFu << GW_NLU_FUNC_ZX_SHIFT)
#define GW_NLU_FUNC_RESERVED   0xFF00E0E8u
#define GW_NLU_Q_MAX           15u

/* D_SCALE, s = M * 2^-K */
#define GW_NLU_SCALE_M_SHIFT  0
#define GW_NLU_SCALE_M_MASK   (0xFFFFu << GW_NLU_SCALE_M_SHIFT)
#define GW_NLU_SCALE_K_SHIFT  16
#define GW_NLU_SCALE_K_MASK   (0x3Fu << GW_NLU_SCALE_K_SHIFT)
#define GW_NLU_SCALE_RESERVED 0xFFC00000u
#define GW_NLU_SCALE_K_MAX    31u

/* D_OUT_ZERO */
#define GW_NLU_OUT_ZERO_SHIFT    0
#define GW_NLU_OUT_ZERO_MASK     (0xFFFFu << GW_NLU_OUT_ZERO_SHIFT)
#define GW_NLU_OUT_ZERO_RESERVED 0xFFFF0000u

/* D_TAG */
#define GW_NLU_TAG_RESERVED 0xFFFF0000u

/* completion causes */
#define GW_NLU_CAUSE_OK        0u
#define GW_NLU_CAUSE_SLVERR    3u
#define GW_NLU_CAUSE_DECERR    4u
#define GW_NLU_CAUSE_ABORTED   5u
#define GW_NLU_CAUSE_CANCELLED 6u

/* ERR_CHECK codes of a refused push */
#define GW_NLU_CHECK_NONE     0u
#define GW_NLU_CHECK_BLOCKED  1u
#define GW_NLU_CHECK_NO_SLOT  2u
#define GW_NLU_CHECK_RESERVED 3u
#define GW_NLU_CHECK_FUNCTION 4u
#define GW_NLU_CHECK_SHAPE    5u
#define GW_NLU_CHECK_SCALE    6u
#define GW_NLU_CHECK_ZERO     7u
#define GW_NLU_CHECK_WRAP     8u
#define GW_NLU_CHECK_OVERLAP  9u

/* push checks that set ERR_STATUS.MALFORMED and IRQ_STATUS.ERROR */
#define GW_NLU_CHECK_MALFORMED_MIN 3u

#endif
