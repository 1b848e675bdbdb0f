/* Espanola-SNN registers, error codes and descriptor layout */

#ifndef ESN_REGS_H
#define ESN_REGS_H

/* Register offsets */
#define ESN_REG_ID             0x000u
#define ESN_REG_CTRL           0x004u
#define ESN_REG_STATUS         0x008u
#define ESN_REG_IRQ_STATUS     0x00Cu
#define ESN_REG_IRQ_ENABLE     0x010u
#define ESN_REG_CHAIN_BASE     0x014u
#define ESN_REG_ERR_CODE       0x018u
#define ESN_REG_ERR_ADDR       0x01Cu
#define ESN_REG_MALFORMED_ROWS 0x020u
#define ESN_REG_LAYERS_DONE    0x024u
#define ESN_REG_CYCLES_LO      0x030u
#define ESN_REG_CYCLES_HI      0x034u
#define ESN_REG_EVENTS_LO      0x038u
#define ESN_REG_EVENTS_HI      0x03Cu
#define ESN_REG_ADDS_LO        0x040u
#define ESN_REG_ADDS_HI        0x044u
#define ESN_REG_SPU_BUSY(n)    (0x060u + 4u * (unsigned)(n))
#define ESN_REG_BINNER_FIRST   0x100u
#define ESN_REG_BINNER_LAST    0x13Cu
#define ESN_REG_RESULT_FIRST   0x140u
#define ESN_REG_RESULT_LAST    0x17Cu
#define ESN_NUM_SPUS           8u

#define ESN_ID_VALUE   0x45534E01u
#define ESN_ID_RELEASE 0x01u /* low byte of ID */

/* Reset values */
#define ESN_REG_ID_RESET             ESN_ID_VALUE
#define ESN_REG_CTRL_RESET           0x0u
#define ESN_REG_STATUS_RESET         0x0u
#define ESN_REG_IRQ_STATUS_RESET     0x0u
#define ESN_REG_IRQ_ENABLE_RESET     0x0u
#define ESN_REG_CHAIN_BASE_RESET     0x0u
#define ESN_REG_ERR_CODE_RESET       0x0u
#define ESN_REG_ERR_ADDR_RESET       0x0u
#define ESN_REG_MALFORMED_ROWS_RESET 0x0u
#define ESN_REG_LAYERS_DONE_RESET    0x0u
#define ESN_REG_CYCLES_LO_RESET      0x0u
#define ESN_REG_CYCLES_HI_RESET      0x0u
#define ESN_REG_EVENTS_LO_RESET      0x0u
#define ESN_REG_EVENTS_HI_RESET      0x0u
#define ESN_REG_ADDS_LO_RESET        0x0u
#define ESN_REG_ADDS_HI_RESET        0x0u
#define ESN_REG_SPU_BUSY_RESET       0x0u

/* CTRL */
#define ESN_CTRL_START (1u << 0)
#define ESN_CTRL_ABORT (1u << 1)

/* STATUS */
#define ESN_STATUS_BUSY       (1u << 0)
#define ESN_STATUS_FLUSHING   (1u << 1)
#define ESN_STATUS_STREAM_ERR (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define ESN_IRQ_DONE    (1u << 0)
#define ESN_IRQ_ERROR   (1u << 1)
#define ESN_IRQ_ABORTED (1u << 2)
#define ESN_IRQ_STREAM  (1u << 3)
#define ESN_IRQ_CLASS   (1u << 4)
#define ESN_IRQ_RESULT  (1u << 5)
#define ESN_IRQ_OVERRUN (1u << 6)

/* Implemented IRQ bits of each top; the others read zero */
#define ESN_IRQ_MEM_BITS    0x0Fu
#define ESN_IRQ_SENSOR_BITS 0x7Fu

#define ESN_CHAIN_BASE_MASK 0xFFFFFFF0u

/* ERR_CODE values */
#define ESN_ERR_NONE       0u
#define ESN_ERR_DESC_RANGE 1u
#define ESN_ERR_DESC_SHAPE 2u
#define ESN_ERR_DESC_ALIGN 3u
#define ESN_ERR_MASK_TABLE 4u
#define ESN_ERR_AXI_READ   5u
#define ESN_ERR_AXI_WRITE  6u
#define ESN_ERR_ABORTED    7u

/* Descriptor size and alignment */
#define ESN_DESC_WORDS 32u
#define ESN_DESC_BYTES 128u
#define ESN_ALIGN      16u

/* Descriptor word indices */
#define ESN_DESC_WORD_SHAPE_IN          0u
#define ESN_DESC_WORD_SHAPE_OUT         1u
#define ESN_DESC_WORD_NEURON            2u
#define ESN_DESC_WORD_FLAGS             3u
#define ESN_DESC_WORD_IN_BASE           4u
#define ESN_DESC_WORD_IN_T_STRIDE       5u
#define ESN_DESC_WORD_IN_IB_STRIDE      6u
#define ESN_DESC_WORD_OUT_BASE          7u
#define ESN_DESC_WORD_OUT_T_STRIDE      8u
#define ESN_DESC_WORD_OUT_OB_STRIDE     9u
#define ESN_DESC_WORD_WEIGHT_BASE       10u
#define ESN_DESC_WORD_MASK_BASE         11u
#define ESN_DESC_WORD_MASK_OB_STRIDE    12u
#define ESN_DESC_WORD_ROWPTR_BASE       13u
#define ESN_DESC_WORD_MEMBRANE_BASE     14u
#define ESN_DESC_WORD_MEMBRANE_OB_STRIDE 15u
#define ESN_DESC_WORD_COUNT_BASE        16u
#define ESN_DESC_WORD_NEXT              17u

/* Packed fields: shift and mask after the shift */
#define ESN_DESC_IN_HEIGHT_SHIFT   0u
#define ESN_DESC_IN_HEIGHT_MASK    0xFFu
#define ESN_DESC_IN_WIDTH_SHIFT    8u
#define ESN_DESC_IN_WIDTH_MASK     0xFFu
#define ESN_DESC_IN_CHANNELS_SHIFT 16u
#define ESN_DESC_IN_CHANNELS_MASK  0x3FFu

#define ESN_DESC_OUT_CHANNELS_SHIFT 0u
#define ESN_DESC_OUT_CHANNELS_MASK  0x3FFu
#define ESN_DESC_KERNEL_SHIFT       10u
#define ESN_DESC_KERNEL_MASK        0xFu
#define ESN_DESC_STRIDE_SHIFT       14u
#define ESN_DESC_STRIDE_MASK        0x3u
#define ESN_DESC_PAD_SHIFT          16u
#define ESN_DESC_PAD_MASK           0x7u
#define ESN_DESC_TIMESTEPS_SHIFT    19u
#define ESN_DESC_TIMESTEPS_MASK     0x3Fu

#define ESN_DESC_IN_CODE_WIDTH_SHIFT  0u
#define ESN_DESC_IN_CODE_WIDTH_MASK   0xFu
#define ESN_DESC_OUT_CODE_WIDTH_SHIFT 4u
#define ESN_DESC_OUT_CODE_WIDTH_MASK  0xFu
#define ESN_DESC_LEAK_SHIFT           8u
#define ESN_DESC_LEAK_MASK            0xFFu
#define ESN_DESC_THRESHOLD_SHIFT      16u
#define ESN_DESC_THRESHOLD_MASK       0xFFFFu

#define ESN_DESC_RESET_SUBTRACT  (1u << 0)
#define ESN_DESC_WRITE_MEMBRANES (1u << 1)
#define ESN_DESC_CLASSIFIER      (1u << 2)
#define ESN_DESC_LAST            (1u << 3)

#define ESN_DESC_FIELD(word, name) \
  (((word) >> ESN_DESC_##name##_SHIFT) & ESN_DESC_##name##_MASK)
#define ESN_DESC_PACK(name, value) \
  (((unsigned)(value) & ESN_DESC_##name##_MASK) << ESN_DESC_##name##_SHIFT)

/* Field ranges */
#define ESN_MAX_MAP_SIZE    128u
#define ESN_MAX_CHANNELS    512u
#define ESN_MAX_TIMESTEPS   32u
#define ESN_MIN_CODE_WIDTH  3u
#define ESN_MAX_CODE_WIDTH  8u
#define ESN_MAX_THRESHOLD   32767u

/* Row directory entry of a spike region */
#define ESN_DIR_OFFSET_MASK  0x00FFFFFFu
#define ESN_DIR_LENGTH_SHIFT 24u

/* Mask entry */
#define ESN_MASK_COL_MASK   0x7Fu
#define ESN_MASK_ROW_SHIFT  7u
#define ESN_MASK_ROW_MASK   0x7Fu
#define ESN_MASK_LANE_SHIFT 16u

/* Weight block */
#define ESN_WEIGHT_BLOCK_BYTES 144u

/* Binner registers (esn_sensor) */
#define ESN_REG_BIN_CTRL      0x100u
#define ESN_REG_BIN_STATUS    0x104u
#define ESN_REG_BIN_WINDOW    0x108u
#define ESN_REG_BIN_IDLE      0x10Cu
#define ESN_REG_BIN_SHAPE     0x110u
#define ESN_REG_BIN_SET0_BASE 0x114u
#define ESN_REG_BIN_SET1_BASE 0x118u
#define ESN_REG_BIN_T_STRIDE  0x11Cu
#define ESN_REG_BIN_CHAIN0    0x120u
#define ESN_REG_BIN_CHAIN1    0x124u
#define ESN_REG_BIN_EVENTS    0x128u
#define ESN_REG_BIN_BACKWARD  0x12Cu
#define ESN_REG_BIN_RANGE     0x130u
#define ESN_REG_BIN_WINDOWS   0x134u
#define ESN_REG_BIN_STARTS    0x138u

#define ESN_REG_BIN_CTRL_RESET      0x0u
#define ESN_REG_BIN_STATUS_RESET    0x0u
#define ESN_REG_BIN_WINDOW_RESET    0x0u
#define ESN_REG_BIN_IDLE_RESET      0x0u
#define ESN_REG_BIN_SHAPE_RESET     0x0u
#define ESN_REG_BIN_SET0_BASE_RESET 0x0u
#define ESN_REG_BIN_SET1_BASE_RESET 0x0u
#define ESN_REG_BIN_T_STRIDE_RESET  0x0u
#define ESN_REG_BIN_CHAIN0_RESET    0x0u
#define ESN_REG_BIN_CHAIN1_RESET    0x0u
#define ESN_REG_BIN_EVENTS_RESET    0x0u
#define ESN_REG_BIN_BACKWARD_RESET  0x0u
#define ESN_REG_BIN_RANGE_RESET     0x0u
#define ESN_REG_BIN_WINDOWS_RESET   0x0u
#define ESN_REG_BIN_STARTS_RESET    0x0u

#define ESN_BIN_CTRL_ENABLE (1u << 0)

#define ESN_BIN_STATUS_SWEEPING  (1u << 0)
#define ESN_BIN_STATUS_SET0_FULL (1u << 1)
#define ESN_BIN_STATUS_SET1_FULL (1u << 2)
#define ESN_BIN_STATUS_HELD      (1u << 3)
#define ESN_BIN_STATUS_T_SHIFT   8u
#define ESN_BIN_STATUS_T_MASK    0x1Fu
#define ESN_BIN_STATUS_SET       (1u << 16)

#define ESN_BIN_SHAPE_WIDTH_SHIFT      0u
#define ESN_BIN_SHAPE_WIDTH_MASK       0xFFu
#define ESN_BIN_SHAPE_HEIGHT_SHIFT     8u
#define ESN_BIN_SHAPE_HEIGHT_MASK      0xFFu
#define ESN_BIN_SHAPE_TIMESTEPS_SHIFT  16u
#define ESN_BIN_SHAPE_TIMESTEPS_MASK   0x1Fu
#define ESN_BIN_SHAPE_CODE_WIDTH_SHIFT 24u
#define ESN_BIN_SHAPE_CODE_WIDTH_MASK  0xFu

#define ESN_BIN_SHAPE_PACK(width, height, timesteps, code_width)               \
  ((((unsigned)(width) & 0xFFu) << 0) | (((unsigned)(height) & 0xFFu) << 8) | \
   ((((unsigned)(timesteps) - 1u) & 0x1Fu) << 16) |                          \
   (((unsigned)(code_width) & 0xFu) << 24))

#define ESN_BIN_WINDOW_MAX 0x7FFFFFFFu

/* Chain result registers (esn_sensor) */
#define ESN_REG_RES_INFO           0x140u
#define ESN_REG_RES_ERR_ADDR       0x144u
#define ESN_REG_RES_LAYERS_DONE    0x148u
#define ESN_REG_RES_MALFORMED_ROWS 0x14Cu
#define ESN_REG_RES_CYCLES_LO      0x150u
#define ESN_REG_RES_CYCLES_HI      0x154u
#define ESN_REG_RES_EVENTS_LO      0x158u
#define ESN_REG_RES_EVENTS_HI      0x15Cu
#define ESN_REG_RES_ADDS_LO        0x160u
#define ESN_REG_RES_ADDS_HI        0x164u
#define ESN_REG_RES_CHAINS         0x168u
#define ESN_REG_RES_ERROR          0x16Cu

#define ESN_REG_RES_INFO_RESET           0x0u
#define ESN_REG_RES_ERR_ADDR_RESET       0x0u
#define ESN_REG_RES_LAYERS_DONE_RESET    0x0u
#define ESN_REG_RES_MALFORMED_ROWS_RESET 0x0u
#define ESN_REG_RES_CYCLES_LO_RESET      0x0u
#define ESN_REG_RES_CYCLES_HI_RESET      0x0u
#define ESN_REG_RES_EVENTS_LO_RESET      0x0u
#define ESN_REG_RES_EVENTS_HI_RESET      0x0u
#define ESN_REG_RES_ADDS_LO_RESET        0x0u
#define ESN_REG_RES_ADDS_HI_RESET        0x0u
#define ESN_REG_RES_CHAINS_RESET         0x0u
#define ESN_REG_RES_ERROR_RESET          0x0u

#define ESN_RES_INFO_ERR_MASK   0x7u
#define ESN_RES_INFO_STREAM_ERR (1u << 4)
#define ESN_RES_INFO_BINNER     (1u << 8)
#define ESN_RES_INFO_SET        (1u << 9)
#define ESN_RES_INFO_CLASS      (1u << 16)
#define ESN_RES_ERROR_CODE_MASK 0x7u
#define ESN_RES_ERROR_BINNER    (1u << 8)
#define ESN_RES_ERROR_SET       (1u << 9)

/* Address-event word */
#define ESN_AER_X_SHIFT        32u
#define ESN_AER_Y_SHIFT        41u
#define ESN_AER_COORD_MASK     0x1FFull
#define ESN_AER_POLARITY_SHIFT 50u
#define ESN_AER_MARKER_SHIFT   63u

#endif
