// =============================================================================
// tb_driver.c: register and system port driver on the headers, via DPI-C
// =============================================================================

// ucontext is an XSI interface, hidden by -std=c99 unless asked for
#define _XOPEN_SOURCE 700

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <ucontext.h>

// Included by path, so that every simulator finds the headers without an
// include option of its own
#include "../../sw/zmb_regs.h"
#include "../../sw/zmb_sys.h"

// -----------------------------------------------------------------------------
// Entry points called by the testbench
// -----------------------------------------------------------------------------
#ifdef __cplusplus
extern "C" {
#endif
void tb_driver_set(const char *name, int value);
void tb_driver_start(int job);
int  tb_driver_step(int rdata, int slverr, int *offset, int *value, const char **name,
                    const char **text);
#ifdef __cplusplus
}
#endif

// Request kinds, in the same order as the testbench's
enum {
  REQUEST_DONE, REQUEST_WRITE, REQUEST_READ, REQUEST_WAIT, REQUEST_REPORT, REQUEST_TEXT,
  REQUEST_SYSTEM
};

// Jobs
enum { JOB_CONSTANTS, JOB_RESET, JOB_ELEMENT, JOB_SYSTEM };

// -----------------------------------------------------------------------------
// Job parameters, set by name
// -----------------------------------------------------------------------------
enum {
  PARAM_START_ADDR, PARAM_SIZE, PARAM_MACRO, PARAM_HALT, PARAM_SPARE_LO, PARAM_SPARE_HI,
  PARAM_PROG_WIDTH, PARAM_SOFT_WIDTH, PARAM_ERASE_WIDTH, PARAM_ERASE_PRESCALE, PARAM_PROG_MAX,
  PARAM_ERASE_MAX, PARAM_SOFT_MAX, PARAM_DOWN, PARAM_OPS, PARAM_OP0, PARAM_OP1, PARAM_OP2,
  PARAM_OP3, PARAM_BACKGROUND, PARAM_INVERT, PARAM_COUNT_MODE, PARAM_COLUMN_FAST,
  PARAM_MASS_ERASE, PARAM_ELEM_ID, PARAM_POLL_GAP, PARAM_POLL_LIMIT, PARAM_ERASE_ELEMENT,
  PARAM_PROGRAM_ELEMENT, PARAM_READ_ELEMENT, PARAM_SKIPPED_ELEMENT, PARAM_WRAPPERS, PARAM_COUNT
};

static const char *const param_names[PARAM_COUNT] = {
  "start_addr", "size", "macro", "halt", "spare_lo", "spare_hi",
  "prog_width", "soft_width", "erase_width", "erase_prescale", "prog_max",
  "erase_max", "soft_max", "down", "ops", "op0", "op1", "op2",
  "op3", "background", "invert", "count_mode", "column_fast",
  "mass_erase", "elem_id", "poll_gap", "poll_limit", "erase_element",
  "program_element", "read_element", "skipped_element", "wrappers"
};

static uint32_t param[PARAM_COUNT];
static int      param_unknown;

// -----------------------------------------------------------------------------
// Coroutine between the testbench and the driver
// -----------------------------------------------------------------------------
// The driver runs on a stack of its own. Each bus access hands control back to
// the testbench, which performs it on the APB and resumes the driver with the
// read data, so the driver reads like code on the CPU.
static ucontext_t  bench_context;
static ucontext_t  driver_context;
static char        driver_stack[256 * 1024];
static int         job_kind;
static int         job_running;

static int         request_kind;
static uint32_t    request_offset;
static uint32_t    request_value;
static char        request_name[64];
static const char *request_text;
static uint32_t    response_rdata;
static int         response_slverr;
static uint32_t    bus_errors;

static uint32_t request(int kind, uint32_t offset, uint32_t value, const char *name,
                        const char *text)
{
  request_kind   = kind;
  request_offset = offset;
  request_value  = value;
  request_text   = text;
  snprintf(request_name, sizeof request_name, "%s", name);
  swapcontext(&driver_context, &bench_context);
  return response_rdata;
}

static uint32_t reg_read(uint32_t offset)
{
  return request(REQUEST_READ, offset, 0u, "", "");
}

static void reg_write(uint32_t offset, uint32_t value)
{
  (void)request(REQUEST_WRITE, offset, value, "", "");
  if (response_slverr != 0) {
    bus_errors++;
  }
}

static void wait_cycles(uint32_t cycles)
{
  (void)request(REQUEST_WAIT, 0u, cycles, "", "");
}

static void report(const char *name, uint32_t value)
{
  (void)request(REQUEST_REPORT, 0u, value, name, "");
}

static void report_indexed(const char *prefix, int index, const char *field, uint32_t value)
{
  char name[64];
  snprintf(name, sizeof name, "%s%d.%s", prefix, index, field);
  report(name, value);
}

static void report_text(const char *name, const char *text)
{
  (void)request(REQUEST_TEXT, 0u, 0u, name, text);
}

// -----------------------------------------------------------------------------
// Names of the codes
// -----------------------------------------------------------------------------
static const char *end_name(uint32_t code)
{
  switch (code) {
    case ZMB_END_OK:               return "END_OK";
    case ZMB_END_RESERVED_OP:      return "END_RESERVED_OP";
    case ZMB_END_ERASE_MIXED:      return "END_ERASE_MIXED";
    case ZMB_END_BACKGROUND_RANGE: return "END_BACKGROUND_RANGE";
    case ZMB_END_BAD_MACRO:        return "END_BAD_MACRO";
    case ZMB_END_BAD_RANGE:        return "END_BAD_RANGE";
    case ZMB_END_NOT_SPARE:        return "END_NOT_SPARE";
    case ZMB_END_ZERO_TO_ONE:      return "END_ZERO_TO_ONE";
    case ZMB_END_ABORTED:          return "END_ABORTED";
    case ZMB_END_TIMEOUT:          return "END_TIMEOUT";
    default:                       return "unknown";
  }
}

static const char *fail_name(uint32_t type)
{
  switch (type) {
    case ZMB_FAIL_READ:                return "FAIL_READ";
    case ZMB_FAIL_PROGRAM:             return "FAIL_PROGRAM";
    case ZMB_FAIL_ERASE:               return "FAIL_ERASE";
    case ZMB_FAIL_OVER_ERASE:          return "FAIL_OVER_ERASE";
    case ZMB_FAIL_OVER_ERASE_REPAIRED: return "FAIL_OVER_ERASE_REPAIRED";
    case ZMB_FAIL_TIMEOUT:             return "FAIL_TIMEOUT";
    default:                           return "unknown";
  }
}

// -----------------------------------------------------------------------------
// Driver
// -----------------------------------------------------------------------------
typedef struct {
  uint32_t word;
  uint32_t macro;
  uint32_t op_index;
  uint32_t fail_type;
  uint32_t pulses;
  uint32_t elem_id;
  uint32_t data[3];
  uint32_t expected[3];
} fail_record;

static void report_record(const char *prefix, int index, const fail_record *record, int with_expected)
{
  char text_name[64];
  report_indexed(prefix, index, "word", record->word);
  report_indexed(prefix, index, "macro", record->macro);
  report_indexed(prefix, index, "op_index", record->op_index);
  report_indexed(prefix, index, "fail_type", record->fail_type);
  report_indexed(prefix, index, "pulses", record->pulses);
  report_indexed(prefix, index, "elem_id", record->elem_id);
  report_indexed(prefix, index, "data0", record->data[0]);
  report_indexed(prefix, index, "data1", record->data[1]);
  report_indexed(prefix, index, "data2", record->data[2]);
  if (with_expected) {
    report_indexed(prefix, index, "exp0", record->expected[0]);
    report_indexed(prefix, index, "exp1", record->expected[1]);
    report_indexed(prefix, index, "exp2", record->expected[2]);
  }
  snprintf(text_name, sizeof text_name, "%s%d.fail_name", prefix, index);
  report_text(text_name, fail_name(record->fail_type));
}

static void decode_address(uint32_t address_word, uint32_t data2, fail_record *record)
{
  record->word      = ZMB_ERR_ADDR_WORD(address_word);
  record->macro     = ZMB_ERR_ADDR_MACRO(address_word);
  record->op_index  = ZMB_ERR_ADDR_OP_INDEX(address_word);
  record->fail_type = ZMB_ERR_ADDR_FAIL_TYPE(address_word);
  record->pulses    = ZMB_ERR_ADDR_PULSES(address_word);
  record->elem_id   = ZMB_ERR_DATA2_ELEM_ID(data2);
}

// ERR_ADDR first: its read takes the snapshot that the data words return
static int read_err(fail_record *record)
{
  uint32_t address_word = reg_read(ZMB_ERR_ADDR);
  uint32_t data2;
  record->data[0] = reg_read(ZMB_ERR_DATA0);
  record->data[1] = reg_read(ZMB_ERR_DATA1);
  data2           = reg_read(ZMB_ERR_DATA2);
  record->data[2] = ZMB_ERR_DATA2_HIGH(data2);
  decode_address(address_word, data2, record);
  record->expected[0] = record->expected[1] = record->expected[2] = 0u;
  return (address_word & ZMB_ERR_ADDR_VALID) != 0u;
}

static int read_log_head(fail_record *record)
{
  uint32_t address_word = reg_read(ZMB_LOG_ADDR);
  uint32_t data2;
  if ((address_word & ZMB_LOG_ADDR_NOT_EMPTY) == 0u) {
    return 0;
  }
  record->data[0]     = reg_read(ZMB_LOG_DATA0);
  record->data[1]     = reg_read(ZMB_LOG_DATA1);
  data2               = reg_read(ZMB_LOG_DATA2);
  record->data[2]     = ZMB_ERR_DATA2_HIGH(data2);
  record->expected[0] = reg_read(ZMB_LOG_EXP0);
  record->expected[1] = reg_read(ZMB_LOG_EXP1);
  record->expected[2] = ZMB_LOG_EXP2_HIGH(reg_read(ZMB_LOG_EXP2));
  decode_address(address_word, data2, record);
  return 1;
}

static void report_status(const char *prefix, uint32_t status)
{
  char name[64];
  static const struct {
    const char *field;
    uint32_t    bit;
  } flags[] = {
    {"finish", ZMB_STATUS_FINISH},   {"error", ZMB_STATUS_ERROR},
    {"halted", ZMB_STATUS_HALTED},   {"busy", ZMB_STATUS_BUSY},
    {"refused", ZMB_STATUS_REFUSED}, {"aborted", ZMB_STATUS_ABORTED},
    {"timeout", ZMB_STATUS_TIMEOUT}, {"saturated", ZMB_STATUS_SATURATED}
  };
  size_t i;
  for (i = 0; i < sizeof flags / sizeof flags[0]; i++) {
    snprintf(name, sizeof name, "%s.%s", prefix, flags[i].field);
    report(name, (status & flags[i].bit) != 0u);
  }
  snprintf(name, sizeof name, "%s.end_code", prefix);
  report(name, ZMB_STATUS_END_CODE(status));
  snprintf(name, sizeof name, "%s.log_count", prefix);
  report(name, ZMB_STATUS_LOG_COUNT(status));
  snprintf(name, sizeof name, "%s.end_name", prefix);
  report_text(name, end_name(ZMB_STATUS_END_CODE(status)));
}

static uint32_t compose_element(void)
{
  uint32_t element = ZMB_ELEM_OP_COUNT(param[PARAM_OPS])
                   | ZMB_ELEM_OP(0, param[PARAM_OP0]) | ZMB_ELEM_OP(1, param[PARAM_OP1])
                   | ZMB_ELEM_OP(2, param[PARAM_OP2]) | ZMB_ELEM_OP(3, param[PARAM_OP3])
                   | ZMB_ELEM_BACKGROUND(param[PARAM_BACKGROUND])
                   | ZMB_ELEM_COUNT_MODE(param[PARAM_COUNT_MODE])
                   | ZMB_ELEM_ID(param[PARAM_ELEM_ID]);
  if (param[PARAM_DOWN] != 0u) {
    element |= ZMB_ELEM_DOWN;
  }
  if (param[PARAM_INVERT] != 0u) {
    element |= ZMB_ELEM_INVERT;
  }
  if (param[PARAM_COLUMN_FAST] != 0u) {
    element |= ZMB_ELEM_COLUMN_FAST;
  }
  if (param[PARAM_MASS_ERASE] != 0u) {
    element |= ZMB_ELEM_MASS_ERASE;
  }
  return element;
}

static void run_element(void)
{
  uint32_t   info;
  uint32_t   macro   = param[PARAM_MACRO];
  uint32_t   element = compose_element();
  uint32_t   status;
  uint32_t   overflow;
  uint32_t   polls   = 0u;
  uint32_t   bin;
  int        halts   = 0;
  int        records = 0;
  fail_record record;

  // Geometry and version
  info = reg_read(ZMB_INFO);
  report("info.n_macros", ZMB_INFO_N_MACROS(info));
  report("info.sector_bits", ZMB_INFO_SECTOR_BITS(info));
  report("info.row_bits", ZMB_INFO_ROW_BITS(info));
  report("info.col_bits", ZMB_INFO_COL_BITS(info));
  report("info.version", ZMB_INFO_VERSION(info));

  // Range, macro, mode, pulses and spare map
  reg_write(ZMB_START_ADDR, param[PARAM_START_ADDR] & ZMB_START_ADDR_MASK);
  reg_write(ZMB_SIZE, param[PARAM_SIZE] & ZMB_SIZE_MASK);
  reg_write(ZMB_MACRO, macro & ZMB_MACRO_MASK);
  reg_write(ZMB_MODE, param[PARAM_HALT] != 0u ? ZMB_MODE_HALT : 0u);
  reg_write(ZMB_PROG_WIDTH, param[PARAM_PROG_WIDTH] & ZMB_WIDTH_MASK);
  reg_write(ZMB_SOFT_WIDTH, param[PARAM_SOFT_WIDTH] & ZMB_WIDTH_MASK);
  reg_write(ZMB_ERASE_WIDTH, param[PARAM_ERASE_WIDTH] & ZMB_WIDTH_MASK);
  reg_write(ZMB_ERASE_PRESCALE, param[PARAM_ERASE_PRESCALE] & ZMB_WIDTH_MASK);
  reg_write(ZMB_MAX_PULSES, ZMB_MAX_PULSES_VALUE(param[PARAM_PROG_MAX], param[PARAM_ERASE_MAX],
                                                 param[PARAM_SOFT_MAX]));
  if (macro < ZMB_INFO_N_MACROS(info)) {
    reg_write(ZMB_SPARE_LO(macro), param[PARAM_SPARE_LO]);
    reg_write(ZMB_SPARE_HI(macro), param[PARAM_SPARE_HI]);
  }
  report("max_pulses.prog", ZMB_MAX_PROG(reg_read(ZMB_MAX_PULSES)));
  report("max_pulses.erase", ZMB_MAX_ERASE(reg_read(ZMB_MAX_PULSES)));
  report("max_pulses.soft", ZMB_MAX_SOFT(reg_read(ZMB_MAX_PULSES)));

  // Start
  reg_write(ZMB_ELEMENT_STAGE, element);
  reg_write(ZMB_COMMAND, ZMB_COMMAND_NEW);

  // Poll for finish, reading the fail and continuing at each halt
  for (;;) {
    status = reg_read(ZMB_STATUS);
    if ((status & ZMB_STATUS_FINISH) != 0u) {
      break;
    }
    if ((status & ZMB_STATUS_HALTED) != 0u) {
      report_indexed("halt", halts, "valid", (uint32_t)read_err(&record));
      report_record("halt", halts, &record, 0);
      report("halt", (uint32_t)halts);
      reg_write(ZMB_CONTROL, ZMB_CONTROL_CONTINUE);
      halts++;
      continue;
    }
    if (++polls > param[PARAM_POLL_LIMIT]) {
      report("poll_limit", polls);
      break;
    }
    wait_cycles(param[PARAM_POLL_GAP]);
  }
  report("halts", (uint32_t)halts);

  // Results
  report("element", reg_read(ZMB_ELEMENT));
  report_status("status", status);

  report("err.valid", (uint32_t)read_err(&record));
  report_record("err", 0, &record, 0);

  overflow = reg_read(ZMB_OVERFLOW);
  report("overflow.count", ZMB_OVERFLOW_COUNT(overflow));
  report("overflow.saturated", (overflow & ZMB_OVERFLOW_SATURATED) != 0u);

  while (records <= (int)ZMB_LOG_DEPTH && read_log_head(&record)) {
    report_record("log", records, &record, 1);
    reg_write(ZMB_CONTROL, ZMB_CONTROL_LOG_POP);
    records++;
  }
  report("log.records", (uint32_t)records);

  for (bin = 0u; bin < ZMB_HIST_BINS; bin++) {
    report_indexed("hist", (int)bin, "count", ZMB_HIST_COUNT(reg_read(ZMB_HIST(bin))));
  }

  // Clear for the next element
  reg_write(ZMB_CONTROL, ZMB_CONTROL_LOG_CLEAR | ZMB_CONTROL_HIST_CLEAR);
  report("cleared.log_count", ZMB_STATUS_LOG_COUNT(reg_read(ZMB_STATUS)));
  report("cleared.err_valid", (reg_read(ZMB_ERR_ADDR) & ZMB_ERR_ADDR_VALID) != 0u);
  report("cleared.overflow", reg_read(ZMB_OVERFLOW));
  report("cleared.log_addr", reg_read(ZMB_LOG_ADDR));
  for (bin = 0u; bin < ZMB_HIST_BINS; bin++) {
    report_indexed("cleared", (int)bin, "hist", reg_read(ZMB_HIST(bin)));
  }
}

// -----------------------------------------------------------------------------
// System port program of the dedicated variant
// -----------------------------------------------------------------------------
// One command on the system port. The testbench returns the response data and
// its error flag.
static uint32_t system_command(uint32_t command, uint32_t wrapper, uint32_t address,
                               uint32_t data, int *refused)
{
  uint32_t rdata = request(REQUEST_SYSTEM, command | (wrapper << 4) | (address << 8), data,
                           "", "");
  *refused = response_slverr;
  return rdata;
}

static uint32_t system_ok(uint32_t command, uint32_t wrapper, uint32_t address, uint32_t data)
{
  int      refused;
  uint32_t rdata = system_command(command, wrapper, address, data, &refused);
  if (refused != 0) {
    bus_errors++;
  }
  return rdata;
}

static void run_program(void)
{
  uint32_t words[ZMB_SYS_RAM_WORDS];
  uint32_t count = 0u;
  uint32_t loop_target;
  uint32_t skip_branch;
  uint32_t wrappers = param[PARAM_WRAPPERS];
  uint32_t all      = (1u << wrappers) - 1u;
  uint32_t wrapper;
  uint32_t status;
  uint32_t polls = 0u;
  uint32_t word;
  int      refused;
  char     name[64];

  // Spare maps, written and read back
  for (wrapper = 0u; wrapper < wrappers; wrapper++) {
    system_ok(ZMB_SYS_WRITE_SPARE, wrapper, ZMB_SYS_SPARE_LO, param[PARAM_SPARE_LO]);
    system_ok(ZMB_SYS_WRITE_SPARE, wrapper, ZMB_SYS_SPARE_HI, param[PARAM_SPARE_HI]);
    report_indexed("spare", (int)wrapper, "lo",
                   system_ok(ZMB_SYS_READ_SPARE, wrapper, ZMB_SYS_SPARE_LO, 0u));
    report_indexed("spare", (int)wrapper, "hi",
                   system_ok(ZMB_SYS_READ_SPARE, wrapper, ZMB_SYS_SPARE_HI, 0u));
  }

  // Settings of every wrapper
  words[count++] = ZMB_INSTR_SELECT(all);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_START_ADDR, 0u);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_SIZE, param[PARAM_SIZE]);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_MACRO, 0u);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_MODE, 0u);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_PROG_WIDTH, param[PARAM_PROG_WIDTH]);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_SOFT_WIDTH, param[PARAM_SOFT_WIDTH]);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_ERASE_WIDTH, param[PARAM_ERASE_WIDTH]);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_ERASE_PRESCALE, param[PARAM_ERASE_PRESCALE]);
  words[count++] = ZMB_INSTR_WRITE_REG(ZMB_MAX_PULSES,
                                       ZMB_MAX_PULSES_VALUE(param[PARAM_PROG_MAX],
                                                            param[PARAM_ERASE_MAX],
                                                            param[PARAM_SOFT_MAX]));

  // Erase all, program the even wrappers, read ones twice on all
  words[count++] = ZMB_INSTR_ELEMENT;
  words[count++] = param[PARAM_ERASE_ELEMENT];
  words[count++] = ZMB_INSTR_SELECT(all & 0x5u);
  words[count++] = ZMB_INSTR_ELEMENT;
  words[count++] = param[PARAM_PROGRAM_ELEMENT];
  words[count++] = ZMB_INSTR_SELECT(all);
  words[count++] = ZMB_INSTR_LOAD_COUNT(1u);
  loop_target    = count;
  words[count++] = ZMB_INSTR_ELEMENT;
  words[count++] = param[PARAM_READ_ELEMENT];
  words[count++] = ZMB_INSTR_LOOP(loop_target);
  skip_branch    = count++;

  // Left out by the branch when a read failed
  words[count++] = ZMB_INSTR_ELEMENT;
  words[count++] = param[PARAM_SKIPPED_ELEMENT];
  words[skip_branch] = ZMB_INSTR_BRANCH_FAIL(count);
  words[count++] = ZMB_INSTR_END;
  while (count < ZMB_SYS_RAM_WORDS) {
    words[count] = ZMB_INSTR_END;
    count++;
  }

  for (word = 0u; word < ZMB_SYS_RAM_WORDS; word++) {
    system_ok(ZMB_SYS_LOAD_RAM, 0u, ZMB_SYS_RAM_ADDR(word), words[word]);
  }
  system_ok(ZMB_SYS_START, 0u, ZMB_SYS_START_RAM, 0u);

  // Poll for the end
  for (;;) {
    status = system_ok(ZMB_SYS_STATUS, 0u, 0u, 0u);
    if ((status & (ZMB_SYS_DONE | ZMB_SYS_HALTED)) != 0u) {
      break;
    }
    if (++polls > param[PARAM_POLL_LIMIT]) {
      report("poll_limit", polls);
      break;
    }
    wait_cycles(param[PARAM_POLL_GAP]);
  }
  report("sys.busy", (status & ZMB_SYS_BUSY) != 0u);
  report("sys.done", (status & ZMB_SYS_DONE) != 0u);
  report("sys.fail", (status & ZMB_SYS_FAIL) != 0u);
  report("sys.halted", (status & ZMB_SYS_HALTED) != 0u);
  report("sys.halted_lines", ZMB_SYS_HALTED_LINES(status));
  report("sys.incomplete", ZMB_SYS_INCOMPLETE(status));
  report("sys.error_lines", ZMB_SYS_ERROR_LINES(status));

  // Each wrapper through the system port, then its log cleared
  for (wrapper = 0u; wrapper < wrappers; wrapper++) {
    status = system_ok(ZMB_SYS_WRAPPER_READ, wrapper, ZMB_SYS_REG_ADDR(ZMB_STATUS), 0u);
    snprintf(name, sizeof name, "wrapper%u", (unsigned)wrapper);
    report_status(name, status);
    report_indexed("wrapper", (int)wrapper, "element",
                   system_ok(ZMB_SYS_WRAPPER_READ, wrapper, ZMB_SYS_REG_ADDR(ZMB_ELEMENT), 0u));
    word = system_ok(ZMB_SYS_WRAPPER_READ, wrapper, ZMB_SYS_REG_ADDR(ZMB_ERR_ADDR), 0u);
    report_indexed("wrapper", (int)wrapper, "err_valid", (word & ZMB_ERR_ADDR_VALID) != 0u);
    report_indexed("wrapper", (int)wrapper, "err_word", ZMB_ERR_ADDR_WORD(word));
    report_indexed("wrapper", (int)wrapper, "err_macro", ZMB_ERR_ADDR_MACRO(word));
    report_indexed("wrapper", (int)wrapper, "err_fail_type", ZMB_ERR_ADDR_FAIL_TYPE(word));
    system_ok(ZMB_SYS_WRAPPER_CONTROL, wrapper, 0u,
              ZMB_CONTROL_LOG_CLEAR | ZMB_CONTROL_HIST_CLEAR);
    report_indexed("wrapper", (int)wrapper, "cleared_log_addr",
                   system_ok(ZMB_SYS_WRAPPER_READ, wrapper, ZMB_SYS_REG_ADDR(ZMB_LOG_ADDR), 0u));
  }

  // Codes above LINK_RESET are refused
  (void)system_command(ZMB_SYS_LINK_RESET + 1u, 0u, 0u, 0u, &refused);
  report("sys.reserved_refused", (uint32_t)refused);
}

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
static void check_reset(void)
{
  static const struct {
    const char *name;
    uint32_t    offset;
    uint32_t    value;
  } registers[] = {
    {"START_ADDR", ZMB_START_ADDR, ZMB_START_ADDR_RESET},
    {"SIZE", ZMB_SIZE, ZMB_SIZE_RESET},
    {"MACRO", ZMB_MACRO, ZMB_MACRO_RESET},
    {"MODE", ZMB_MODE, ZMB_MODE_RESET},
    {"PROG_WIDTH", ZMB_PROG_WIDTH, ZMB_PROG_WIDTH_RESET},
    {"SOFT_WIDTH", ZMB_SOFT_WIDTH, ZMB_SOFT_WIDTH_RESET},
    {"ERASE_WIDTH", ZMB_ERASE_WIDTH, ZMB_ERASE_WIDTH_RESET},
    {"ERASE_PRESCALE", ZMB_ERASE_PRESCALE, ZMB_ERASE_PRESCALE_RESET},
    {"MAX_PULSES", ZMB_MAX_PULSES, ZMB_MAX_PULSES_RESET},
    {"CONTROL", ZMB_CONTROL, 0u},
    {"STATUS", ZMB_STATUS, 0u},
    {"OVERFLOW", ZMB_OVERFLOW, 0u},
    {"LOG_ADDR", ZMB_LOG_ADDR, 0u},
    {"ELEMENT_STAGE", ZMB_ELEMENT_STAGE, 0u},
    {"COMMAND", ZMB_COMMAND, 0u},
    {"IRQ_ENABLE", ZMB_IRQ_ENABLE, 0u}
  };
  char     name[64];
  uint32_t mismatches = 0u;
  uint32_t macros     = ZMB_INFO_N_MACROS(reg_read(ZMB_INFO));
  uint32_t macro;
  uint32_t value;
  size_t   i;

  for (i = 0; i < sizeof registers / sizeof registers[0]; i++) {
    value = reg_read(registers[i].offset);
    snprintf(name, sizeof name, "reset.%s", registers[i].name);
    report(name, value);
    mismatches += value != registers[i].value;
  }
  for (macro = 0u; macro < macros; macro++) {
    value = reg_read(ZMB_SPARE_LO(macro)) | reg_read(ZMB_SPARE_HI(macro));
    snprintf(name, sizeof name, "reset.SPARE(%u)", (unsigned)macro);
    report(name, value);
    mismatches += value != 0u;
  }
  report("reset.mismatches", mismatches);
}

// -----------------------------------------------------------------------------
// Constants of both headers
// -----------------------------------------------------------------------------
// Each field macro is reported as the mask of register bits it reads or
// writes, with the value it gives for that mask, so that a position and a
// width are both checked.
static uint32_t read_mask(uint32_t (*extract)(uint32_t))
{
  uint32_t mask = 0u;
  unsigned bit;
  for (bit = 0u; bit < 32u; bit++) {
    if (extract(1u << bit) != 0u) {
      mask |= 1u << bit;
    }
  }
  return mask;
}

#define EXTRACTOR(macro) \
  static uint32_t extract_##macro(uint32_t word) { return macro(word); }

EXTRACTOR(ZMB_MAX_PROG)
EXTRACTOR(ZMB_MAX_ERASE)
EXTRACTOR(ZMB_MAX_SOFT)
EXTRACTOR(ZMB_STATUS_END_CODE)
EXTRACTOR(ZMB_STATUS_LOG_COUNT)
EXTRACTOR(ZMB_ERR_ADDR_WORD)
EXTRACTOR(ZMB_ERR_ADDR_MACRO)
EXTRACTOR(ZMB_ERR_ADDR_OP_INDEX)
EXTRACTOR(ZMB_ERR_ADDR_FAIL_TYPE)
EXTRACTOR(ZMB_ERR_ADDR_PULSES)
EXTRACTOR(ZMB_ERR_DATA2_HIGH)
EXTRACTOR(ZMB_ERR_DATA2_ELEM_ID)
EXTRACTOR(ZMB_LOG_EXP2_HIGH)
EXTRACTOR(ZMB_OVERFLOW_COUNT)
EXTRACTOR(ZMB_HIST_COUNT)
EXTRACTOR(ZMB_INFO_N_MACROS)
EXTRACTOR(ZMB_INFO_SECTOR_BITS)
EXTRACTOR(ZMB_INFO_ROW_BITS)
EXTRACTOR(ZMB_INFO_COL_BITS)
EXTRACTOR(ZMB_INFO_VERSION)
EXTRACTOR(ZMB_SYS_HALTED_LINES)
EXTRACTOR(ZMB_SYS_INCOMPLETE)
EXTRACTOR(ZMB_SYS_ERROR_LINES)
EXTRACTOR(ZMB_INSTR_OPCODE)

static void report_extractor(const char *name, uint32_t (*extract)(uint32_t))
{
  char field[64];
  uint32_t mask = read_mask(extract);
  snprintf(field, sizeof field, "%s.mask", name);
  report(field, mask);
  snprintf(field, sizeof field, "%s.value", name);
  report(field, extract(mask));
}

#define CONSTANT(name)  report(#name, (uint32_t)(name))
#define FIELD(name)     report_extractor(#name, extract_##name)

static void report_constants(void)
{
  uint32_t index;
  char     name[64];

  // Offsets
  CONSTANT(ZMB_START_ADDR);
  CONSTANT(ZMB_SIZE);
  CONSTANT(ZMB_MACRO);
  CONSTANT(ZMB_MODE);
  CONSTANT(ZMB_PROG_WIDTH);
  CONSTANT(ZMB_SOFT_WIDTH);
  CONSTANT(ZMB_ERASE_WIDTH);
  CONSTANT(ZMB_ERASE_PRESCALE);
  CONSTANT(ZMB_MAX_PULSES);
  CONSTANT(ZMB_ELEMENT);
  CONSTANT(ZMB_CONTROL);
  CONSTANT(ZMB_STATUS);
  CONSTANT(ZMB_ERR_ADDR);
  CONSTANT(ZMB_ERR_DATA0);
  CONSTANT(ZMB_ERR_DATA1);
  CONSTANT(ZMB_ERR_DATA2);
  CONSTANT(ZMB_OVERFLOW);
  CONSTANT(ZMB_LOG_ADDR);
  CONSTANT(ZMB_LOG_DATA0);
  CONSTANT(ZMB_LOG_DATA1);
  CONSTANT(ZMB_LOG_DATA2);
  CONSTANT(ZMB_LOG_EXP0);
  CONSTANT(ZMB_LOG_EXP1);
  CONSTANT(ZMB_LOG_EXP2);
  CONSTANT(ZMB_ELEMENT_STAGE);
  CONSTANT(ZMB_COMMAND);
  CONSTANT(ZMB_IRQ_ENABLE);
  CONSTANT(ZMB_INFO);
  CONSTANT(ZMB_APB_SPAN);
  for (index = 0u; index < ZMB_HIST_BINS; index++) {
    snprintf(name, sizeof name, "ZMB_HIST(%u)", (unsigned)index);
    report(name, ZMB_HIST(index));
  }
  for (index = 0u; index < 4u; index++) {
    snprintf(name, sizeof name, "ZMB_SPARE_LO(%u)", (unsigned)index);
    report(name, ZMB_SPARE_LO(index));
    snprintf(name, sizeof name, "ZMB_SPARE_HI(%u)", (unsigned)index);
    report(name, ZMB_SPARE_HI(index));
  }
  CONSTANT(ZMB_WORD_INDEX(ZMB_HIST(15)));

  // Configuration
  CONSTANT(ZMB_START_ADDR_MASK);
  CONSTANT(ZMB_SIZE_MASK);
  CONSTANT(ZMB_MACRO_MASK);
  CONSTANT(ZMB_MODE_HALT);
  CONSTANT(ZMB_WIDTH_MASK);
  CONSTANT(ZMB_MAX_PULSES_VALUE(0xF, 0, 0));
  CONSTANT(ZMB_MAX_PULSES_VALUE(0, 0xF, 0));
  CONSTANT(ZMB_MAX_PULSES_VALUE(0, 0, 0xF));
  FIELD(ZMB_MAX_PROG);
  FIELD(ZMB_MAX_ERASE);
  FIELD(ZMB_MAX_SOFT);
  CONSTANT(ZMB_START_ADDR_RESET);
  CONSTANT(ZMB_SIZE_RESET);
  CONSTANT(ZMB_MACRO_RESET);
  CONSTANT(ZMB_MODE_RESET);
  CONSTANT(ZMB_PROG_WIDTH_RESET);
  CONSTANT(ZMB_SOFT_WIDTH_RESET);
  CONSTANT(ZMB_ERASE_WIDTH_RESET);
  CONSTANT(ZMB_ERASE_PRESCALE_RESET);
  CONSTANT(ZMB_MAX_PULSES_RESET);

  // CONTROL and STATUS
  CONSTANT(ZMB_CONTROL_CONTINUE);
  CONSTANT(ZMB_CONTROL_ABORT);
  CONSTANT(ZMB_CONTROL_LOG_POP);
  CONSTANT(ZMB_CONTROL_LOG_CLEAR);
  CONSTANT(ZMB_CONTROL_HIST_CLEAR);
  CONSTANT(ZMB_CONTROL_CLEAR_REFUSED);
  CONSTANT(ZMB_STATUS_FINISH);
  CONSTANT(ZMB_STATUS_ERROR);
  CONSTANT(ZMB_STATUS_HALTED);
  CONSTANT(ZMB_STATUS_BUSY);
  CONSTANT(ZMB_STATUS_REFUSED);
  CONSTANT(ZMB_STATUS_ABORTED);
  CONSTANT(ZMB_STATUS_TIMEOUT);
  CONSTANT(ZMB_STATUS_SATURATED);
  FIELD(ZMB_STATUS_END_CODE);
  FIELD(ZMB_STATUS_LOG_COUNT);

  // Fail records
  FIELD(ZMB_ERR_ADDR_WORD);
  FIELD(ZMB_ERR_ADDR_MACRO);
  FIELD(ZMB_ERR_ADDR_OP_INDEX);
  FIELD(ZMB_ERR_ADDR_FAIL_TYPE);
  FIELD(ZMB_ERR_ADDR_PULSES);
  CONSTANT(ZMB_ERR_ADDR_VALID);
  CONSTANT(ZMB_LOG_ADDR_NOT_EMPTY);
  FIELD(ZMB_ERR_DATA2_HIGH);
  FIELD(ZMB_ERR_DATA2_ELEM_ID);
  FIELD(ZMB_LOG_EXP2_HIGH);
  FIELD(ZMB_OVERFLOW_COUNT);
  CONSTANT(ZMB_OVERFLOW_SATURATED);
  FIELD(ZMB_HIST_COUNT);
  CONSTANT(ZMB_LOG_DEPTH);
  CONSTANT(ZMB_HIST_BINS);
  CONSTANT(ZMB_COUNTER_MAX);

  // COMMAND, IRQ_ENABLE and INFO
  CONSTANT(ZMB_COMMAND_NEW);
  CONSTANT(ZMB_IRQ_FINISH);
  CONSTANT(ZMB_IRQ_ERROR);
  CONSTANT(ZMB_IRQ_HALTED);
  FIELD(ZMB_INFO_N_MACROS);
  FIELD(ZMB_INFO_SECTOR_BITS);
  FIELD(ZMB_INFO_ROW_BITS);
  FIELD(ZMB_INFO_COL_BITS);
  FIELD(ZMB_INFO_VERSION);
  CONSTANT(ZMB_INFO_VERSION_1);

  // Element
  CONSTANT(ZMB_OP_READ0);
  CONSTANT(ZMB_OP_READ1);
  CONSTANT(ZMB_OP_PROGRAM);
  CONSTANT(ZMB_OP_ERASE);
  CONSTANT(ZMB_COUNT_BINARY);
  CONSTANT(ZMB_COUNT_GRAY);
  CONSTANT(ZMB_COUNT_LFSR);
  CONSTANT(ZMB_ELEM_DOWN);
  CONSTANT(ZMB_ELEM_OP_COUNT(1));
  CONSTANT(ZMB_ELEM_OP_COUNT(2));
  CONSTANT(ZMB_ELEM_OP_COUNT(3));
  CONSTANT(ZMB_ELEM_OP_COUNT(4));
  CONSTANT(ZMB_ELEM_OP(0, 0xFFFFFFFFu));
  CONSTANT(ZMB_ELEM_OP(1, 0xFFFFFFFFu));
  CONSTANT(ZMB_ELEM_OP(2, 0xFFFFFFFFu));
  CONSTANT(ZMB_ELEM_OP(3, 0xFFFFFFFFu));
  CONSTANT(ZMB_ELEM_BACKGROUND(0xFFFFFFFFu));
  CONSTANT(ZMB_ELEM_INVERT);
  CONSTANT(ZMB_ELEM_COUNT_MODE(0xFFFFFFFFu));
  CONSTANT(ZMB_ELEM_COLUMN_FAST);
  CONSTANT(ZMB_ELEM_MASS_ERASE);
  CONSTANT(ZMB_ELEM_ID(0xFFFFFFFFu));
  CONSTANT(ZMB_BACKGROUND_COUNT);

  // End codes and fail types
  CONSTANT(ZMB_END_OK);
  CONSTANT(ZMB_END_RESERVED_OP);
  CONSTANT(ZMB_END_ERASE_MIXED);
  CONSTANT(ZMB_END_BACKGROUND_RANGE);
  CONSTANT(ZMB_END_BAD_MACRO);
  CONSTANT(ZMB_END_BAD_RANGE);
  CONSTANT(ZMB_END_NOT_SPARE);
  CONSTANT(ZMB_END_ZERO_TO_ONE);
  CONSTANT(ZMB_END_ABORTED);
  CONSTANT(ZMB_END_TIMEOUT);
  CONSTANT(ZMB_FAIL_READ);
  CONSTANT(ZMB_FAIL_PROGRAM);
  CONSTANT(ZMB_FAIL_ERASE);
  CONSTANT(ZMB_FAIL_OVER_ERASE);
  CONSTANT(ZMB_FAIL_OVER_ERASE_REPAIRED);
  CONSTANT(ZMB_FAIL_TIMEOUT);

  // System port of the dedicated variant
  CONSTANT(ZMB_SYS_STATUS);
  CONSTANT(ZMB_SYS_LOAD_RAM);
  CONSTANT(ZMB_SYS_WRITE_SPARE);
  CONSTANT(ZMB_SYS_READ_SPARE);
  CONSTANT(ZMB_SYS_START);
  CONSTANT(ZMB_SYS_RESUME);
  CONSTANT(ZMB_SYS_WRAPPER_READ);
  CONSTANT(ZMB_SYS_WRAPPER_WRITE);
  CONSTANT(ZMB_SYS_WRAPPER_CONTROL);
  CONSTANT(ZMB_SYS_LINK_RESET);
  CONSTANT(ZMB_SYS_RAM_WORDS);
  CONSTANT(ZMB_SYS_RAM_ADDR(0xFFFFFFFFu));
  CONSTANT(ZMB_SYS_SPARE_LO);
  CONSTANT(ZMB_SYS_SPARE_HI);
  CONSTANT(ZMB_SYS_START_ROM);
  CONSTANT(ZMB_SYS_START_RAM);
  CONSTANT(ZMB_SYS_REG_ADDR(ZMB_STATUS));
  CONSTANT(ZMB_SYS_REG_ADDR(ZMB_LOG_EXP2));
  CONSTANT(ZMB_SYS_BUSY);
  CONSTANT(ZMB_SYS_DONE);
  CONSTANT(ZMB_SYS_FAIL);
  CONSTANT(ZMB_SYS_HALTED);
  FIELD(ZMB_SYS_HALTED_LINES);
  FIELD(ZMB_SYS_INCOMPLETE);
  FIELD(ZMB_SYS_ERROR_LINES);
  FIELD(ZMB_INSTR_OPCODE);
  CONSTANT(ZMB_INSTR_END);
  CONSTANT(ZMB_INSTR_SELECT(0xFFFFFFFFu));
  CONSTANT(ZMB_INSTR_WRITE_REG(ZMB_MAX_PULSES, 0xFFFFFFFFu));
  CONSTANT(ZMB_INSTR_WRITE_REG(0xFFFFFFFFu, 0u));
  CONSTANT(ZMB_INSTR_ELEMENT);
  CONSTANT(ZMB_INSTR_LOAD_COUNT(0xFFFFFFFFu));
  CONSTANT(ZMB_INSTR_LOOP(0xFFFFFFFFu));
  CONSTANT(ZMB_INSTR_JUMP(0xFFFFFFFFu));
  CONSTANT(ZMB_INSTR_BRANCH_FAIL(0xFFFFFFFFu));
}

// -----------------------------------------------------------------------------
// Driver stack entry
// -----------------------------------------------------------------------------
static void driver_main(void)
{
  if (param_unknown != 0) {
    report("unknown_parameters", (uint32_t)param_unknown);
  }
  bus_errors = 0u;
  if (job_kind == JOB_CONSTANTS) {
    report_constants();
  } else if (job_kind == JOB_RESET) {
    check_reset();
  } else if (job_kind == JOB_SYSTEM) {
    run_program();
  } else {
    run_element();
  }
  report("bus_errors", bus_errors);

  // The testbench stops stepping at the first DONE
  for (;;) {
    (void)request(REQUEST_DONE, 0u, 0u, "", "");
  }
}

// -----------------------------------------------------------------------------
// DPI-C functions
// -----------------------------------------------------------------------------
void tb_driver_set(const char *name, int value)
{
  int index;
  for (index = 0; index < PARAM_COUNT; index++) {
    if (strcmp(name, param_names[index]) == 0) {
      param[index] = (uint32_t)value;
      return;
    }
  }
  param_unknown++;
}

void tb_driver_start(int job)
{
  job_kind    = job;
  job_running = 0;
}

int tb_driver_step(int rdata, int slverr, int *offset, int *value, const char **name,
                   const char **text)
{
  response_rdata  = (uint32_t)rdata;
  response_slverr = slverr;
  if (!job_running) {
    getcontext(&driver_context);
    driver_context.uc_stack.ss_sp   = driver_stack;
    driver_context.uc_stack.ss_size = sizeof driver_stack;
    driver_context.uc_link          = NULL;
    makecontext(&driver_context, driver_main, 0);
    job_running = 1;
  }
  swapcontext(&bench_context, &driver_context);
  *offset = (int)request_offset;
  *value  = (int)request_value;
  *name   = request_name;
  *text   = request_text;
  return request_kind;
}
