#ifndef SOP_REGS_H
#define SOP_REGS_H

/* register offsets from the block base */
#define SOP_REG_ID             0x00u
#define SOP_REG_VERSION        0x04u
#define SOP_REG_CTRL           0x08u
#define SOP_REG_STATUS         0x0Cu
#define SOP_REG_IRQ_STATUS     0x10u
#define SOP_REG_IRQ_ENABLE     0x14u
#define SOP_REG_CNT_RESULTS    0x18u
#define SOP_REG_CNT_PASS       0x1Cu
#define SOP_REG_CNT_FAIL       0x20u
#define SOP_REG_CNT_EARLY_STOP 0x24u
#define SOP_REG_CNT_ERROR      0x28u
#define SOP_REG_ERR_CAPTURE    0x2Cu

/* fixed values */
#define SOP_ID_VALUE      0x534F5053u
#define SOP_VERSION_VALUE 0x00010000u

/* CTRL */
#define SOP_CTRL_CNT_CLEAR_SHIFT 0u
#define SOP_CTRL_CNT_CLEAR_MASK  0x00000001u

/* STATUS */
#define SOP_STATUS_DESC_COUNT_SHIFT     0u
#define SOP_STATUS_DESC_COUNT_MASK      0x0000001Fu
#define SOP_STATUS_LOAD_BUSY_SHIFT      8u
#define SOP_STATUS_LOAD_BUSY_MASK       0x00000100u
#define SOP_STATUS_DECODE_BUSY_SHIFT    9u
#define SOP_STATUS_DECODE_BUSY_MASK     0x00000200u
#define SOP_STATUS_RESULT_PENDING_SHIFT 10u
#define SOP_STATUS_RESULT_PENDING_MASK  0x00000400u

/* IRQ_STATUS and IRQ_ENABLE */
#define SOP_IRQ_DONE_SHIFT  0u
#define SOP_IRQ_DONE_MASK   0x00000001u
#define SOP_IRQ_ERROR_SHIFT 1u
#define SOP_IRQ_ERROR_MASK  0x00000002u

/* ERR_CAPTURE */
#define SOP_ERR_CAPTURE_TAG_SHIFT    0u
#define SOP_ERR_CAPTURE_TAG_MASK     0x0000FFFFu
#define SOP_ERR_CAPTURE_STATUS_SHIFT 16u
#define SOP_ERR_CAPTURE_STATUS_MASK  0x00070000u
#define SOP_ERR_CAPTURE_VALID_SHIFT  31u
#define SOP_ERR_CAPTURE_VALID_MASK   0x80000000u

/* result status codes */
#define SOP_ST_PASS       0u
#define SOP_ST_FAIL       1u
#define SOP_ST_EARLY_STOP 2u
#define SOP_ST_BAD_DESC   3u
#define SOP_ST_LENGTH_ERR 4u

/* job descriptor, one 64-bit beat */
#define SOP_DESC_K_SHIFT    0u
#define SOP_DESC_K_MASK     0x00000000000000FFull
#define SOP_DESC_E_SHIFT    16u
#define SOP_DESC_E_MASK     0x00000000FFFF0000ull
#define SOP_DESC_RNTI_SHIFT 32u
#define SOP_DESC_RNTI_MASK  0x0000FFFF00000000ull
#define SOP_DESC_TAG_SHIFT  48u
#define SOP_DESC_TAG_MASK   0xFFFF000000000000ull

/* accepted descriptor range */
#define SOP_K_MIN   1u
#define SOP_K_MAX   140u
#define SOP_CRC_LEN 24u
#define SOP_E_MAX   2048u

/* result header, first 64-bit beat of every result packet */
#define SOP_RES_STATUS_SHIFT 0u
#define SOP_RES_STATUS_MASK  0x0000000000000007ull
#define SOP_RES_K_SHIFT      8u
#define SOP_RES_K_MASK       0x000000000000FF00ull
#define SOP_RES_METRIC_SHIFT 16u
#define SOP_RES_METRIC_MASK  0x000000000FFF0000ull
#define SOP_RES_CYCLES_SHIFT 32u
#define SOP_RES_CYCLES_MASK  0x0000FFFF00000000ull
#define SOP_RES_TAG_SHIFT    48u
#define SOP_RES_TAG_MASK     0xFFFF000000000000ull

/* payload beats after the header of a pass result */
#define SOP_PAYLOAD_BEATS(k) (((k) + 63u) >> 6)

#endif
