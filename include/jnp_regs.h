#ifndef JNP_REGS_H
#define JNP_REGS_H

/* REGISTER OFFSETS */
#define JNP_REG_ID                  0x000u
#define JNP_REG_STATUS              0x004u
#define JNP_REG_ABORT               0x008u
#define JNP_REG_RING_BASE_LO        0x010u
#define JNP_REG_RING_BASE_HI        0x014u
#define JNP_REG_RING_SIZE           0x018u
#define JNP_REG_RING_HEAD           0x01Cu
#define JNP_REG_RING_TAIL           0x020u
#define JNP_REG_ERR_CODE            0x030u
#define JNP_REG_ERR_ADDR_LO         0x034u
#define JNP_REG_ERR_ADDR_HI         0x038u
#define JNP_REG_FAULT_STATUS        0x040u
#define JNP_REG_IRQ_STATUS          0x044u
#define JNP_REG_IRQ_ENABLE          0x048u
#define JNP_REG_SPAD_CE_COUNT       0x050u
#define JNP_REG_ACC_CE_COUNT        0x054u
#define JNP_REG_JOB_CYCLES_LO       0x060u
#define JNP_REG_JOB_CYCLES_HI       0x064u
#define JNP_REG_SKIP_ACT_LO         0x068u
#define JNP_REG_SKIP_ACT_HI         0x06Cu
#define JNP_REG_SKIP_WGT_LO         0x070u
#define JNP_REG_SKIP_WGT_HI         0x074u
#define JNP_REG_TILES_MODE_A        0x078u
#define JNP_REG_TILES_MODE_W        0x07Cu
#define JNP_REG_TILES_MERGED        0x080u
#define JNP_REG_TILES_HIGH_FIRST    0x084u
#define JNP_REG_GROUPS_DROPPED      0x088u
#define JNP_REG_WATCHDOG            0x0A0u
#define JNP_REG_SCRUB_CONTROL       0x0A4u
#define JNP_REG_SCRUB_INTERVAL      0x0A8u
#define JNP_REG_MONITOR_MARGIN      0x0B0u
#define JNP_REG_MONITOR_THRESHOLD   0x0B4u
#define JNP_REG_MONITOR_ZEROS_ACT   0x0C0u
#define JNP_REG_MONITOR_ZEROS_WGT   0x0C4u
#define JNP_REG_MONITOR_ESTIMATE_A  0x0C8u
#define JNP_REG_MONITOR_ESTIMATE_W  0x0CCu
#define JNP_REG_MONITOR_SUPER_TILE  0x0D0u

/* REGISTER FIELDS */
#define JNP_ID_INSTANCE_SHIFT       0u
#define JNP_ID_INSTANCE_MASK        0x000000FFu
#define JNP_ID_VERSION_SHIFT        16u
#define JNP_ID_VERSION_MASK         0xFFFF0000u
#define JNP_VERSION                 0x0100u

#define JNP_STATUS_STATE_SHIFT      0u
#define JNP_STATUS_STATE_MASK       0x00000003u
#define JNP_STATUS_INIT_DONE_SHIFT  2u
#define JNP_STATUS_INIT_DONE_MASK   0x00000004u
#define JNP_STATUS_ABORTING_SHIFT   3u
#define JNP_STATUS_ABORTING_MASK    0x00000008u

#define JNP_STATE_IDLE              0u
#define JNP_STATE_BUSY              1u
#define JNP_STATE_DONE              2u
#define JNP_STATE_FAILED            3u

#define JNP_ABORT_SHIFT             0u
#define JNP_ABORT_MASK              0x00000001u

#define JNP_RING_BASE_LO_SHIFT      8u
#define JNP_RING_BASE_LO_MASK       0xFFFFFF00u
#define JNP_RING_BASE_HI_SHIFT      0u
#define JNP_RING_BASE_HI_MASK       0x000000FFu
#define JNP_RING_INDEX_SHIFT        0u
#define JNP_RING_INDEX_MASK         0x0000FFFFu

#define JNP_ERR_CODE_CODE_SHIFT     0u
#define JNP_ERR_CODE_CODE_MASK      0x0000000Fu
#define JNP_ERR_CODE_SUB_SHIFT      8u
#define JNP_ERR_CODE_SUB_MASK       0x0000FF00u
#define JNP_ERR_CODE_LATER_SHIFT    16u
#define JNP_ERR_CODE_LATER_MASK     0xFFFF0000u
#define JNP_ERR_ADDR_HI_SHIFT       0u
#define JNP_ERR_ADDR_HI_MASK        0x000000FFu

#define JNP_FAULT_SPAD_DED          0x00000001u
#define JNP_FAULT_ACC_DED           0x00000002u
#define JNP_FAULT_RESIDUE           0x00000004u

/* IRQ_STATUS and IRQ_ENABLE */
#define JNP_IRQ_DONE                0x00000001u
#define JNP_IRQ_FAILED              0x00000002u
#define JNP_IRQ_FAULT               0x00000004u
#define JNP_IRQ_DOORBELL_IGNORED    0x00000008u

#define JNP_SCRUB_ENABLE            0x00000001u
#define JNP_SCRUB_INTERVAL_SHIFT    0u
#define JNP_SCRUB_INTERVAL_MASK     0x0000FFFFu
#define JNP_MONITOR_MARGIN_SHIFT    0u
#define JNP_MONITOR_MARGIN_MASK     0x000000FFu
#define JNP_MONITOR_THRESHOLD_SHIFT 0u
#define JNP_MONITOR_THRESHOLD_MASK  0x0000FFFFu
#define JNP_MONITOR_INDEX_SHIFT     0u
#define JNP_MONITOR_INDEX_MASK      0x0000FFFFu
#define JNP_MONITOR_VALID           0x00010000u

/* RESET VALUES */
#define JNP_SCRUB_CONTROL_RESET     0x00000001u
#define JNP_SCRUB_INTERVAL_RESET    256u
#define JNP_MONITOR_MARGIN_RESET    8u
#define JNP_MONITOR_THRESHOLD_RESET 64u

/* ERROR CODES */
#define JNP_ERR_NONE                0u
#define JNP_ERR_DESC_INVALID        1u
#define JNP_ERR_AXI_READ            2u
#define JNP_ERR_AXI_WRITE           3u
#define JNP_ERR_SPAD_DED            4u
#define JNP_ERR_ACC_DED             5u
#define JNP_ERR_RESIDUE             6u
#define JNP_ERR_WATCHDOG            7u
#define JNP_ERR_ABORTED             8u

/* sub-codes of JNP_ERR_DESC_INVALID, in the order the rules are checked */
#define JNP_SUB_RESERVED            1u
#define JNP_SUB_LAYER_TYPE          2u
#define JNP_SUB_PRECISION           3u
#define JNP_SUB_SHAPE               4u
#define JNP_SUB_KERNEL              5u
#define JNP_SUB_OUT_SHAPE           6u
#define JNP_SUB_TYPE_RULE           7u
#define JNP_SUB_POOL                8u
#define JNP_SUB_OPTION              9u
#define JNP_SUB_ALIGN               10u
#define JNP_SUB_SPAD_BOUNDS         11u
#define JNP_SUB_XFER                12u
#define JNP_SUB_XFER_BOUNDS         13u
#define JNP_SUB_PAST_TAIL           14u

/* DESCRIPTOR LAYOUT */
#define JNP_DESC_BYTES              256u
#define JNP_DESC_WORDS              64u
#define JNP_SPAD_BYTES              524288u

/* word 0 */
#define JNP_DESC_TYPE_SHIFT         0u
#define JNP_DESC_TYPE_MASK          0x0000000Fu
#define JNP_DESC_LAST               0x00000010u
#define JNP_DESC_ACT_PREC_SHIFT     8u
#define JNP_DESC_ACT_PREC_MASK      0x00000300u
#define JNP_DESC_WGT_PREC_SHIFT     10u
#define JNP_DESC_WGT_PREC_MASK      0x00000C00u
#define JNP_DESC_OUT_PREC_SHIFT     12u
#define JNP_DESC_OUT_PREC_MASK      0x00003000u
#define JNP_DESC_FENCE_LOAD_AFTER_COMPUTE 0x00010000u
#define JNP_DESC_FENCE_LOAD_AFTER_STORE   0x00020000u
#define JNP_DESC_FENCE_COMPUTE_AFTER_STORE 0x00040000u

/* word 1 */
#define JNP_DESC_SKIP_MODE_SHIFT    0u
#define JNP_DESC_SKIP_MODE_MASK     0x00000003u
#define JNP_DESC_SLICE_ORDER_SHIFT  2u
#define JNP_DESC_SLICE_ORDER_MASK   0x0000000Cu
#define JNP_DESC_SPEC_EN            0x00000010u
#define JNP_DESC_RELU_EN            0x00000020u
#define JNP_DESC_TABLE_EN           0x00000040u
#define JNP_DESC_BIAS_EN            0x00000080u
#define JNP_DESC_POOL_MODE_SHIFT    8u
#define JNP_DESC_POOL_MODE_MASK     0x00000300u
#define JNP_DESC_POOL_SIZE_SHIFT    10u
#define JNP_DESC_POOL_SIZE_MASK     0x00000C00u
#define JNP_DESC_POOL_STRIDE_SHIFT  12u
#define JNP_DESC_POOL_STRIDE_MASK   0x00003000u

/* words 2, 3 and 5 hold two 16-bit fields each */
#define JNP_DESC_LOW_SHIFT          0u
#define JNP_DESC_LOW_MASK           0x0000FFFFu
#define JNP_DESC_HIGH_SHIFT         16u
#define JNP_DESC_HIGH_MASK          0xFFFF0000u

/* word 4 */
#define JNP_DESC_KERNEL_H_SHIFT     0u
#define JNP_DESC_KERNEL_H_MASK      0x0000000Fu
#define JNP_DESC_KERNEL_W_SHIFT     4u
#define JNP_DESC_KERNEL_W_MASK      0x000000F0u
#define JNP_DESC_STRIDE_SHIFT       8u
#define JNP_DESC_STRIDE_MASK        0x00000300u
#define JNP_DESC_PAD_TOP_SHIFT      12u
#define JNP_DESC_PAD_TOP_MASK       0x0000F000u
#define JNP_DESC_PAD_BOTTOM_SHIFT   16u
#define JNP_DESC_PAD_BOTTOM_MASK    0x000F0000u
#define JNP_DESC_PAD_LEFT_SHIFT     20u
#define JNP_DESC_PAD_LEFT_MASK      0x00F00000u
#define JNP_DESC_PAD_RIGHT_SHIFT    24u
#define JNP_DESC_PAD_RIGHT_MASK     0x0F000000u

/* word indices of the layer */
#define JNP_DESC_WORD_CONTROL       0u
#define JNP_DESC_WORD_OPTIONS       1u
#define JNP_DESC_WORD_IN_HW         2u   /* IN_H low, IN_W high */
#define JNP_DESC_WORD_CHANNELS      3u   /* IN_C low, OUT_C high */
#define JNP_DESC_WORD_KERNEL        4u
#define JNP_DESC_WORD_OUT_HW        5u   /* OUT_H low, OUT_W high */
#define JNP_DESC_WORD_ACT_BASE      6u
#define JNP_DESC_WORD_WGT_BASE      7u
#define JNP_DESC_WORD_OUT_BASE      8u
#define JNP_DESC_WORD_QUANT_BASE    9u
#define JNP_DESC_WORD_TABLE_BASE    10u
#define JNP_DESC_SPAD_ADDR_MASK     0x0007FFFFu

/* transfer slot t (0 to 3), word k (0 to 11) */
#define JNP_DESC_XFER_SLOTS         4u
#define JNP_DESC_XFER_WORD(t, k)    (16u + 12u * (t) + (k))
#define JNP_XFER_CONTROL            0u   /* XFER_EN, XFER_STORE */
#define JNP_XFER_EXT_ADDR_LO        1u
#define JNP_XFER_EXT_ADDR_HI        2u   /* address bits 39 to 32 in [7:0] */
#define JNP_XFER_SPAD_ADDR          3u
#define JNP_XFER_SIZE0_COUNT1       4u   /* SIZE0 low, COUNT1 high */
#define JNP_XFER_COUNT2_COUNT3      5u   /* COUNT2 low, COUNT3 high */
#define JNP_XFER_EXT_STRIDE1        6u
#define JNP_XFER_EXT_STRIDE2        7u
#define JNP_XFER_EXT_STRIDE3        8u
#define JNP_XFER_SPAD_STRIDE1       9u
#define JNP_XFER_SPAD_STRIDE2       10u
#define JNP_XFER_SPAD_STRIDE3       11u
#define JNP_XFER_EN                 0x00000001u
#define JNP_XFER_STORE              0x00000002u
#define JNP_XFER_EXT_ADDR_HI_MASK   0x000000FFu

/* FIELD VALUES */
#define JNP_TYPE_CONV2D             0u
#define JNP_TYPE_DEPTHWISE          1u
#define JNP_TYPE_MATMUL             2u
#define JNP_TYPE_ELTWISE_ADD        3u

#define JNP_PREC_INT4               0u
#define JNP_PREC_INT8               1u
#define JNP_PREC_INT16              2u

#define JNP_SKIP_AUTO               0u
#define JNP_SKIP_ACT                1u
#define JNP_SKIP_WGT                2u

#define JNP_ORDER_AUTO              0u
#define JNP_ORDER_MERGED            1u
#define JNP_ORDER_HIGH_FIRST        2u

#define JNP_POOL_NONE               0u
#define JNP_POOL_MAX                1u
#define JNP_POOL_AVG                2u

#endif
