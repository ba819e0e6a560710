// =============================================================================
// header_check.c: scan and repair header checks against long division
// =============================================================================

#include <stdint.h>
#include <stdio.h>

// Included by path, so that the check needs no include option
#include "../../../sw/zmb_scan_repair.h"

static unsigned checks;
static unsigned failures;

static void expect(int condition, const char *what, uint32_t seen, uint32_t expected)
{
  checks++;
  if (!condition) {
    failures++;
    printf("FAIL %s: seen 0x%08lx, expected 0x%08lx\n", what, (unsigned long)seen,
           (unsigned long)expected);
  }
}

// -----------------------------------------------------------------------------
// Reference checks by polynomial division
// -----------------------------------------------------------------------------
// The first bit fed is the highest power of the message. The message times
// x^degree is divided by the generator, and the remainder is stored with its
// highest coefficient in the lowest check bit.
static uint32_t division_check(uint32_t message, unsigned message_bits, uint32_t generator,
                               unsigned degree)
{
  uint64_t dividend = 0u;
  uint32_t check = 0u;
  unsigned power;
  unsigned i;

  for (i = 0u; i < message_bits; i++) {
    if ((message >> i) & 1u) {
      dividend |= (uint64_t)1u << (message_bits - 1u - i + degree);
    }
  }
  for (power = message_bits + degree - 1u; power >= degree; power--) {
    if ((dividend >> power) & 1u) {
      dividend ^= (uint64_t)generator << (power - degree);
    }
  }
  for (i = 0u; i < degree; i++) {
    check |= (uint32_t)((dividend >> (degree - 1u - i)) & 1u) << i;
  }
  return check;
}

// x^6 + x + 1 and x^8 + x^2 + x + 1 with their leading terms
#define SN_GENERATOR  0x43u
#define SES_GENERATOR 0x107u

// CRC-16 of a bit string with the register preset to all ones, by division:
// the preset equals 16 ones added to the first 16 message bits.
static uint32_t division_crc16(const uint8_t *bits, unsigned count)
{
  uint32_t remainder = 0u;
  unsigned i;

  for (i = 0u; i < count + 16u; i++) {
    uint32_t bit = (i < count) ? bits[i] : 0u;
    if (i < 16u) bit ^= 1u;
    remainder = (remainder << 1) | bit;
    if (remainder & 0x10000u) remainder ^= 0x11021u;
  }
  return remainder;
}

// -----------------------------------------------------------------------------
// Scan network header
// -----------------------------------------------------------------------------
static void check_sn_headers(void)
{
  static const uint32_t fields[][3] = {
    {ZMB_SN_PKT_WRITE, 0u, 0u},       {ZMB_SN_PKT_READ, 5u, 1u},
    {ZMB_SN_PKT_SCAN, 63u, 0xFFFFu},  {ZMB_SN_PKT_CAPTURE, 62u, 3u},
    {ZMB_SN_PKT_UPDATE, 1u, 0x8000u}, {ZMB_SN_PKT_WRITE, 63u, 0x1234u},
    {15u, 63u, 0xFFFFu},              {0u, 0u, 0u},
  };
  unsigned n;
  uint32_t value;

  for (n = 0u; n < sizeof fields / sizeof fields[0]; n++) {
    uint32_t packed = ZMB_SN_HDR_FIELDS(fields[n][0], fields[n][1], fields[n][2]);
    uint32_t header = zmb_sn_header(fields[n][0], fields[n][1], fields[n][2]);
    uint32_t expected = division_check(packed, 26u, SN_GENERATOR, 6u);
    expect(ZMB_SN_HDR_CHECK(header) == expected, "packet header check", ZMB_SN_HDR_CHECK(header),
           expected);
    expect(ZMB_SN_HDR_TYPE(header) == fields[n][0], "packet type field", ZMB_SN_HDR_TYPE(header),
           fields[n][0]);
    expect(ZMB_SN_HDR_ADDR(header) == fields[n][1], "packet address field",
           ZMB_SN_HDR_ADDR(header), fields[n][1]);
    expect(ZMB_SN_HDR_COUNT(header) == fields[n][2], "packet count field",
           ZMB_SN_HDR_COUNT(header), fields[n][2]);
    expect(zmb_sn_header_ok(header), "packet header accepted", header, header);
  }

  // A spread of field values
  for (value = 1u; value < (1u << 26); value = value * 5u + 3u) {
    uint32_t expected = division_check(value, 26u, SN_GENERATOR, 6u);
    uint32_t seen = zmb_sn_header_check(value);
    expect(seen == expected, "packet header check of spread fields", seen, expected);
  }

  // Every single and double bit error of a header is caught
  for (n = 0u; n < 4u; n++) {
    uint32_t header = zmb_sn_header(n + 1u, 17u * n, 0x0F0Fu * n);
    unsigned missed = 0u;
    unsigned a;
    unsigned b;
    for (a = 0u; a < 32u; a++) {
      if (zmb_sn_header_ok(header ^ (1u << a))) missed++;
      for (b = a + 1u; b < 32u; b++) {
        if (zmb_sn_header_ok(header ^ (1u << a) ^ (1u << b))) missed++;
      }
    }
    expect(missed == 0u, "single and double bit errors missed", missed, 0u);
  }
}

// -----------------------------------------------------------------------------
// Fuse session header and CRC
// -----------------------------------------------------------------------------
static void check_sessions(void)
{
  static const uint32_t lengths[] = {0u, 9u, 18u, 864u, 999u, 0xFFFFu};
  static uint8_t bits[32u + 64u + 16u];
  unsigned n;
  unsigned i;

  for (n = 0u; n < sizeof lengths / sizeof lengths[0]; n++) {
    uint32_t header = zmb_ses_header(lengths[n]);
    uint32_t expected =
        division_check(header & ZMB_SES_HDR_FIELDS_MASK, 24u, SES_GENERATOR, 8u);
    expect(ZMB_SES_HDR_CHECK(header) == expected, "session header check",
           ZMB_SES_HDR_CHECK(header), expected);
    expect(ZMB_SES_HDR_MARKER(header) == ZMB_SES_MARKER, "session marker",
           ZMB_SES_HDR_MARKER(header), ZMB_SES_MARKER);
    expect(ZMB_SES_HDR_LENGTH(header) == lengths[n], "session length",
           ZMB_SES_HDR_LENGTH(header), lengths[n]);
  }

  // A session of 63 payload fuses: the CRC register ends at zero over it,
  // and the stored CRC equals the division result
  {
    uint32_t header = zmb_ses_header(63u);
    uint32_t crc = ZMB_SES_CRC_INIT;
    uint32_t expected;
    unsigned payload_end = 32u + 63u;

    for (i = 0u; i < 32u; i++) bits[i] = (uint8_t)((header >> i) & 1u);
    for (i = 32u; i < payload_end; i++) bits[i] = (uint8_t)((i * 7u / 3u) & 1u);
    for (i = 0u; i < payload_end; i++) crc = zmb_ses_crc_bit(crc, bits[i]);
    expected = division_crc16(bits, payload_end);
    expect(crc == expected, "session CRC", crc, expected);
    for (i = 0u; i < 16u; i++) bits[payload_end + i] = (uint8_t)((crc >> (15u - i)) & 1u);

    crc = ZMB_SES_CRC_INIT;
    for (i = 0u; i < payload_end + 16u; i++) crc = zmb_ses_crc_bit(crc, bits[i]);
    expect(crc == 0u, "CRC register over a whole session", crc, 0u);
    expect(ZMB_SES_FUSES(63u) == payload_end + 16u, "session fuses", ZMB_SES_FUSES(63u),
           payload_end + 16u);
  }
}

// -----------------------------------------------------------------------------
// Field builders
// -----------------------------------------------------------------------------
static void check_fields(void)
{
  uint32_t repair = ZMB_SRAM_REPAIR_VALUE(1, 0x1FFu, 0, 0x0A5u, 1, 0x2Au);
  uint32_t command = ZMB_RC_CMD_VALUE(ZMB_RC_CMD_READ_FUSE, 1, 0x003Fu);
  uint32_t slot = ZMB_SN_SLOT_VALUE(3u, 12u, 4u);

  expect(repair == (1u | (0x1FFu << 1) | (0x0A5u << 11) | (1u << 20) | (0x2Au << 21)),
         "SRAM repair value", repair, 0u);
  expect(ZMB_SRAM_ROW1(repair) == 0x0A5u && ZMB_SRAM_COL(repair) == 0x2Au, "SRAM repair fields",
         repair, 0u);
  expect(command == 0x003F0013u, "READ_FUSE command", command, 0x003F0013u);
  expect(ZMB_SN_SLOT_CHAINS(slot) == 4u && ZMB_SN_SLOT_LANE(slot) == 12u, "SLOT fields", slot,
         0u);
  expect(ZMB_SN_ADDR_WORD(0x0105u, 1) == 0x00010105u, "address word",
         ZMB_SN_ADDR_WORD(0x0105u, 1), 0x00010105u);
  expect(ZMB_SN_ACCESS_WORDS(3u, 8u) == 16u, "READ payload words", ZMB_SN_ACCESS_WORDS(3u, 8u),
         16u);
  expect(ZMB_RC_ADDR(ZMB_RC_MAX_PULSES) == 0x010Au, "controller register address",
         ZMB_RC_ADDR(ZMB_RC_MAX_PULSES), 0x010Au);
  expect(ZMB_TOKEN_RUN_OF(256u) == 0x1FFu, "run token of 256 zeros", ZMB_TOKEN_RUN_OF(256u),
         0x1FFu);
  expect(ZMB_FUSE_WORD(2047u) == 63u && ZMB_FUSE_BIT(2047u) == 31u, "fuse word and bit",
         ZMB_FUSE_WORD(2047u), 63u);
}

int main(void)
{
  check_sn_headers();
  check_sessions();
  check_fields();
  if (failures != 0u || checks == 0u) {
    printf("TEST FAILED: %u of %u checks\n", failures, checks);
    return 1;
  }
  printf("TEST PASSED (%u checks)\n", checks);
  return 0;
}
