/* Ionia-EMB PQ retrieval engine registers and memory formats */

#ifndef ION_PQ_REGS_H
#define ION_PQ_REGS_H

/* Identification */
#define ION_PQ_ID_VALUE                  0x494F5101u

/* Registers */
#define ION_PQ_REG_ID                    0x000u
#define ION_PQ_REG_CAPS                  0x004u
#define ION_PQ_REG_STATUS                0x008u
#define ION_PQ_REG_CTRL                  0x00Cu
#define ION_PQ_REG_IRQ_CAUSE             0x010u
#define ION_PQ_REG_IRQ_ENABLE            0x014u
#define ION_PQ_REG_ERROR                 0x018u
#define ION_PQ_REG_RING_BASE_LO          0x020u
#define ION_PQ_REG_RING_BASE_HI          0x024u
#define ION_PQ_REG_RING_SIZE             0x028u
#define ION_PQ_REG_CPL_BASE_LO           0x02Cu
#define ION_PQ_REG_CPL_BASE_HI           0x030u
#define ION_PQ_REG_PROD                  0x034u
#define ION_PQ_REG_CONS                  0x038u
#define ION_PQ_REG_CPL_IDX               0x03Cu
#define ION_PQ_REG_JOBS                  0x040u
#define ION_PQ_REG_ITEMS_LO              0x048u
#define ION_PQ_REG_ITEMS_HI              0x04Cu
#define ION_PQ_REG_INSERTED_LO           0x050u
#define ION_PQ_REG_INSERTED_HI           0x054u
#define ION_PQ_REG_BUSY_LO               0x058u
#define ION_PQ_REG_BUSY_HI               0x05Cu

/* CAPS */
#define ION_PQ_CAPS_RESET                0x003F8100u
#define ION_PQ_CAPS_MAX_K_SHIFT          0
#define ION_PQ_CAPS_MAX_K_MASK           0x000001FFu
#define ION_PQ_CAPS_MAX_SEGS_SHIFT       9
#define ION_PQ_CAPS_MAX_SEGS_MASK        0x0000FE00u
#define ION_PQ_CAPS_DIMS_SHIFT           16
#define ION_PQ_CAPS_DIMS_MASK            0x00070000u
#define ION_PQ_CAPS_SUBS_SHIFT           19
#define ION_PQ_CAPS_SUBS_MASK            0x00380000u

/* STATUS */
#define ION_PQ_STATUS_ENABLED            0x00000001u
#define ION_PQ_STATUS_PAUSED             0x00000002u
#define ION_PQ_STATUS_BUSY               0x00000004u
#define ION_PQ_STATUS_HALTED             0x00000008u
#define ION_PQ_STATUS_HALT_DESC_ERR      0x00000010u
#define ION_PQ_STATUS_HALT_CPL_ERR       0x00000020u
#define ION_PQ_STATUS_REFUSED            0x00000040u

/* CTRL */
#define ION_PQ_CTRL_ENABLE               0x00000001u
#define ION_PQ_CTRL_PAUSE                0x00000002u
#define ION_PQ_CTRL_ABORT                0x00000004u

/* IRQ_CAUSE and IRQ_ENABLE */
#define ION_PQ_IRQ_COMPLETION            0x00000001u
#define ION_PQ_IRQ_HALTED                0x00000002u
#define ION_PQ_IRQ_ABORT_DONE            0x00000004u

/* Job status bits, in completion records and ERROR */
#define ION_PQ_ST_INVALID_DESC           0x00000001u
#define ION_PQ_ST_DESC_READ_ERR          0x00000002u
#define ION_PQ_ST_SEG_READ_ERR           0x00000004u
#define ION_PQ_ST_QUERY_READ_ERR         0x00000008u
#define ION_PQ_ST_CODEBOOK_READ_ERR      0x00000010u
#define ION_PQ_ST_CODE_READ_ERR          0x00000020u
#define ION_PQ_ST_ID_READ_ERR            0x00000040u
#define ION_PQ_ST_OUT_WRITE_ERR          0x00000080u
#define ION_PQ_ST_CPL_WRITE_ERR          0x00000100u
#define ION_PQ_ST_ABORTED                0x00000200u

/* Job descriptor, 64 bytes */
#define ION_PQ_DESC_BYTES                64u
#define ION_PQ_DESC_DIM                  0x00u
#define ION_PQ_DESC_SUBSPACES            0x02u
#define ION_PQ_DESC_FLAGS                0x03u
#define ION_PQ_DESC_K                    0x04u
#define ION_PQ_DESC_SEGMENTS             0x06u
#define ION_PQ_DESC_QUERY_ADDR           0x08u
#define ION_PQ_DESC_CODEBOOK_ADDR        0x10u
#define ION_PQ_DESC_SEG_TABLE_ADDR       0x18u
#define ION_PQ_DESC_RESULT_ADDR          0x20u
#define ION_PQ_DESC_COOKIE               0x28u
#define ION_PQ_DESC_FLAG_L2              0x01u

/* Segment table entry, 32 bytes */
#define ION_PQ_SEG_BYTES                 32u
#define ION_PQ_SEG_CODE_ADDR             0x00u
#define ION_PQ_SEG_COUNT                 0x08u
#define ION_PQ_SEG_FLAGS                 0x0Cu
#define ION_PQ_SEG_ID_BASE               0x10u
#define ION_PQ_SEG_ID_ADDR               0x18u
#define ION_PQ_SEG_COUNT_MASK            0x00FFFFFFu
#define ION_PQ_SEG_FLAG_ID_ARRAY         0x01u

/* Completion record, 32 bytes */
#define ION_PQ_CPL_BYTES                 32u
#define ION_PQ_CPL_COOKIE                0x00u
#define ION_PQ_CPL_STATUS                0x04u
#define ION_PQ_CPL_COUNT                 0x08u
#define ION_PQ_CPL_INDEX                 0x0Cu

/* Result entry, 8 bytes: binary32 score, then the identifier */
#define ION_PQ_RESULT_BYTES              8u
#define ION_PQ_RESULT_SCORE              0x00u
#define ION_PQ_RESULT_ID                 0x04u
#define ION_PQ_ID_READ_FAILED            0xFFFFFFFFu

/* Limits */
#define ION_PQ_MAX_K                     256u
#define ION_PQ_MAX_SEGMENTS              64u
#define ION_PQ_MAX_SEG_ITEMS             0x00FFFFFFu
#define ION_PQ_RING_SIZE_MAX             65536u

#endif
