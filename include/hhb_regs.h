#ifndef HHB_REGS_H
#define HHB_REGS_H

/* register offsets in bytes */
#define HHB_ID           0x000u
#define HHB_CTRL         0x004u
#define HHB_STATUS       0x008u
#define HHB_EVENTS       0x00Cu
#define HHB_IRQ_ENABLE   0x010u
#define HHB_COUNT_LO     0x014u
#define HHB_COUNT_HI     0x018u
#define HHB_SYNC_LO      0x01Cu
#define HHB_SYNC_HI      0x020u
#define HHB_DESC(n)      (0x040u + 4u * (n))
#define HHB_DESC_WORDS   10u
#define HHB_PUSH         0x07Cu
#define HHB_TIM_LOOP     0x080u
#define HHB_PLL_LOOP     0x084u
#define HHB_AGC_LOOP     0x088u
#define HHB_AGC_LEVEL    0x08Cu
#define HHB_UW_THRESHOLD 0x090u
#define HHB_APSK_RING    0x094u
#define HHB_DECODER      0x098u
#define HHB_TIM_K1       0x0A0u
#define HHB_TIM_K2       0x0A4u
#define HHB_AGC_K        0x0A8u
#define HHB_PLL_K1       0x0ACu
#define HHB_PLL_K2       0x0B0u
#define HHB_CNT_BURSTS   0x0C0u
#define HHB_CNT_LATE     0x0C4u
#define HHB_CNT_NO_UW    0x0C8u
#define HHB_CNT_CW_FAIL  0x0CCu
#define HHB_CNT_OVF      0x0D0u

/* field helpers */
#define HHB_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define HHB_FIELD_SET(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* ID */
#define HHB_ID_MAGIC_SHIFT    16u
#define HHB_ID_MAGIC_MASK     0xFFFF0000u
#define HHB_ID_MAGIC          0x4842u
#define HHB_ID_VERSION_SHIFT  8u
#define HHB_ID_VERSION_MASK   0x0000FF00u
#define HHB_ID_HUB_SHIFT      0u
#define HHB_ID_HUB_MASK       0x00000001u

/* CTRL */
#define HHB_CTRL_SOFT_RESET_SHIFT 0u
#define HHB_CTRL_SOFT_RESET_MASK  0x00000001u

/* STATUS */
#define HHB_STATUS_IDLE_SHIFT         0u
#define HHB_STATUS_IDLE_MASK          0x00000001u
#define HHB_STATUS_QUEUE_EMPTY_SHIFT  1u
#define HHB_STATUS_QUEUE_EMPTY_MASK   0x00000002u
#define HHB_STATUS_QUEUE_FULL_SHIFT   2u
#define HHB_STATUS_QUEUE_FULL_MASK    0x00000004u
#define HHB_STATUS_QUEUE_LEVEL_SHIFT  8u
#define HHB_STATUS_QUEUE_LEVEL_MASK   0x00001F00u
#define HHB_STATUS_BURST_ACTIVE_SHIFT 16u
#define HHB_STATUS_BURST_ACTIVE_MASK  0x00010000u
#define HHB_STATUS_GAIN_BUSY_SHIFT    17u
#define HHB_STATUS_GAIN_BUSY_MASK     0x00020000u

/* EVENTS and IRQ_ENABLE */
#define HHB_EVENT_PUSH_FULL    0x001u
#define HHB_EVENT_DESC_ILLEGAL 0x002u
#define HHB_EVENT_OVF          0x004u
#define HHB_EVENT_LATE         0x008u
#define HHB_EVENT_NO_UW        0x010u
#define HHB_EVENT_TRUNC        0x020u
#define HHB_EVENT_CW_FAIL      0x040u
#define HHB_EVENT_STATUS_SENT  0x080u
#define HHB_EVENT_APB_ERR      0x100u
#define HHB_EVENT_ALL          0x1FFu

/* COUNT_HI and SYNC_HI */
#define HHB_COUNT_HI_SHIFT 0u
#define HHB_COUNT_HI_MASK  0x0000FFFFu
#define HHB_SYNC_HI_SHIFT  0u
#define HHB_SYNC_HI_MASK   0x0000FFFFu

/* DESC1 */
#define HHB_DESC1_START_HI_SHIFT 0u
#define HHB_DESC1_START_HI_MASK  0x0000FFFFu
#define HHB_DESC1_TAG_SHIFT      16u
#define HHB_DESC1_TAG_MASK       0xFFFF0000u

/* DESC2 */
#define HHB_DESC2_CIC_R_SHIFT  0u
#define HHB_DESC2_CIC_R_MASK   0x0000001Fu
#define HHB_DESC2_HB_SHIFT     5u
#define HHB_DESC2_HB_MASK      0x00000060u
#define HHB_DESC2_MOD_SHIFT    8u
#define HHB_DESC2_MOD_MASK     0x00000300u
#define HHB_DESC2_RATE_SHIFT   10u
#define HHB_DESC2_RATE_MASK    0x00000C00u
#define HHB_DESC2_ZSEL_SHIFT   12u
#define HHB_DESC2_ZSEL_MASK    0x00003000u
#define HHB_DESC2_DEPTH_SHIFT  14u
#define HHB_DESC2_DEPTH_MASK   0x0001C000u
#define HHB_DESC2_UW_LEN_SHIFT 17u
#define HHB_DESC2_UW_LEN_MASK  0x00FE0000u
#define HHB_DESC2_SEARCH_SHIFT 24u
#define HHB_DESC2_SEARCH_MASK  0x3F000000u

/* DESC3 */
#define HHB_DESC3_STEP_SHIFT 0u
#define HHB_DESC3_STEP_MASK  0x00FFFFFFu
#define HHB_DESC3_NCW_SHIFT  24u
#define HHB_DESC3_NCW_MASK   0xFF000000u

/* DESC4 */
#define HHB_DESC4_PILOT_NP_SHIFT 0u
#define HHB_DESC4_PILOT_NP_MASK  0x00000FFFu
#define HHB_DESC4_PILOT_LP_SHIFT 12u
#define HHB_DESC4_PILOT_LP_MASK  0x0000F000u
#define HHB_DESC4_UW_THR_SHIFT   16u
#define HHB_DESC4_UW_THR_MASK    0xFFFF0000u

/* UW_THR of zero takes UW_THRESHOLD */
#define HHB_UW_THR_FROM_REGISTER 0u

/* field codes */
#define HHB_MOD_QPSK   0u
#define HHB_MOD_8PSK   1u
#define HHB_MOD_16APSK 2u
#define HHB_RATE_1_2   0u
#define HHB_RATE_2_3   1u
#define HHB_RATE_3_4   2u
#define HHB_RATE_5_6   3u
#define HHB_Z_32       0u
#define HHB_Z_64       1u
#define HHB_Z_128      2u

/* TIM_LOOP and PLL_LOOP: BnTs LSB 2^-16, damping LSB 2^-14 */
#define HHB_TIM_LOOP_RESET     0x2D3F028Fu
#define HHB_PLL_LOOP_RESET     0x2D3F028Fu
#define HHB_AGC_LOOP_RESET     0x00000148u
#define HHB_LOOP_BNTS_SHIFT    0u
#define HHB_LOOP_BNTS_MASK     0x0000FFFFu
#define HHB_LOOP_DAMPING_SHIFT 16u
#define HHB_LOOP_DAMPING_MASK  0xFFFF0000u

/* AGC_LEVEL */
#define HHB_AGC_LEVEL_TARGET_SHIFT 0u
#define HHB_AGC_LEVEL_TARGET_MASK  0x0000FFFFu
#define HHB_AGC_LEVEL_FLOOR_SHIFT  16u
#define HHB_AGC_LEVEL_FLOOR_MASK   0xFFFF0000u

/* UW_THRESHOLD, LSB 2^-16 */
#define HHB_UW_THRESHOLD_RESET 0x00008000u
#define HHB_UW_THRESHOLD_SHIFT 0u
#define HHB_UW_THRESHOLD_MASK  0x0000FFFFu

/* DECODER */
#define HHB_DECODER_MAX_ITER_SHIFT 0u
#define HHB_DECODER_MAX_ITER_MASK  0x0000003Fu
#define HHB_DECODER_OFFSET_SHIFT   8u
#define HHB_DECODER_OFFSET_MASK    0x00000F00u

/* computed gains */
#define HHB_GAIN_SHIFT 0u
#define HHB_GAIN_MASK  0x0000FFFFu

/* status record on m_axis, word 0 */
#define HHB_ST0_TAG_SHIFT   0u
#define HHB_ST0_TAG_MASK    0x0000FFFFu
#define HHB_ST0_LATE_MASK   0x00010000u
#define HHB_ST0_NO_UW_MASK  0x00020000u
#define HHB_ST0_TRUNC_MASK  0x00040000u
#define HHB_ST0_OVF_MASK    0x00080000u
#define HHB_ST0_ABORT_MASK  0x00100000u
#define HHB_ST0_NCW_SHIFT   24u
#define HHB_ST0_NCW_MASK    0xFF000000u
#define HHB_STATUS_WORDS    6u

#endif
