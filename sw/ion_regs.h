/* Ionia-EMB registers and memory formats */

#ifndef ION_REGS_H
#define ION_REGS_H

/* Identification */
#define ION_ID_VALUE                 0x494F4E01u

/* Global registers */
#define ION_REG_ID                   0x0000u
#define ION_REG_CAPS                 0x0004u
#define ION_REG_STATUS               0x0008u
#define ION_REG_ERROR                0x000Cu
#define ION_REG_IRQ_CAUSE            0x0010u
#define ION_REG_IRQ_ENABLE           0x0014u
#define ION_REG_COMMIT_MASK_LO       0x0020u
#define ION_REG_COMMIT_MASK_HI       0x0024u
#define ION_REG_COMMIT               0x0028u
#define ION_REG_COMMIT_STATUS        0x002Cu
#define ION_REG_STAGE_TABLE          0x0040u
#define ION_REG_STAGE_BASE_LO        0x0044u
#define ION_REG_STAGE_BASE_HI        0x0048u
#define ION_REG_STAGE_ROWS           0x004Cu
#define ION_REG_STAGE_STRIDE         0x0050u
#define ION_REG_STAGE_DIM            0x0054u
#define ION_REG_STAGE_WRITE          0x0058u
#define ION_REG_TABLE_SELECT         0x0060u
#define ION_REG_TABLE_STATE          0x0064u
#define ION_REG_EVENT_COUNT          0x0080u
#define ION_REG_EVENT_HEAD           0x0084u
#define ION_REG_EVENT_POP            0x0088u

/* Ring registers */
#define ION_RING_BASE                0x0100u
#define ION_RING_STRIDE              0x0040u
#define ION_RING_REG(ring, offset)   (ION_RING_BASE + (ring) * ION_RING_STRIDE + (offset))
#define ION_RING_DESC_LO             0x00u
#define ION_RING_DESC_HI             0x04u
#define ION_RING_SIZE                0x08u
#define ION_RING_CPL_LO              0x0Cu
#define ION_RING_CPL_HI              0x10u
#define ION_RING_PROD                0x14u
#define ION_RING_CONS                0x18u
#define ION_RING_CPL_IDX             0x1Cu
#define ION_RING_WEIGHT              0x20u
#define ION_RING_CTRL                0x24u
#define ION_RING_STATUS              0x28u

/* Reset values, CAPS of build S and of build Q */
#define ION_CAPS_RESET               0x00104008u
#define ION_CAPS_RESET_Q             0x80104008u
#define ION_STATUS_RESET             0x00000004u
#define ION_RING_WEIGHT_RESET        0x00000001u
#define ION_RING_STATUS_RESET        0x00000001u

/* CAPS */
#define ION_CAPS_RINGS_SHIFT         0
#define ION_CAPS_RINGS_MASK          0x000000FFu
#define ION_CAPS_TABLES_SHIFT        8
#define ION_CAPS_TABLES_MASK         0x0000FF00u
#define ION_CAPS_JOBS_SHIFT          16
#define ION_CAPS_JOBS_MASK           0x00FF0000u
#define ION_CAPS_QUANT               0x80000000u

/* STATUS */
#define ION_STATUS_COMMIT_PENDING    0x00000001u
#define ION_STATUS_EVENTS            0x00000002u
#define ION_STATUS_IDLE              0x00000004u
#define ION_STATUS_JOBS_SHIFT        8
#define ION_STATUS_JOBS_MASK         0x00001F00u

/* ERROR */
#define ION_ERROR_STAGE_PENDING      0x00000001u
#define ION_ERROR_STAGE_MALFORMED    0x00000002u
#define ION_ERROR_COMMIT_PENDING     0x00000004u
#define ION_ERROR_RING_REBASE        0x00000008u
#define ION_ERROR_MASK               0x0000000Fu

/* IRQ_CAUSE and IRQ_ENABLE */
#define ION_IRQ_CPL_SHIFT            0
#define ION_IRQ_CPL_MASK             0x000000FFu
#define ION_IRQ_DONE_SHIFT           8
#define ION_IRQ_DONE_MASK            0x0000FF00u
#define ION_IRQ_HALT_SHIFT           16
#define ION_IRQ_HALT_MASK            0x00FF0000u
#define ION_IRQ_EVENT                0x01000000u
#define ION_IRQ_ERROR                0x02000000u
#define ION_IRQ_MASK                 0x03FFFFFFu
#define ION_IRQ_CPL(ring)            (1u << (ION_IRQ_CPL_SHIFT + (ring)))
#define ION_IRQ_DONE(ring)           (1u << (ION_IRQ_DONE_SHIFT + (ring)))
#define ION_IRQ_HALT(ring)           (1u << (ION_IRQ_HALT_SHIFT + (ring)))

/* COMMIT_STATUS */
#define ION_COMMIT_STATUS_PENDING    0x00000001u

/* Staging registers */
#define ION_STAGE_TABLE_MASK         0x0000003Fu
#define ION_STAGE_BASE_HI_MASK       0x0000FFFFu
#define ION_STAGE_STRIDE_MASK        0x000FFFFFu
#define ION_STAGE_DIM_SHIFT          0
#define ION_STAGE_DIM_MASK           0x000001FFu
#define ION_STAGE_DIM_VALID          0x00010000u
#define ION_STAGE_DIM_Q8             0x00100000u

/* TABLE_SELECT and TABLE_STATE */
#define ION_TABLE_SELECT_MASK        0x0000003Fu
#define ION_TABLE_STATE_GEN_SHIFT    0
#define ION_TABLE_STATE_GEN_MASK     0x0000FFFFu
#define ION_TABLE_STATE_ACTIVE       0x00010000u
#define ION_TABLE_STATE_STAGED       0x00020000u
#define ION_TABLE_STATE_Q8           0x00040000u

/* Retire events */
#define ION_EVENT_COUNT_MASK         0x0000007Fu
#define ION_EVENT_HEAD_VALID         0x80000000u
#define ION_EVENT_HEAD_TABLE_SHIFT   24
#define ION_EVENT_HEAD_TABLE_MASK    0x3F000000u
#define ION_EVENT_HEAD_GEN_SHIFT     0
#define ION_EVENT_HEAD_GEN_MASK      0x0000FFFFu

/* Ring fields */
#define ION_RING_DESC_LO_MASK        0xFFFFFFC0u
#define ION_RING_CPL_LO_MASK         0xFFFFFFE0u
#define ION_RING_HI_MASK             0x0000FFFFu
#define ION_RING_SIZE_MASK           0x0000000Fu
#define ION_RING_INDEX_MASK          0x0000FFFFu
#define ION_RING_WEIGHT_MASK         0x0000000Fu
#define ION_RING_CTRL_ENABLE         0x00000001u
#define ION_RING_CTRL_PAUSE          0x00000002u
#define ION_RING_CTRL_DRAIN          0x00000004u
#define ION_RING_CTRL_ABORT          0x00000008u
#define ION_RING_STATUS_IDLE         0x00000001u
#define ION_RING_STATUS_DRAINED      0x00000002u
#define ION_RING_STATUS_HALTED       0x00000004u
#define ION_RING_STATUS_DESC_ERR     0x00000008u
#define ION_RING_STATUS_CPL_ERR      0x00000010u
#define ION_RING_STATUS_REFUSED      0x00000020u

/* Job descriptor, 64 bytes */
#define ION_DESC_BYTES               64u
#define ION_DESC_CTRL                0x00u
#define ION_DESC_NUM_BAGS            0x04u
#define ION_DESC_OFFSETS_ADDR        0x08u
#define ION_DESC_INDEX_ADDR          0x10u
#define ION_DESC_WEIGHT_ADDR         0x18u
#define ION_DESC_OUT_ADDR            0x20u
#define ION_DESC_OUT_STRIDE          0x28u
#define ION_DESC_NUM_INDICES         0x2Cu
#define ION_DESC_COOKIE              0x30u
#define ION_DESC_TABLE_SHIFT         0
#define ION_DESC_TABLE_MASK          0x0000003Fu
#define ION_DESC_MODE_SHIFT          8
#define ION_DESC_MODE_MASK           0x00000300u
#define ION_DESC_FMT_BF16            0x00001000u
#define ION_MODE_SUM                 0u
#define ION_MODE_WEIGHTED            1u
#define ION_MODE_MAX                 2u

/* Completion record, 32 bytes */
#define ION_CPL_BYTES                32u
#define ION_CPL_STATUS               0x00u
#define ION_CPL_FIRST_BAD_BAG        0x04u
#define ION_CPL_COOKIE               0x08u
#define ION_CPL_INDEX                0x0Cu
#define ION_CPL_INDEX_SEQ_SHIFT      0
#define ION_CPL_INDEX_SEQ_MASK       0x0000FFFFu
#define ION_CPL_INDEX_RING_SHIFT     16
#define ION_CPL_INDEX_RING_MASK      0x00070000u
#define ION_CPL_NO_BAD_BAG           0xFFFFFFFFu

/* Completion status bits */
#define ION_CPL_INDEX_RANGE          0x00000001u
#define ION_CPL_BAG_TOO_LONG         0x00000002u
#define ION_CPL_BAD_OFFSETS          0x00000004u
#define ION_CPL_ROW_READ_ERR         0x00000008u
#define ION_CPL_META_READ_ERR        0x00000010u
#define ION_CPL_DESC_READ_ERR        0x00000020u
#define ION_CPL_OUT_WRITE_ERR        0x00000040u
#define ION_CPL_ABORTED              0x00000080u
#define ION_CPL_INVALID_TABLE        0x00000100u
#define ION_CPL_INVALID_DESC         0x00000200u

#endif
