// =============================================================================
// zmb_regs.h: APB register map of the shared variant
// =============================================================================

#ifndef ZMB_REGS_H
#define ZMB_REGS_H

#include <stdint.h>

// -----------------------------------------------------------------------------
// Byte offsets from the APB base
// -----------------------------------------------------------------------------
#define ZMB_START_ADDR          0x000u
#define ZMB_SIZE                0x004u
#define ZMB_MACRO               0x008u
#define ZMB_MODE                0x00Cu
#define ZMB_PROG_WIDTH          0x010u
#define ZMB_SOFT_WIDTH          0x014u
#define ZMB_ERASE_WIDTH         0x018u
#define ZMB_ERASE_PRESCALE      0x01Cu
#define ZMB_MAX_PULSES          0x020u
#define ZMB_ELEMENT             0x030u
#define ZMB_CONTROL             0x040u
#define ZMB_STATUS              0x044u
#define ZMB_ERR_ADDR            0x048u
#define ZMB_ERR_DATA0           0x04Cu
#define ZMB_ERR_DATA1           0x050u
#define ZMB_ERR_DATA2           0x054u
#define ZMB_OVERFLOW            0x058u
#define ZMB_LOG_ADDR            0x060u
#define ZMB_LOG_DATA0           0x064u
#define ZMB_LOG_DATA1           0x068u
#define ZMB_LOG_DATA2           0x06Cu
#define ZMB_LOG_EXP0            0x070u
#define ZMB_LOG_EXP1            0x074u
#define ZMB_LOG_EXP2            0x078u
#define ZMB_HIST(bin)           (0x080u + 4u * (uint32_t)(bin))
#define ZMB_HIST_BINS           16u
#define ZMB_ELEMENT_STAGE       0x0C0u
#define ZMB_COMMAND             0x0C4u
#define ZMB_IRQ_ENABLE          0x0C8u
#define ZMB_INFO                0x0CCu
#define ZMB_SPARE_LO(macro)     (0x0E0u + 8u * (uint32_t)(macro))
#define ZMB_SPARE_HI(macro)     (0x0E4u + 8u * (uint32_t)(macro))

// -----------------------------------------------------------------------------
// Configuration fields
// -----------------------------------------------------------------------------
#define ZMB_START_ADDR_MASK     0x0001FFFFu
#define ZMB_SIZE_MASK           0x0000007Fu
#define ZMB_MACRO_MASK          0x00000003u
#define ZMB_MODE_HALT           (1u << 0)
#define ZMB_WIDTH_MASK          0x0000FFFFu

#define ZMB_MAX_PROG_SHIFT      0u
#define ZMB_MAX_ERASE_SHIFT     4u
#define ZMB_MAX_SOFT_SHIFT      8u
#define ZMB_MAX_PULSES_VALUE(prog, erase, soft) \
  ((((uint32_t)(prog) & 0xFu) << ZMB_MAX_PROG_SHIFT) | \
   (((uint32_t)(erase) & 0xFu) << ZMB_MAX_ERASE_SHIFT) | \
   (((uint32_t)(soft) & 0xFu) << ZMB_MAX_SOFT_SHIFT))

#define ZMB_PROG_WIDTH_RESET     512u
#define ZMB_SOFT_WIDTH_RESET     128u
#define ZMB_ERASE_WIDTH_RESET    256u
#define ZMB_ERASE_PRESCALE_RESET 255u
#define ZMB_MAX_PULSES_RESET     ZMB_MAX_PULSES_VALUE(8u, 8u, 4u)

// -----------------------------------------------------------------------------
// CONTROL bits (one-cycle pulses)
// -----------------------------------------------------------------------------
#define ZMB_CONTROL_CONTINUE      (1u << 0)
#define ZMB_CONTROL_ABORT         (1u << 1)
#define ZMB_CONTROL_LOG_POP       (1u << 2)
#define ZMB_CONTROL_LOG_CLEAR     (1u << 3)
#define ZMB_CONTROL_HIST_CLEAR    (1u << 4)
#define ZMB_CONTROL_CLEAR_REFUSED (1u << 5)

// -----------------------------------------------------------------------------
// STATUS fields
// -----------------------------------------------------------------------------
#define ZMB_STATUS_FINISH         (1u << 0)
#define ZMB_STATUS_ERROR          (1u << 1)
#define ZMB_STATUS_HALTED         (1u << 2)
#define ZMB_STATUS_BUSY           (1u << 3)
#define ZMB_STATUS_REFUSED        (1u << 4)
#define ZMB_STATUS_ABORTED        (1u << 5)
#define ZMB_STATUS_TIMEOUT        (1u << 6)
#define ZMB_STATUS_SATURATED      (1u << 7)
#define ZMB_STATUS_END_CODE(s)    (((uint32_t)(s) >> 8) & 0xFu)
#define ZMB_STATUS_LOG_COUNT(s)   (((uint32_t)(s) >> 12) & 0x1Fu)

// -----------------------------------------------------------------------------
// ERR_ADDR and LOG_ADDR fields
// -----------------------------------------------------------------------------
#define ZMB_ERR_ADDR_WORD(r)      ((uint32_t)(r) & 0x1FFFFu)
#define ZMB_ERR_ADDR_MACRO(r)     (((uint32_t)(r) >> 17) & 0x3u)
#define ZMB_ERR_ADDR_OP_INDEX(r)  (((uint32_t)(r) >> 19) & 0x3u)
#define ZMB_ERR_ADDR_FAIL_TYPE(r) (((uint32_t)(r) >> 21) & 0x7u)
#define ZMB_ERR_ADDR_PULSES(r)    (((uint32_t)(r) >> 24) & 0xFu)
#define ZMB_ERR_ADDR_VALID        (1u << 31)

#define ZMB_ERR_DATA2_HIGH(r)     ((uint32_t)(r) & 0xFFu)
#define ZMB_ERR_DATA2_ELEM_ID(r)  (((uint32_t)(r) >> 8) & 0xFFu)

#define ZMB_OVERFLOW_COUNT(r)     ((uint32_t)(r) & 0xFFFFFFu)
#define ZMB_OVERFLOW_SATURATED    (1u << 31)

#define ZMB_HIST_COUNT(r)         ((uint32_t)(r) & 0xFFFFFFu)

// -----------------------------------------------------------------------------
// COMMAND, IRQ_ENABLE and INFO
// -----------------------------------------------------------------------------
#define ZMB_COMMAND_NEW           (1u << 0)

#define ZMB_IRQ_FINISH            (1u << 0)
#define ZMB_IRQ_ERROR             (1u << 1)
#define ZMB_IRQ_HALTED            (1u << 2)

#define ZMB_INFO_N_MACROS(r)      ((uint32_t)(r) & 0x7u)
#define ZMB_INFO_SECTOR_BITS(r)   (((uint32_t)(r) >> 8) & 0xFu)
#define ZMB_INFO_ROW_BITS(r)      (((uint32_t)(r) >> 12) & 0xFu)
#define ZMB_INFO_COL_BITS(r)      (((uint32_t)(r) >> 16) & 0xFu)
#define ZMB_INFO_VERSION(r)       (((uint32_t)(r) >> 24) & 0xFFu)

// -----------------------------------------------------------------------------
// March element
// -----------------------------------------------------------------------------
#define ZMB_OP_READ0              0u
#define ZMB_OP_READ1              1u
#define ZMB_OP_PROGRAM            2u
#define ZMB_OP_ERASE              3u

#define ZMB_COUNT_BINARY          0u
#define ZMB_COUNT_GRAY            1u
#define ZMB_COUNT_LFSR            2u

#define ZMB_ELEM_DOWN             (1u << 0)
#define ZMB_ELEM_OP_COUNT(n)      ((((uint32_t)(n) - 1u) & 0x3u) << 1)
#define ZMB_ELEM_OP(i, op)        (((uint32_t)(op) & 0x7u) << (3u + 3u * (uint32_t)(i)))
#define ZMB_ELEM_BACKGROUND(k)    (((uint32_t)(k) & 0xFu) << 15)
#define ZMB_ELEM_INVERT           (1u << 19)
#define ZMB_ELEM_COUNT_MODE(m)    (((uint32_t)(m) & 0x3u) << 20)
#define ZMB_ELEM_COLUMN_FAST      (1u << 22)
#define ZMB_ELEM_MASS_ERASE       (1u << 23)
#define ZMB_ELEM_ID(id)           (((uint32_t)(id) & 0xFFu) << 24)

#define ZMB_BACKGROUND_COUNT      8u

// -----------------------------------------------------------------------------
// End codes (STATUS end code field)
// -----------------------------------------------------------------------------
#define ZMB_END_OK                0u
#define ZMB_END_RESERVED_OP       1u
#define ZMB_END_ERASE_MIXED       2u
#define ZMB_END_BACKGROUND_RANGE  3u
#define ZMB_END_BAD_MACRO         4u
#define ZMB_END_BAD_RANGE         5u
#define ZMB_END_NOT_SPARE         6u
#define ZMB_END_ZERO_TO_ONE       7u
#define ZMB_END_ABORTED           8u
#define ZMB_END_TIMEOUT           9u

// -----------------------------------------------------------------------------
// Fail types (ERR_ADDR fail type field)
// -----------------------------------------------------------------------------
#define ZMB_FAIL_READ                0u
#define ZMB_FAIL_PROGRAM             1u
#define ZMB_FAIL_ERASE               2u
#define ZMB_FAIL_OVER_ERASE          3u
#define ZMB_FAIL_OVER_ERASE_REPAIRED 4u
#define ZMB_FAIL_TIMEOUT             5u

#endif /* ZMB_REGS_H */
