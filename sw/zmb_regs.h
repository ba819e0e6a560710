// =============================================================================
// zmb_regs.h: APB register map of the shared variant
// =============================================================================

#ifndef ZMB_REGS_H
#define ZMB_REGS_H

#include <stdint.h>

// -----------------------------------------------------------------------------
// Byte offsets from the APB base, with access and reset value
// -----------------------------------------------------------------------------
// Wrapper registers
#define ZMB_START_ADDR          0x000u  // R/W  0
#define ZMB_SIZE                0x004u  // R/W  1
#define ZMB_MACRO               0x008u  // R/W  0
#define ZMB_MODE                0x00Cu  // R/W  0
#define ZMB_PROG_WIDTH          0x010u  // R/W  512
#define ZMB_SOFT_WIDTH          0x014u  // R/W  128
#define ZMB_ERASE_WIDTH         0x018u  // R/W  256
#define ZMB_ERASE_PRESCALE      0x01Cu  // R/W  255
#define ZMB_MAX_PULSES          0x020u  // R/W  0x488
#define ZMB_ELEMENT             0x030u  // R    0
#define ZMB_CONTROL             0x040u  // W, reads 0
#define ZMB_STATUS              0x044u  // R    0
#define ZMB_ERR_ADDR            0x048u  // R    0
#define ZMB_ERR_DATA0           0x04Cu  // R    0
#define ZMB_ERR_DATA1           0x050u  // R    0
#define ZMB_ERR_DATA2           0x054u  // R    0
#define ZMB_OVERFLOW            0x058u  // R    0
#define ZMB_LOG_ADDR            0x060u  // R    0
#define ZMB_LOG_DATA0           0x064u  // R    0
#define ZMB_LOG_DATA1           0x068u  // R    0
#define ZMB_LOG_DATA2           0x06Cu  // R    0
#define ZMB_LOG_EXP0            0x070u  // R    0
#define ZMB_LOG_EXP1            0x074u  // R    0
#define ZMB_LOG_EXP2            0x078u  // R    0
#define ZMB_HIST(bin)           (0x080u + 4u * (uint32_t)(bin))  // R  0

// Registers of the APB block
#define ZMB_ELEMENT_STAGE       0x0C0u  // R/W  0
#define ZMB_COMMAND             0x0C4u  // W, reads 0
#define ZMB_IRQ_ENABLE          0x0C8u  // R/W  0
#define ZMB_INFO                0x0CCu  // R
#define ZMB_SPARE_LO(macro)     (0x0E0u + 8u * (uint32_t)(macro))  // R/W  0
#define ZMB_SPARE_HI(macro)     (0x0E4u + 8u * (uint32_t)(macro))  // R/W  0

// Only PADDR[8:2] is decoded. A transfer with PADDR[11:9] set reads 0 and a
// write there ends with PSLVERR.
#define ZMB_APB_SPAN            0x200u

// Word index of a register, as the dedicated variant addresses it
#define ZMB_WORD_INDEX(offset)  ((uint32_t)(offset) >> 2)

// -----------------------------------------------------------------------------
// Configuration fields and reset values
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
#define ZMB_MAX_PROG(r)         (((uint32_t)(r) >> ZMB_MAX_PROG_SHIFT) & 0xFu)
#define ZMB_MAX_ERASE(r)        (((uint32_t)(r) >> ZMB_MAX_ERASE_SHIFT) & 0xFu)
#define ZMB_MAX_SOFT(r)         (((uint32_t)(r) >> ZMB_MAX_SOFT_SHIFT) & 0xFu)

#define ZMB_START_ADDR_RESET     0u
#define ZMB_SIZE_RESET           1u
#define ZMB_MACRO_RESET          0u
#define ZMB_MODE_RESET           0u
#define ZMB_PROG_WIDTH_RESET     512u
#define ZMB_SOFT_WIDTH_RESET     128u
#define ZMB_ERASE_WIDTH_RESET    256u
#define ZMB_ERASE_PRESCALE_RESET 255u
#define ZMB_MAX_PULSES_RESET     ZMB_MAX_PULSES_VALUE(8u, 8u, 4u)

// -----------------------------------------------------------------------------
// CONTROL bits (one-cycle actions, never refused)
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
// Fail records: ERR_ADDR and LOG_ADDR, ERR_DATA2 and LOG_DATA2
// -----------------------------------------------------------------------------
#define ZMB_ERR_ADDR_WORD(r)      ((uint32_t)(r) & 0x1FFFFu)
#define ZMB_ERR_ADDR_MACRO(r)     (((uint32_t)(r) >> 17) & 0x3u)
#define ZMB_ERR_ADDR_OP_INDEX(r)  (((uint32_t)(r) >> 19) & 0x3u)
#define ZMB_ERR_ADDR_FAIL_TYPE(r) (((uint32_t)(r) >> 21) & 0x7u)
#define ZMB_ERR_ADDR_PULSES(r)    (((uint32_t)(r) >> 24) & 0xFu)
#define ZMB_ERR_ADDR_VALID        (1u << 31)
#define ZMB_LOG_ADDR_NOT_EMPTY    (1u << 31)

#define ZMB_ERR_DATA2_HIGH(r)     ((uint32_t)(r) & 0xFFu)
#define ZMB_ERR_DATA2_ELEM_ID(r)  (((uint32_t)(r) >> 8) & 0xFFu)
#define ZMB_LOG_EXP2_HIGH(r)      ((uint32_t)(r) & 0xFFu)

#define ZMB_OVERFLOW_COUNT(r)     ((uint32_t)(r) & 0xFFFFFFu)
#define ZMB_OVERFLOW_SATURATED    (1u << 31)

#define ZMB_HIST_COUNT(r)         ((uint32_t)(r) & 0xFFFFFFu)

#define ZMB_LOG_DEPTH             16u
#define ZMB_HIST_BINS             16u
#define ZMB_COUNTER_MAX           0xFFFFFFu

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
#define ZMB_INFO_VERSION_1        1u

// -----------------------------------------------------------------------------
// March element (ELEMENT_STAGE and ELEMENT)
// -----------------------------------------------------------------------------
#define ZMB_OP_READ0              0u
#define ZMB_OP_READ1              1u
#define ZMB_OP_PROGRAM            2u
#define ZMB_OP_ERASE              3u

#define ZMB_COUNT_BINARY          0u
#define ZMB_COUNT_GRAY            1u
#define ZMB_COUNT_LFSR            2u

// n is the number of ops, 1 to 4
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
// Codes 1 to 7 are refusals: the element ends with no macro access.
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
