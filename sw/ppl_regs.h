#ifndef PPL_REGS_H
#define PPL_REGS_H

#include <stdint.h>

/* register offsets */
#define PPL_ID              0x000u
#define PPL_VERSION         0x004u
#define PPL_CTRL            0x008u
#define PPL_STATUS          0x00Cu
#define PPL_DRING_BASE_LO   0x010u
#define PPL_DRING_BASE_HI   0x014u
#define PPL_DRING_SIZE      0x018u
#define PPL_DRING_PROD      0x01Cu
#define PPL_DRING_CONS      0x020u
#define PPL_CRING_BASE_LO   0x030u
#define PPL_CRING_BASE_HI   0x034u
#define PPL_CRING_SIZE      0x038u
#define PPL_CRING_PROD      0x03Cu
#define PPL_CRING_CONS      0x040u
#define PPL_IRQ_STATUS      0x050u
#define PPL_ERR_STATUS      0x054u
#define PPL_ERR_COUNT       0x058u

/* reset and constant values */
#define PPL_ID_VALUE        0x50504C46u
#define PPL_VERSION_VALUE   0x00010000u
#define PPL_VERSION_MAJOR(v) (((v) >> 16) & 0xFFFFu)
#define PPL_VERSION_MINOR(v) ((v) & 0xFFFFu)

/* CTRL */
#define PPL_CTRL_ENABLE         (1u << 0)
#define PPL_CTRL_IRQ_CPL_EN     (1u << 1)
#define PPL_CTRL_IRQ_ERR_EN     (1u << 2)

/* STATUS */
#define PPL_STATUS_BUSY         (1u << 0)
#define PPL_STATUS_IDLE         (1u << 1)

/* ring bases, sizes and indices */
#define PPL_DRING_BASE_LO_MASK  0xFFFFFFE0u
#define PPL_CRING_BASE_LO_MASK  0xFFFFFFF0u
#define PPL_RING_BASE_HI_MASK   0x000000FFu
#define PPL_RING_LOG2_MASK      0x0000000Fu
#define PPL_RING_LOG2_MIN       1u
#define PPL_RING_LOG2_MAX       12u
#define PPL_RING_INDEX_MASK     0x0000FFFFu

/* IRQ_STATUS, write 1 to clear */
#define PPL_IRQ_CPL             (1u << 0)
#define PPL_IRQ_ERR             (1u << 1)

/* ERR_STATUS */
#define PPL_ERR_CPL_WRITE_ERR   (1u << 0)
#define PPL_ERR_FIRST_INDEX_SHIFT 16
#define PPL_ERR_FIRST_INDEX_MASK  0xFFFF0000u
#define PPL_ERR_COUNT_MASK      0x0000FFFFu

/* descriptor, 32 bytes on a 32-byte boundary */
typedef struct {
  uint32_t control;
  uint32_t src_lo;
  uint32_t src_hi;
  uint32_t dst_lo;
  uint32_t dst_hi;
  uint32_t stride;
  uint32_t schedule;
  uint32_t reserved;
} ppl_desc_t;

#define PPL_DESC_P2_SHIFT       0
#define PPL_DESC_P2_MASK        0x0000000Fu
#define PPL_DESC_P3_SHIFT       4
#define PPL_DESC_P3_MASK        0x00000070u
#define PPL_DESC_P5_SHIFT       8
#define PPL_DESC_P5_MASK        0x00000300u
#define PPL_DESC_INVERSE        (1u << 12)
#define PPL_DESC_MODE_SHIFT     13
#define PPL_DESC_MODE_MASK      0x00006000u
#define PPL_DESC_FENCE          (1u << 15)
#define PPL_DESC_TAG_SHIFT      16
#define PPL_DESC_TAG_MASK       0xFFFF0000u

#define PPL_DESC_SRC_STRIDE_SHIFT 0
#define PPL_DESC_SRC_STRIDE_MASK  0x0000FFFFu
#define PPL_DESC_DST_STRIDE_SHIFT 16
#define PPL_DESC_DST_STRIDE_MASK  0xFFFF0000u

#define PPL_DESC_PASS_SHIFT_SHIFT(p) (3u * (p))
#define PPL_DESC_PASS_SHIFT_MASK(p)  (0x7u << (3u * (p)))
#define PPL_DESC_OUT_SHIFT_SHIFT  24
#define PPL_DESC_OUT_SHIFT_MASK   0x0F000000u
#define PPL_DESC_SCHEDULE_RESERVED_MASK 0xF0000000u

#define PPL_MODE_DYNAMIC        0u
#define PPL_MODE_FIXED          1u
#define PPL_MODE_UNSCALED       2u

/* completion record, 16 bytes */
typedef struct {
  uint32_t status;
  uint32_t result;
  uint32_t stats;
  uint32_t reserved;
} ppl_cpl_t;

#define PPL_CPL_PHASE           (1u << 0)
#define PPL_CPL_ERROR_SHIFT     4
#define PPL_CPL_ERROR_MASK      0x000000F0u
#define PPL_CPL_TAG_SHIFT       16
#define PPL_CPL_TAG_MASK        0xFFFF0000u
#define PPL_CPL_EXPONENT_SHIFT  0
#define PPL_CPL_EXPONENT_MASK   0x000000FFu
#define PPL_CPL_DESC_INDEX_SHIFT 16
#define PPL_CPL_DESC_INDEX_MASK 0xFFFF0000u
#define PPL_CPL_PEAK_SHIFT      0
#define PPL_CPL_PEAK_MASK       0x0000FFFFu
#define PPL_CPL_SAT_COUNT_SHIFT 16
#define PPL_CPL_SAT_COUNT_MASK  0xFFFF0000u

/* the exponent is two's complement */
static inline int8_t ppl_cpl_exponent(const ppl_cpl_t *record)
{
  return (int8_t)(record->result & PPL_CPL_EXPONENT_MASK);
}

/* error codes */
#define PPL_ERR_NONE            0u
#define PPL_ERR_SIZE            1u
#define PPL_ERR_MODE            2u
#define PPL_ERR_SCHEDULE        3u
#define PPL_ERR_STRIDE          4u
#define PPL_ERR_ADDRESS         5u
#define PPL_ERR_FETCH           6u
#define PPL_ERR_LOAD            7u
#define PPL_ERR_DRAIN           8u
/* codes 9 to 15 are reserved and never written */

#endif
