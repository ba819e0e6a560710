// =============================================================================
// zmb_sys.h: system port commands and programs of the dedicated variant
// =============================================================================

#ifndef ZMB_SYS_H
#define ZMB_SYS_H

#include <stdint.h>

#include "zmb_regs.h"

// -----------------------------------------------------------------------------
// Commands (i_sys_cmd), codes 10 to 15 are always refused
// -----------------------------------------------------------------------------
#define ZMB_SYS_STATUS            0u
#define ZMB_SYS_LOAD_RAM          1u
#define ZMB_SYS_WRITE_SPARE       2u
#define ZMB_SYS_READ_SPARE        3u
#define ZMB_SYS_START             4u
#define ZMB_SYS_RESUME            5u
#define ZMB_SYS_WRAPPER_READ      6u
#define ZMB_SYS_WRAPPER_WRITE     7u
#define ZMB_SYS_WRAPPER_CONTROL   8u
#define ZMB_SYS_LINK_RESET        9u

// -----------------------------------------------------------------------------
// Address field (i_sys_addr) of each command
// -----------------------------------------------------------------------------
#define ZMB_SYS_RAM_WORDS         64u
#define ZMB_SYS_RAM_ADDR(word)    ((uint32_t)(word) & 0x3Fu)

#define ZMB_SYS_SPARE_LO          0u
#define ZMB_SYS_SPARE_HI          1u

#define ZMB_SYS_START_ROM         0u
#define ZMB_SYS_START_RAM         1u

// WRAPPER_READ and WRAPPER_WRITE take a register offset of zmb_regs.h.
// WRAPPER_CONTROL sends the ZMB_CONTROL_* bits in the write data.
#define ZMB_SYS_REG_ADDR(offset)  (ZMB_WORD_INDEX(offset) & 0x3Fu)

// -----------------------------------------------------------------------------
// STATUS response word
// -----------------------------------------------------------------------------
#define ZMB_SYS_BUSY              (1u << 0)
#define ZMB_SYS_DONE              (1u << 1)
#define ZMB_SYS_FAIL              (1u << 2)
#define ZMB_SYS_HALTED            (1u << 3)
#define ZMB_SYS_HALTED_LINES(s)   (((uint32_t)(s) >> 4) & 0xFu)
#define ZMB_SYS_INCOMPLETE(s)     (((uint32_t)(s) >> 8) & 0xFu)
#define ZMB_SYS_ERROR_LINES(s)    (((uint32_t)(s) >> 12) & 0xFu)

// -----------------------------------------------------------------------------
// Instructions of ROM and RAM programs
// -----------------------------------------------------------------------------
#define ZMB_OPCODE_END            0u
#define ZMB_OPCODE_SELECT         1u
#define ZMB_OPCODE_WRITE_REG      2u
#define ZMB_OPCODE_ELEMENT        3u
#define ZMB_OPCODE_LOAD_COUNT     4u
#define ZMB_OPCODE_LOOP           5u
#define ZMB_OPCODE_JUMP           6u
#define ZMB_OPCODE_BRANCH_FAIL    7u

#define ZMB_INSTR_OPCODE(i)       (((uint32_t)(i) >> 28) & 0xFu)

// WRITE_REG takes a register offset of zmb_regs.h and a 22-bit value. The
// word after ELEMENT is the element itself.
#define ZMB_INSTR_END             (ZMB_OPCODE_END << 28)
#define ZMB_INSTR_SELECT(mask)    ((ZMB_OPCODE_SELECT << 28) | ((uint32_t)(mask) & 0xFu))
#define ZMB_INSTR_WRITE_REG(offset, value) \
  ((ZMB_OPCODE_WRITE_REG << 28) | ((ZMB_WORD_INDEX(offset) & 0x3Fu) << 22) | \
   ((uint32_t)(value) & 0x3FFFFFu))
#define ZMB_INSTR_ELEMENT         (ZMB_OPCODE_ELEMENT << 28)
#define ZMB_INSTR_LOAD_COUNT(n)   ((ZMB_OPCODE_LOAD_COUNT << 28) | ((uint32_t)(n) & 0xFFFFu))
#define ZMB_INSTR_LOOP(target)    ((ZMB_OPCODE_LOOP << 28) | ((uint32_t)(target) & 0x3Fu))
#define ZMB_INSTR_JUMP(target)    ((ZMB_OPCODE_JUMP << 28) | ((uint32_t)(target) & 0x3Fu))
#define ZMB_INSTR_BRANCH_FAIL(target) \
  ((ZMB_OPCODE_BRANCH_FAIL << 28) | ((uint32_t)(target) & 0x3Fu))

#endif /* ZMB_SYS_H */
