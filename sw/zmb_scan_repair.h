// =============================================================================
// zmb_scan_repair.h: scan network packets, node and repair registers
// =============================================================================

#ifndef ZMB_SCAN_REPAIR_H
#define ZMB_SCAN_REPAIR_H

#include <stdint.h>

// -----------------------------------------------------------------------------
// Packet header
// -----------------------------------------------------------------------------
#define ZMB_SN_HDR_TYPE_SHIFT       0u
#define ZMB_SN_HDR_TYPE_MASK        0xFu
#define ZMB_SN_HDR_ADDR_SHIFT       4u
#define ZMB_SN_HDR_ADDR_MASK        0x3Fu
#define ZMB_SN_HDR_COUNT_SHIFT      10u
#define ZMB_SN_HDR_COUNT_MASK       0xFFFFu
#define ZMB_SN_HDR_CHECK_SHIFT      26u
#define ZMB_SN_HDR_CHECK_MASK       0x3Fu
#define ZMB_SN_HDR_FIELDS_BITS      26u
#define ZMB_SN_HDR_FIELDS_MASK      0x03FFFFFFu

#define ZMB_SN_HDR_TYPE(h)          (((uint32_t)(h) >> ZMB_SN_HDR_TYPE_SHIFT) & ZMB_SN_HDR_TYPE_MASK)
#define ZMB_SN_HDR_ADDR(h)          (((uint32_t)(h) >> ZMB_SN_HDR_ADDR_SHIFT) & ZMB_SN_HDR_ADDR_MASK)
#define ZMB_SN_HDR_COUNT(h)         (((uint32_t)(h) >> ZMB_SN_HDR_COUNT_SHIFT) & ZMB_SN_HDR_COUNT_MASK)
#define ZMB_SN_HDR_CHECK(h)         (((uint32_t)(h) >> ZMB_SN_HDR_CHECK_SHIFT) & ZMB_SN_HDR_CHECK_MASK)

#define ZMB_SN_HDR_FIELDS(type, addr, count) \
  ((((uint32_t)(type) & ZMB_SN_HDR_TYPE_MASK) << ZMB_SN_HDR_TYPE_SHIFT) | \
   (((uint32_t)(addr) & ZMB_SN_HDR_ADDR_MASK) << ZMB_SN_HDR_ADDR_SHIFT) | \
   (((uint32_t)(count) & ZMB_SN_HDR_COUNT_MASK) << ZMB_SN_HDR_COUNT_SHIFT))

// Node addresses 0 to 62, 63 reaches every node
#define ZMB_SN_BROADCAST            63u
#define ZMB_SN_ADDR_MAX             62u

// Packet types, codes 0 and 6 to 15 put the network into its error state
#define ZMB_SN_PKT_WRITE            1u
#define ZMB_SN_PKT_READ             2u
#define ZMB_SN_PKT_SCAN             3u
#define ZMB_SN_PKT_CAPTURE          4u
#define ZMB_SN_PKT_UPDATE           5u

// -----------------------------------------------------------------------------
// Header check: CRC-6, x^6 + x + 1
// -----------------------------------------------------------------------------
// The register starts at zero and takes header bits 0 to 25 in order. Its
// most significant bit is stored in header bit 26.
#define ZMB_SN_HDR_CHECK_POLY       0x03u
#define ZMB_SN_HDR_CHECK_BITS       6u

static inline uint32_t zmb_sn_header_check(uint32_t fields)
{
  uint32_t crc = 0u;
  uint32_t check = 0u;
  unsigned i;

  for (i = 0u; i < ZMB_SN_HDR_FIELDS_BITS; i++) {
    uint32_t feedback = ((crc >> 5) ^ (fields >> i)) & 1u;
    crc = ((crc << 1) & 0x3Fu) ^ (feedback ? ZMB_SN_HDR_CHECK_POLY : 0u);
  }
  for (i = 0u; i < ZMB_SN_HDR_CHECK_BITS; i++) {
    check |= ((crc >> (5u - i)) & 1u) << i;
  }
  return check;
}

static inline uint32_t zmb_sn_header(uint32_t type, uint32_t addr, uint32_t count)
{
  uint32_t fields = ZMB_SN_HDR_FIELDS(type, addr, count);
  return fields | (zmb_sn_header_check(fields) << ZMB_SN_HDR_CHECK_SHIFT);
}

static inline int zmb_sn_header_ok(uint32_t header)
{
  return ZMB_SN_HDR_CHECK(header) == zmb_sn_header_check(header & ZMB_SN_HDR_FIELDS_MASK);
}

// -----------------------------------------------------------------------------
// Payload
// -----------------------------------------------------------------------------
// Every 32-bit value goes out as 32 / BUS_WIDTH bus words, least significant
// part first
#define ZMB_SN_WORD_PARTS(bus_width)        (32u / (uint32_t)(bus_width))

// Address word of WRITE and READ, bits 31:17 are ignored
#define ZMB_SN_AW_ADDR_MASK         0xFFFFu
#define ZMB_SN_AW_INCREMENT         (1u << 16)
#define ZMB_SN_ADDR_WORD(addr, increment) \
  (((uint32_t)(addr) & ZMB_SN_AW_ADDR_MASK) | ((increment) ? ZMB_SN_AW_INCREMENT : 0u))

// Payload length in bus words
#define ZMB_SN_ACCESS_WORDS(count, bus_width) \
  (((uint32_t)(count) + 1u) * ZMB_SN_WORD_PARTS(bus_width))
#define ZMB_SN_SCAN_WORDS(count, frame_words) ((uint32_t)(count) * (uint32_t)(frame_words))

// -----------------------------------------------------------------------------
// Node registers
// -----------------------------------------------------------------------------
#define ZMB_SN_ID                   0x0000u  // RO
#define ZMB_SN_STATUS               0x0001u  // RW1C  0
#define ZMB_SN_FRAME_WORDS          0x0002u  // RW    1
#define ZMB_SN_ENABLE               0x0003u  // RW    0, scan node only
#define ZMB_SN_SLOT                 0x0004u  // RW    0x00010000, scan node only
#define ZMB_SN_CAPTURE_AT           0x0005u  // RW    0, scan node only
#define ZMB_SN_INSTRUMENT_BASE      0x0100u
#define ZMB_SN_INSTRUMENT_LAST      0x01FFu

#define ZMB_SN_ID_KIND(r)           ((uint32_t)(r) & 0xFFu)
#define ZMB_SN_ID_NODE_ADDR(r)      (((uint32_t)(r) >> 8) & 0x3Fu)
#define ZMB_SN_ID_MAX_CHAINS(r)     (((uint32_t)(r) >> 16) & 0xFFu)
#define ZMB_SN_ID_BUS_WIDTH(r)      (((uint32_t)(r) >> 24) & 0xFFu)
#define ZMB_SN_KIND_REGISTER        1u
#define ZMB_SN_KIND_SCAN            2u

#define ZMB_SN_ST_WRITE_REFUSED     (1u << 0)
#define ZMB_SN_ST_READ_REFUSED      (1u << 1)
#define ZMB_SN_ST_CAPTURE_SHORT     (1u << 2)
#define ZMB_SN_ST_SLOT_OUTSIDE      (1u << 3)
#define ZMB_SN_ST_ALL               0xFu

#define ZMB_SN_FRAME_WORDS_MASK     0xFFu
#define ZMB_SN_FRAME_WORDS_RESET    1u
#define ZMB_SN_ENABLE_ON            (1u << 0)
#define ZMB_SN_CAPTURE_AT_MASK      0xFFFFu

#define ZMB_SN_SLOT_WORD(r)         ((uint32_t)(r) & 0xFFu)
#define ZMB_SN_SLOT_LANE(r)         (((uint32_t)(r) >> 8) & 0xFFu)
#define ZMB_SN_SLOT_CHAINS(r)       (((uint32_t)(r) >> 16) & 0xFFu)
#define ZMB_SN_SLOT_VALUE(word, lane, chains) \
  (((uint32_t)(word) & 0xFFu) | (((uint32_t)(lane) & 0xFFu) << 8) | \
   (((uint32_t)(chains) & 0xFFu) << 16))
#define ZMB_SN_SLOT_RESET           ZMB_SN_SLOT_VALUE(0u, 0u, 1u)

// Node addresses of the reference top
#define ZMB_SN_NODE_REPAIR_CTRL     0u
#define ZMB_SN_NODE_REPAIR_CHAIN    1u
#define ZMB_SN_NODE_CORE(i)         (2u + (uint32_t)(i))

// -----------------------------------------------------------------------------
// Repair controller registers, offsets from the instrument base
// -----------------------------------------------------------------------------
#define ZMB_RC_COMMAND              0x00u  // RW    0
#define ZMB_RC_STATUS               0x01u  // RO
#define ZMB_RC_RESULT               0x02u  // RO    0
#define ZMB_RC_SESSIONS             0x03u  // RO
#define ZMB_RC_FUSE_END             0x04u  // RO
#define ZMB_RC_FAIL_ADDR            0x05u  // RO
#define ZMB_RC_FUSE_DATA            0x06u  // RO
#define ZMB_RC_KEY                  0x07u  // WO, reads 0
#define ZMB_RC_PULSE_WIDTH          0x08u  // RW    320
#define ZMB_RC_PROG_TIMING          0x09u  // RW    16 and 16
#define ZMB_RC_MAX_PULSES           0x0Au  // RW    8

// Register address of a controller register on the network
#define ZMB_RC_ADDR(offset)         (ZMB_SN_INSTRUMENT_BASE + (uint32_t)(offset))

// COMMAND
#define ZMB_RC_CMD_CODE_MASK        0xFu
#define ZMB_RC_CMD_MARGIN           (1u << 4)
#define ZMB_RC_CMD_WORD_SHIFT       16u
#define ZMB_RC_CMD_WORD(r)          (((uint32_t)(r) >> ZMB_RC_CMD_WORD_SHIFT) & 0xFFFFu)
#define ZMB_RC_CMD_VALUE(code, margin, word) \
  (((uint32_t)(code) & ZMB_RC_CMD_CODE_MASK) | ((margin) ? ZMB_RC_CMD_MARGIN : 0u) | \
   (((uint32_t)(word) & 0xFFFFu) << ZMB_RC_CMD_WORD_SHIFT))

// Command codes, every other code ends with REFUSED_UNKNOWN
#define ZMB_RC_CMD_LOAD             1u
#define ZMB_RC_CMD_PROGRAM          2u
#define ZMB_RC_CMD_READ_FUSE        3u
#define ZMB_RC_CMD_CHAIN_ACCESS     4u
#define ZMB_RC_CMD_CHAIN_RELEASE    5u

// STATUS
#define ZMB_RC_ST_BUSY              (1u << 0)
#define ZMB_RC_ST_REPAIR_VALID      (1u << 1)
#define ZMB_RC_ST_REPAIR_ERROR      (1u << 2)
#define ZMB_RC_ST_CHAIN_ACCESS      (1u << 3)
#define ZMB_RC_ST_DROPPED           (1u << 4)
#define ZMB_RC_ST_NO_SESSION        (1u << 5)
#define ZMB_RC_ST_FALLBACK          (1u << 6)
#define ZMB_RC_ST_HEADER_ERROR      (1u << 7)
#define ZMB_RC_ST_APPLY_RERUN       (1u << 8)
#define ZMB_RC_ST_CMD_REFUSED       (1u << 9)
#define ZMB_RC_ST_LIST_FULL         (1u << 10)
#define ZMB_RC_ST_LOADED            (1u << 11)
#define ZMB_RC_ST_COMMAND(s)        (((uint32_t)(s) >> 12) & 0xFu)

// RESULT, SESSIONS, FUSE_END and FAIL_ADDR
#define ZMB_RC_RESULT_CODE(r)       ((uint32_t)(r) & 0xFFu)
#define ZMB_RC_RESULT_COMMAND(r)    (((uint32_t)(r) >> 8) & 0xFu)
#define ZMB_RC_SESSIONS_PASSED(r)   ((uint32_t)(r) & 0xFFu)
#define ZMB_RC_SESSIONS_FAILED(r)   (((uint32_t)(r) >> 8) & 0xFFu)
#define ZMB_RC_SESSIONS_START(r)    (((uint32_t)(r) >> 16) & 0xFFFFu)
#define ZMB_RC_FUSE_ADDR_MASK       0xFFFFu

// Pulse settings and their reset values
#define ZMB_RC_PULSE_WIDTH_MASK     0xFFFFu
#define ZMB_RC_PROG_SETUP(r)        ((uint32_t)(r) & 0xFFFFu)
#define ZMB_RC_PROG_HOLD(r)         (((uint32_t)(r) >> 16) & 0xFFFFu)
#define ZMB_RC_PROG_TIMING_VALUE(setup, hold) \
  (((uint32_t)(setup) & 0xFFFFu) | (((uint32_t)(hold) & 0xFFFFu) << 16))
#define ZMB_RC_MAX_PULSES_MASK      0xFu

#define ZMB_RC_PULSE_WIDTH_RESET    320u
#define ZMB_RC_PROG_SETUP_RESET     16u
#define ZMB_RC_PROG_HOLD_RESET      16u
#define ZMB_RC_PROG_TIMING_RESET    ZMB_RC_PROG_TIMING_VALUE(16u, 16u)
#define ZMB_RC_MAX_PULSES_RESET     8u

// KEY must hold this for PROGRAM, and every PROGRAM write clears it
#define ZMB_RC_PROGRAM_KEY          0xF05EC0DEu

// -----------------------------------------------------------------------------
// Result codes
// -----------------------------------------------------------------------------
#define ZMB_RC_RES_NONE               0u
#define ZMB_RC_RES_OK                 1u
#define ZMB_RC_RES_REFUSED_KEY        2u
#define ZMB_RC_RES_REFUSED_NOT_LOADED 3u
#define ZMB_RC_RES_REFUSED_DROPPED    4u
#define ZMB_RC_RES_REFUSED_EMPTY      5u
#define ZMB_RC_RES_REFUSED_NO_ROOM    6u
#define ZMB_RC_RES_REFUSED_CHAIN_HELD 7u
#define ZMB_RC_RES_REFUSED_UNKNOWN    8u
#define ZMB_RC_RES_REFUSED_ADDRESS    9u
#define ZMB_RC_RES_FUSE_NOT_BLOWN     10u
#define ZMB_RC_RES_FUSE_UNEXPECTED    11u
#define ZMB_RC_RES_APPLY_FAILED       12u
#define ZMB_RC_RES_BUSY_TIMEOUT       13u
#define ZMB_RC_RES_IMAGE_CHANGED      14u

// -----------------------------------------------------------------------------
// Fuse array
// -----------------------------------------------------------------------------
// Word w holds fuses 32w to 32w + 31, fuse 32w in bit 0
#define ZMB_FUSE_WORD_BITS          32u
#define ZMB_FUSE_WORD(fuse)         ((uint32_t)(fuse) >> 5)
#define ZMB_FUSE_BIT(fuse)          ((uint32_t)(fuse) & 0x1Fu)

// -----------------------------------------------------------------------------
// Fuse session
// -----------------------------------------------------------------------------
// Header bit i is fuse start + i. A session is the header, length payload
// fuses and the CRC-16, and the list ends with fewer than 32 fuses left.
#define ZMB_SES_HEADER_BITS         32u
#define ZMB_SES_CRC_BITS            16u
#define ZMB_SES_FUSES(length)       (ZMB_SES_HEADER_BITS + (uint32_t)(length) + ZMB_SES_CRC_BITS)

#define ZMB_SES_MARKER              0xA5u
#define ZMB_SES_HDR_MARKER(h)       ((uint32_t)(h) & 0xFFu)
#define ZMB_SES_HDR_LENGTH(h)       (((uint32_t)(h) >> 8) & 0xFFFFu)
#define ZMB_SES_HDR_CHECK(h)        (((uint32_t)(h) >> 24) & 0xFFu)
#define ZMB_SES_HDR_FIELDS_MASK     0x00FFFFFFu

// Header check: CRC-8, x^8 + x^2 + x + 1, register starting at zero, fed
// with header bits 0 to 23 and stored most significant bit in bit 24
#define ZMB_SES_HDR_CHECK_POLY      0x07u

static inline uint32_t zmb_ses_header_check(uint32_t fields)
{
  uint32_t crc = 0u;
  uint32_t check = 0u;
  unsigned i;

  for (i = 0u; i < 24u; i++) {
    uint32_t feedback = ((crc >> 7) ^ (fields >> i)) & 1u;
    crc = ((crc << 1) & 0xFFu) ^ (feedback ? ZMB_SES_HDR_CHECK_POLY : 0u);
  }
  for (i = 0u; i < 8u; i++) {
    check |= ((crc >> (7u - i)) & 1u) << i;
  }
  return check;
}

static inline uint32_t zmb_ses_header(uint32_t length)
{
  uint32_t fields = ZMB_SES_MARKER | (((uint32_t)length & 0xFFFFu) << 8);
  return fields | (zmb_ses_header_check(fields) << 24);
}

// Session CRC: CRC-16, x^16 + x^12 + x^5 + 1, register starting at all ones,
// fed with the header and payload fuses in address order. It is stored most
// significant bit first in the 16 fuses after the payload, so the register
// ends at zero over the whole session.
#define ZMB_SES_CRC_POLY            0x1021u
#define ZMB_SES_CRC_INIT            0xFFFFu

static inline uint32_t zmb_ses_crc_bit(uint32_t crc, uint32_t fuse)
{
  uint32_t feedback = ((crc >> 15) ^ fuse) & 1u;
  return ((crc << 1) & 0xFFFFu) ^ (feedback ? ZMB_SES_CRC_POLY : 0u);
}

// -----------------------------------------------------------------------------
// Payload tokens
// -----------------------------------------------------------------------------
// A token is a kind fuse and 8 value fuses, least significant first. A run
// carries n - 1 for n zero image bits, a literal the next 8 image bits.
#define ZMB_TOKEN_BITS              9u
#define ZMB_TOKEN_VALUE_BITS        8u
#define ZMB_TOKEN_LITERAL           0u
#define ZMB_TOKEN_RUN               1u
#define ZMB_TOKEN_RUN_MAX           256u
#define ZMB_TOKEN_KIND(t)           ((uint32_t)(t) & 1u)
#define ZMB_TOKEN_VALUE(t)          (((uint32_t)(t) >> 1) & 0xFFu)
#define ZMB_TOKEN(kind, value)      (((uint32_t)(kind) & 1u) | (((uint32_t)(value) & 0xFFu) << 1))
#define ZMB_TOKEN_RUN_OF(n)         ZMB_TOKEN(ZMB_TOKEN_RUN, (uint32_t)(n) - 1u)

// -----------------------------------------------------------------------------
// SRAM repair register
// -----------------------------------------------------------------------------
// Image bit i of the chain is bit i mod 27 of SRAM i / 27
#define ZMB_SRAM_REPAIR_BITS        27u
#define ZMB_SRAM_ROW0_EN            (1u << 0)
#define ZMB_SRAM_ROW0(r)            (((uint32_t)(r) >> 1) & 0x1FFu)
#define ZMB_SRAM_ROW1_EN            (1u << 10)
#define ZMB_SRAM_ROW1(r)            (((uint32_t)(r) >> 11) & 0x1FFu)
#define ZMB_SRAM_COL_EN             (1u << 20)
#define ZMB_SRAM_COL(r)             (((uint32_t)(r) >> 21) & 0x3Fu)
#define ZMB_SRAM_REPAIR_VALUE(row0_en, row0, row1_en, row1, col_en, col) \
  (((row0_en) ? ZMB_SRAM_ROW0_EN : 0u) | (((uint32_t)(row0) & 0x1FFu) << 1) | \
   ((row1_en) ? ZMB_SRAM_ROW1_EN : 0u) | (((uint32_t)(row1) & 0x1FFu) << 11) | \
   ((col_en) ? ZMB_SRAM_COL_EN : 0u) | (((uint32_t)(col) & 0x3Fu) << 21))

#endif /* ZMB_SCAN_REPAIR_H */
