/* Korat-TIC register map as software sees it on the APB4 port */
#ifndef KT_REGS_H
#define KT_REGS_H

/* Sizes */
#define KT_NUM_CH                   4u
#define KT_RESULT_WORDS             16u

/* Identification */
#define KT_ID_VALUE                 0x4B544943u
#define KT_VERSION_VALUE            0x00010000u

/* Global registers, byte offsets */
#define KT_REG_ID                   0x000u
#define KT_REG_VERSION              0x004u
#define KT_REG_TIME_LO              0x008u
#define KT_REG_TIME_HI              0x00Cu
#define KT_REG_COMMIT               0x010u
#define KT_REG_PENDING              0x014u
#define KT_REG_EPOCH                0x018u
#define KT_REG_COMMIT_ERR           0x01Cu
#define KT_REG_STATUS               0x020u
#define KT_REG_IRQ_EN               0x024u
#define KT_REG_FIN_ROOM             0x028u

/* Global settings, shadow copies; the active copy is KT_GLOBAL_ACTIVE(reg) */
#define KT_REG_FTB                  0x040u
#define KT_REG_CAL_CTRL             0x044u
#define KT_REG_CAL_INTERVAL         0x048u
#define KT_REG_CAL_TIMEOUT          0x04Cu
#define KT_REG_CAL_MAXBIN           0x050u
#define KT_REG_STREAM_BASE          0x054u
#define KT_REG_STREAM_SIZE          0x058u
#define KT_REG_STREAM_WM            0x05Cu
#define KT_REG_RESULT_BASE          0x060u
#define KT_REG_RESULT_SIZE          0x064u
#define KT_REG_RESULT_WM            0x068u
#define KT_REG_DMA_CTRL             0x06Cu
#define KT_GLOBAL_ACTIVE_OFFSET     0x040u
#define KT_GLOBAL_ACTIVE(reg)       ((reg) + KT_GLOBAL_ACTIVE_OFFSET)

/* Live ring and calibration registers */
#define KT_REG_STREAM_HEAD          0x0C0u
#define KT_REG_STREAM_TAIL          0x0C4u
#define KT_REG_STREAM_LOST          0x0C8u
#define KT_REG_STREAM_OLD_HEAD      0x0CCu
#define KT_REG_RESULT_HEAD          0x0D0u
#define KT_REG_RESULT_TAIL          0x0D4u
#define KT_REG_RESULT_LOST          0x0D8u
#define KT_REG_RESULT_OLD_HEAD      0x0DCu
#define KT_REG_CAL_STATUS           0x0E0u

/* Channel registers, offsets inside a channel's block */
#define KT_CH_BASE                  0x100u
#define KT_CH_STRIDE                0x100u
#define KT_CH_CFG                   0x000u
#define KT_CH_SAMPLE                0x004u
#define KT_CH_GATE                  0x008u
#define KT_CH_HOLDOFF               0x00Cu
#define KT_CH_TIMEOUT               0x010u
#define KT_CH_NOMINAL_LO            0x014u
#define KT_CH_NOMINAL_HI            0x018u
#define KT_CH_BLOCK                 0x01Cu
#define KT_CH_ACTIVE_OFFSET         0x040u
#define KT_CH_FTB_ACTIVE            0x060u
#define KT_CH_STATE                 0x064u
#define KT_CH_RESULT                0x080u
#define KT_CH_STATS                 0x0C0u

/* Byte offset of register off of channel ch, its active copy, and window word i */
#define KT_CH_REG(ch, off)          (KT_CH_BASE + (ch) * KT_CH_STRIDE + (off))
#define KT_CH_ACTIVE(ch, off)       (KT_CH_REG((ch), (off)) + KT_CH_ACTIVE_OFFSET)
#define KT_CH_RESULT_WORD(ch, i)    (KT_CH_REG((ch), KT_CH_RESULT) + 4u * (i))
#define KT_CH_STATS_WORD(ch, i)     (KT_CH_REG((ch), KT_CH_STATS) + 4u * (i))

/* COMMIT */
#define KT_COMMIT_MASK_SHIFT        0u
#define KT_COMMIT_MASK_MASK         0x0000000Fu
#define KT_COMMIT_GLOBALS_SHIFT     4u
#define KT_COMMIT_GLOBALS           0x00000010u

/* COMMIT_ERR codes */
#define KT_COMMIT_OK                0u
#define KT_COMMIT_ERR_EMPTY         1u
#define KT_COMMIT_ERR_OVERLAP       2u
#define KT_COMMIT_ERR_MODE          3u
#define KT_COMMIT_ERR_RANGE         4u
#define KT_COMMIT_ERR_SPAN          5u
#define KT_COMMIT_ERR_STREAM        6u
#define KT_COMMIT_ERR_PAIRING       7u
#define KT_COMMIT_ERR_FTB           8u
#define KT_COMMIT_ERR_ROOM          9u

/* STATUS and IRQ_EN */
#define KT_ST_COMMIT_DONE_SHIFT     0u
#define KT_ST_RESULT_SHIFT          4u
#define KT_ST_NO_SIGNAL_SHIFT       8u
#define KT_ST_CAL_DONE_SHIFT        12u
#define KT_ST_CAL_FAIL_SHIFT        13u
#define KT_ST_STREAM_WM_SHIFT       16u
#define KT_ST_RESULT_WM_SHIFT       17u
#define KT_ST_STREAM_OVF_SHIFT      18u
#define KT_ST_RESULT_OVF_SHIFT      19u
#define KT_ST_DMA_ERR_SHIFT         20u
#define KT_ST_STATS_SHIFT           24u
#define KT_ST_COMMIT_DONE           (1u << KT_ST_COMMIT_DONE_SHIFT)
#define KT_ST_RESULT(ch)            (1u << (KT_ST_RESULT_SHIFT + (ch)))
#define KT_ST_NO_SIGNAL(ch)         (1u << (KT_ST_NO_SIGNAL_SHIFT + (ch)))
#define KT_ST_CAL_DONE              (1u << KT_ST_CAL_DONE_SHIFT)
#define KT_ST_CAL_FAIL              (1u << KT_ST_CAL_FAIL_SHIFT)
#define KT_ST_STREAM_WM             (1u << KT_ST_STREAM_WM_SHIFT)
#define KT_ST_RESULT_WM             (1u << KT_ST_RESULT_WM_SHIFT)
#define KT_ST_STREAM_OVF            (1u << KT_ST_STREAM_OVF_SHIFT)
#define KT_ST_RESULT_OVF            (1u << KT_ST_RESULT_OVF_SHIFT)
#define KT_ST_DMA_ERR               (1u << KT_ST_DMA_ERR_SHIFT)
#define KT_ST_STATS(ch)             (1u << (KT_ST_STATS_SHIFT + (ch)))

/* FIN_ROOM */
#define KT_FIN_ROOM_FREE_SHIFT      0u
#define KT_FIN_ROOM_FREE_MASK       0x0000003Fu
#define KT_FIN_ROOM_RESERVED_SHIFT  8u
#define KT_FIN_ROOM_RESERVED_MASK   0x00001F00u

/* CAL_STATUS */
#define KT_CAL_ST_CALIBRATED_SHIFT  0u
#define KT_CAL_ST_CALIBRATED_MASK   0x0000000Fu
#define KT_CAL_ST_BANK_SHIFT        4u
#define KT_CAL_ST_BANK_MASK         0x000000F0u
#define KT_CAL_ST_FAILED_SHIFT      8u
#define KT_CAL_ST_FAILED_MASK       0x00000F00u
#define KT_CAL_ST_OUTCOME_SHIFT     12u
#define KT_CAL_ST_OUTCOME_MASK      0x00007000u
#define KT_CAL_ST_CHANNEL_SHIFT     16u
#define KT_CAL_ST_CHANNEL_MASK      0x00030000u
#define KT_CAL_ST_BUSY              0x00100000u

/* How the last calibration run ended, CAL_STATUS bits 14:12 */
#define KT_CAL_OUTCOME_NONE         0u
#define KT_CAL_OUTCOME_SWAPPED      1u
#define KT_CAL_OUTCOME_TIMEOUT      2u
#define KT_CAL_OUTCOME_ABANDONED    3u
#define KT_CAL_OUTCOME_RANGE        4u
#define KT_CAL_OUTCOME_TOTAL        5u
#define KT_CAL_OUTCOME_GAP          6u
#define KT_CAL_OUTCOME_WIDE         7u

/* CAL_CTRL and DMA_CTRL */
#define KT_CAL_CTRL_RECAL_EN        0x00000001u
#define KT_CAL_CTRL_HITS_LOG2_SHIFT 8u
#define KT_CAL_CTRL_HITS_LOG2_MASK  0x00001F00u
#define KT_DMA_CTRL_STREAM_EN       0x00000001u
#define KT_DMA_CTRL_RESULT_EN       0x00000002u

/* Channel CFG */
#define KT_CFG_ENABLE_SHIFT         0u
#define KT_CFG_ENABLE               0x00000001u
#define KT_CFG_MODE_SHIFT           1u
#define KT_CFG_MODE_MASK            0x0000000Eu
#define KT_CFG_FALL_SHIFT           4u
#define KT_CFG_FALL                 0x00000010u
#define KT_CFG_STREAM_SHIFT         5u
#define KT_CFG_STREAM               0x00000020u
#define KT_CFG_ARM_SOURCE_SHIFT     6u
#define KT_CFG_ARM_PARTNER          0x00000040u
#define KT_CFG_PARTNER_SHIFT        8u
#define KT_CFG_PARTNER_MASK         0x00000300u

/* Modes, CFG bits 3:1 */
#define KT_MODE_RECIP               0u
#define KT_MODE_LSQ                 1u
#define KT_MODE_RATIO               2u
#define KT_MODE_TI                  3u
#define KT_MODE_PULSE               4u
#define KT_MODE_TOTAL               5u
#define KT_MODE_RAW                 6u

/* Implemented bits of the channel settings */
#define KT_SAMPLE_MASK              0x07FFFFFFu
#define KT_GATE_MASK                0x7FFFFFFFu
#define KT_BLOCK_MASK               0x0001FFFFu

/* CH_STATE */
#define KT_STATE_RUNNING            0x00000001u
#define KT_STATE_PENDING            0x00000002u

/* Limits checked by a commit */
#define KT_SAMPLE_MIN               96u
#define KT_SAMPLE_MAX               96000000u
#define KT_GATE_MAX                 0x40000000u
#define KT_GATE_SPAN_MIN            960ull
#define KT_GATE_SPAN_MAX            96000000000ull
#define KT_ARM_SPAN_MAX             960000000u
#define KT_TIMEOUT_MIN              16u
#define KT_BLOCK_MIN                4u
#define KT_BLOCK_MAX                65536u
#define KT_STREAM_SLOT              96u
#define KT_RING_SIZE_MIN            12u
#define KT_RING_SIZE_MAX            24u
#define KT_FIN_QUEUE_DEPTH          32u
#define KT_FIN_RESERVE_PER_CH       2u

/* Reset values */
#define KT_FTB_RESET                96000000u
#define KT_SAMPLE_RESET             96000u
#define KT_GATE_RESET               1000u
#define KT_TIMEOUT_RESET            96000000u
#define KT_NOMINAL_RESET            655360000000ull
#define KT_BLOCK_RESET              100u

/* Result record, word indices */
#define KT_RESULT_HEADER            0u
#define KT_RESULT_EPOCH             1u
#define KT_RESULT_GATE              2u
#define KT_RESULT_SAMPLES           3u
#define KT_RESULT_VALUE0_LO         4u
#define KT_RESULT_VALUE0_HI         5u
#define KT_RESULT_VALUE1_LO         6u
#define KT_RESULT_VALUE1_HI         7u
#define KT_RESULT_DEVIATION_LO      8u
#define KT_RESULT_DEVIATION_HI      9u
#define KT_RESULT_DELTA_COUNT_LO    10u
#define KT_RESULT_DELTA_COUNT_HI    11u
#define KT_RESULT_DELTA_TIME_LO     12u
#define KT_RESULT_DELTA_TIME_HI     13u
#define KT_RESULT_OPEN_TS_LO        14u
#define KT_RESULT_OPEN_TS_HI        15u

/* Result header, word 0 */
#define KT_HEADER_TYPE_SHIFT        0u
#define KT_HEADER_TYPE_MASK         0x0000000Fu
#define KT_HEADER_CHANNEL_SHIFT     4u
#define KT_HEADER_CHANNEL_MASK      0x00000030u
#define KT_HEADER_MODE_SHIFT        8u
#define KT_HEADER_MODE_MASK         0x00000700u
#define KT_HEADER_FLAGS_SHIFT       16u
#define KT_HEADER_FLAGS_MASK        0xFFFF0000u
#define KT_TYPE_GATE                1u
#define KT_TYPE_STATS               2u

/* Result flags, bits of the header's flag field */
#define KT_FLAG_PARTIAL             0x0001u
#define KT_FLAG_NO_SIGNAL           0x0002u
#define KT_FLAG_NO_DATA             0x0004u
#define KT_FLAG_SHORT               0x0008u
#define KT_FLAG_GAP                 0x0010u
#define KT_FLAG_UNCAL               0x0020u
#define KT_FLAG_CLAMP               0x0040u
#define KT_FLAG_SPACING             0x0080u
#define KT_FLAG_AMBIGUOUS           0x0100u
#define KT_FLAG_SATURATED           0x0200u
#define KT_FLAG_MISSED              0x0400u

#endif /* KT_REGS_H */
