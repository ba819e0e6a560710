// =============================================================================
// tb_shared_driver.svh: C driver test on the register header
// =============================================================================

  `include "tb_driver_dpi.svh"

  localparam int DRIVER_STEP_LIMIT = 200000;

  int unsigned driver_value       [string];
  string       driver_text        [string];
  int unsigned spec_value         [string];
  int          driver_halts;

  // ---------------------------------------------------------------------------
  // Register map transcribed from the specification
  // ---------------------------------------------------------------------------
  // Typed from the tables of the interface specification (sections 3, 5, 6,
  // 7 and 11), not from the header or the RTL.
  function automatic int unsigned bits(int msb, int lsb);
    return ((msb == 31) ? 32'hFFFF_FFFF : ((32'd1 << (msb + 1)) - 1)) & ~((32'd1 << lsb) - 1);
  endfunction

  function automatic void spec_word(string name, int index);
    spec_value[name] = 32'(index * 4);
  endfunction

  function automatic void spec_field(string name, int msb, int lsb);
    spec_value[{name, ".mask"}]  = bits(msb, lsb);
    spec_value[{name, ".value"}] = bits(msb - lsb, 0);
  endfunction

  function automatic void spec_table();
    string names[$];

    // Word indices
    spec_word("ZMB_START_ADDR", 'h00);
    spec_word("ZMB_SIZE", 'h01);
    spec_word("ZMB_MACRO", 'h02);
    spec_word("ZMB_MODE", 'h03);
    spec_word("ZMB_PROG_WIDTH", 'h04);
    spec_word("ZMB_SOFT_WIDTH", 'h05);
    spec_word("ZMB_ERASE_WIDTH", 'h06);
    spec_word("ZMB_ERASE_PRESCALE", 'h07);
    spec_word("ZMB_MAX_PULSES", 'h08);
    spec_word("ZMB_ELEMENT", 'h0C);
    spec_word("ZMB_CONTROL", 'h10);
    spec_word("ZMB_STATUS", 'h11);
    spec_word("ZMB_ERR_ADDR", 'h12);
    spec_word("ZMB_ERR_DATA0", 'h13);
    spec_word("ZMB_ERR_DATA1", 'h14);
    spec_word("ZMB_ERR_DATA2", 'h15);
    spec_word("ZMB_OVERFLOW", 'h16);
    spec_word("ZMB_LOG_ADDR", 'h18);
    spec_word("ZMB_LOG_DATA0", 'h19);
    spec_word("ZMB_LOG_DATA1", 'h1A);
    spec_word("ZMB_LOG_DATA2", 'h1B);
    spec_word("ZMB_LOG_EXP0", 'h1C);
    spec_word("ZMB_LOG_EXP1", 'h1D);
    spec_word("ZMB_LOG_EXP2", 'h1E);
    for (int bin = 0; bin < 16; bin++) spec_word($sformatf("ZMB_HIST(%0d)", bin), 'h20 + bin);
    spec_word("ZMB_ELEMENT_STAGE", 'h30);
    spec_word("ZMB_COMMAND", 'h31);
    spec_word("ZMB_IRQ_ENABLE", 'h32);
    spec_word("ZMB_INFO", 'h33);
    for (int m = 0; m < 4; m++) begin
      spec_word($sformatf("ZMB_SPARE_LO(%0d)", m), 'h38 + 2 * m);
      spec_word($sformatf("ZMB_SPARE_HI(%0d)", m), 'h39 + 2 * m);
    end
    spec_value["ZMB_APB_SPAN"]                   = 'h200;
    spec_value["ZMB_WORD_INDEX(ZMB_HIST(15))"]   = 'h2F;

    // Configuration
    spec_value["ZMB_START_ADDR_MASK"]              = bits(16, 0);
    spec_value["ZMB_SIZE_MASK"]                    = bits(6, 0);
    spec_value["ZMB_MACRO_MASK"]                   = bits(1, 0);
    spec_value["ZMB_MODE_HALT"]                    = bits(0, 0);
    spec_value["ZMB_WIDTH_MASK"]                   = bits(15, 0);
    spec_value["ZMB_MAX_PULSES_VALUE(0xF, 0, 0)"]  = bits(3, 0);
    spec_value["ZMB_MAX_PULSES_VALUE(0, 0xF, 0)"]  = bits(7, 4);
    spec_value["ZMB_MAX_PULSES_VALUE(0, 0, 0xF)"]  = bits(11, 8);
    spec_field("ZMB_MAX_PROG", 3, 0);
    spec_field("ZMB_MAX_ERASE", 7, 4);
    spec_field("ZMB_MAX_SOFT", 11, 8);
    spec_value["ZMB_START_ADDR_RESET"]             = 0;
    spec_value["ZMB_SIZE_RESET"]                   = 1;
    spec_value["ZMB_MACRO_RESET"]                  = 0;
    spec_value["ZMB_MODE_RESET"]                   = 0;
    spec_value["ZMB_PROG_WIDTH_RESET"]             = 512;
    spec_value["ZMB_SOFT_WIDTH_RESET"]             = 128;
    spec_value["ZMB_ERASE_WIDTH_RESET"]            = 256;
    spec_value["ZMB_ERASE_PRESCALE_RESET"]         = 255;
    spec_value["ZMB_MAX_PULSES_RESET"]             = 8 | (8 << 4) | (4 << 8);

    // CONTROL and STATUS
    names = '{
        "ZMB_CONTROL_CONTINUE",
        "ZMB_CONTROL_ABORT",
        "ZMB_CONTROL_LOG_POP",
        "ZMB_CONTROL_LOG_CLEAR",
        "ZMB_CONTROL_HIST_CLEAR",
        "ZMB_CONTROL_CLEAR_REFUSED"
    };
    foreach (names[i]) spec_value[names[i]] = 32'd1 << i;
    names = '{
        "ZMB_STATUS_FINISH",
        "ZMB_STATUS_ERROR",
        "ZMB_STATUS_HALTED",
        "ZMB_STATUS_BUSY",
        "ZMB_STATUS_REFUSED",
        "ZMB_STATUS_ABORTED",
        "ZMB_STATUS_TIMEOUT",
        "ZMB_STATUS_SATURATED"
    };
    foreach (names[i]) spec_value[names[i]] = 32'd1 << i;
    spec_field("ZMB_STATUS_END_CODE", 11, 8);
    spec_field("ZMB_STATUS_LOG_COUNT", 16, 12);

    // Fail records
    spec_field("ZMB_ERR_ADDR_WORD", 16, 0);
    spec_field("ZMB_ERR_ADDR_MACRO", 18, 17);
    spec_field("ZMB_ERR_ADDR_OP_INDEX", 20, 19);
    spec_field("ZMB_ERR_ADDR_FAIL_TYPE", 23, 21);
    spec_field("ZMB_ERR_ADDR_PULSES", 27, 24);
    spec_value["ZMB_ERR_ADDR_VALID"]     = bits(31, 31);
    spec_value["ZMB_LOG_ADDR_NOT_EMPTY"] = bits(31, 31);
    spec_field("ZMB_ERR_DATA2_HIGH", 7, 0);
    spec_field("ZMB_ERR_DATA2_ELEM_ID", 15, 8);
    spec_field("ZMB_LOG_EXP2_HIGH", 7, 0);
    spec_field("ZMB_OVERFLOW_COUNT", 23, 0);
    spec_value["ZMB_OVERFLOW_SATURATED"] = bits(31, 31);
    spec_field("ZMB_HIST_COUNT", 23, 0);
    spec_value["ZMB_LOG_DEPTH"]          = 16;
    spec_value["ZMB_HIST_BINS"]          = 16;
    spec_value["ZMB_COUNTER_MAX"]        = bits(23, 0);

    // COMMAND, IRQ_ENABLE and INFO
    spec_value["ZMB_COMMAND_NEW"]        = 1;
    spec_value["ZMB_IRQ_FINISH"]         = 1;
    spec_value["ZMB_IRQ_ERROR"]          = 2;
    spec_value["ZMB_IRQ_HALTED"]         = 4;
    spec_field("ZMB_INFO_N_MACROS", 2, 0);
    spec_field("ZMB_INFO_SECTOR_BITS", 11, 8);
    spec_field("ZMB_INFO_ROW_BITS", 15, 12);
    spec_field("ZMB_INFO_COL_BITS", 19, 16);
    spec_field("ZMB_INFO_VERSION", 31, 24);
    spec_value["ZMB_INFO_VERSION_1"]     = 1;

    // Element
    spec_value["ZMB_OP_READ0"]           = 0;
    spec_value["ZMB_OP_READ1"]           = 1;
    spec_value["ZMB_OP_PROGRAM"]         = 2;
    spec_value["ZMB_OP_ERASE"]           = 3;
    spec_value["ZMB_COUNT_BINARY"]       = 0;
    spec_value["ZMB_COUNT_GRAY"]         = 1;
    spec_value["ZMB_COUNT_LFSR"]         = 2;
    spec_value["ZMB_ELEM_DOWN"]          = bits(0, 0);
    for (int n = 1; n <= 4; n++) spec_value[$sformatf("ZMB_ELEM_OP_COUNT(%0d)", n)] = (n - 1) << 1;
    spec_value["ZMB_ELEM_OP(0, 0xFFFFFFFFu)"]      = bits(5, 3);
    spec_value["ZMB_ELEM_OP(1, 0xFFFFFFFFu)"]      = bits(8, 6);
    spec_value["ZMB_ELEM_OP(2, 0xFFFFFFFFu)"]      = bits(11, 9);
    spec_value["ZMB_ELEM_OP(3, 0xFFFFFFFFu)"]      = bits(14, 12);
    spec_value["ZMB_ELEM_BACKGROUND(0xFFFFFFFFu)"] = bits(18, 15);
    spec_value["ZMB_ELEM_INVERT"]                  = bits(19, 19);
    spec_value["ZMB_ELEM_COUNT_MODE(0xFFFFFFFFu)"] = bits(21, 20);
    spec_value["ZMB_ELEM_COLUMN_FAST"]             = bits(22, 22);
    spec_value["ZMB_ELEM_MASS_ERASE"]              = bits(23, 23);
    spec_value["ZMB_ELEM_ID(0xFFFFFFFFu)"]         = bits(31, 24);
    spec_value["ZMB_BACKGROUND_COUNT"]             = 8;

    // End codes and fail types
    names = '{
        "ZMB_END_OK",
        "ZMB_END_RESERVED_OP",
        "ZMB_END_ERASE_MIXED",
        "ZMB_END_BACKGROUND_RANGE",
        "ZMB_END_BAD_MACRO",
        "ZMB_END_BAD_RANGE",
        "ZMB_END_NOT_SPARE",
        "ZMB_END_ZERO_TO_ONE",
        "ZMB_END_ABORTED",
        "ZMB_END_TIMEOUT"
    };
    foreach (names[i]) spec_value[names[i]] = i;
    names = '{
        "ZMB_FAIL_READ",
        "ZMB_FAIL_PROGRAM",
        "ZMB_FAIL_ERASE",
        "ZMB_FAIL_OVER_ERASE",
        "ZMB_FAIL_OVER_ERASE_REPAIRED",
        "ZMB_FAIL_TIMEOUT"
    };
    foreach (names[i]) spec_value[names[i]] = i;

    // System port of the dedicated variant
    names = '{
        "ZMB_SYS_STATUS",
        "ZMB_SYS_LOAD_RAM",
        "ZMB_SYS_WRITE_SPARE",
        "ZMB_SYS_READ_SPARE",
        "ZMB_SYS_START",
        "ZMB_SYS_RESUME",
        "ZMB_SYS_WRAPPER_READ",
        "ZMB_SYS_WRAPPER_WRITE",
        "ZMB_SYS_WRAPPER_CONTROL",
        "ZMB_SYS_LINK_RESET"
    };
    foreach (names[i]) spec_value[names[i]] = i;
    spec_value["ZMB_SYS_RAM_WORDS"]                      = 64;
    spec_value["ZMB_SYS_RAM_ADDR(0xFFFFFFFFu)"]          = bits(5, 0);
    spec_value["ZMB_SYS_SPARE_LO"]                       = 0;
    spec_value["ZMB_SYS_SPARE_HI"]                       = 1;
    spec_value["ZMB_SYS_START_ROM"]                      = 0;
    spec_value["ZMB_SYS_START_RAM"]                      = 1;
    spec_value["ZMB_SYS_REG_ADDR(ZMB_STATUS)"]           = 'h11;
    spec_value["ZMB_SYS_REG_ADDR(ZMB_LOG_EXP2)"]         = 'h1E;
    spec_value["ZMB_SYS_BUSY"]                           = bits(0, 0);
    spec_value["ZMB_SYS_DONE"]                           = bits(1, 1);
    spec_value["ZMB_SYS_FAIL"]                           = bits(2, 2);
    spec_value["ZMB_SYS_HALTED"]                         = bits(3, 3);
    spec_field("ZMB_SYS_HALTED_LINES", 7, 4);
    spec_field("ZMB_SYS_INCOMPLETE", 11, 8);
    spec_field("ZMB_SYS_ERROR_LINES", 15, 12);
    spec_field("ZMB_INSTR_OPCODE", 31, 28);
    spec_value["ZMB_INSTR_END"]                          = 0;
    spec_value["ZMB_INSTR_SELECT(0xFFFFFFFFu)"]          = (1 << 28) | bits(3, 0);
    spec_value["ZMB_INSTR_WRITE_REG(ZMB_MAX_PULSES, 0xFFFFFFFFu)"] =
        (2 << 28) | ('h08 << 22) | bits(21, 0);
    spec_value["ZMB_INSTR_WRITE_REG(0xFFFFFFFFu, 0u)"]   = (2 << 28) | bits(27, 22);
    spec_value["ZMB_INSTR_ELEMENT"]                      = 3 << 28;
    spec_value["ZMB_INSTR_LOAD_COUNT(0xFFFFFFFFu)"]      = (4 << 28) | bits(15, 0);
    spec_value["ZMB_INSTR_LOOP(0xFFFFFFFFu)"]            = (5 << 28) | bits(5, 0);
    spec_value["ZMB_INSTR_JUMP(0xFFFFFFFFu)"]            = (6 << 28) | bits(5, 0);
    spec_value["ZMB_INSTR_BRANCH_FAIL(0xFFFFFFFFu)"]     = (7 << 28) | bits(5, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Driver steps
  // ---------------------------------------------------------------------------
  // Runs one job of the C driver to its end, performing its accesses on the
  // APB and keeping its reports by name
  task automatic driver_run(int job);
    int        kind;
    int        offset;
    int        value;
    int        rdata;
    int        slverr_word;
    string     name;
    string     text;
    bit [31:0] data;
    bit        slverr;
    int        steps;

    driver_value.delete();
    driver_text.delete();
    tb_driver_start(job);
    rdata       = 0;
    slverr_word = 0;
    for (steps = 0; steps < DRIVER_STEP_LIMIT; steps++) begin
      kind = tb_driver_step(rdata, slverr_word, offset, value, name, text);
      if (kind == REQUEST_DONE) break;
      case (kind)
        REQUEST_WRITE, REQUEST_READ: begin
          env.check(offset >= 0 && offset < 'h200 && offset % 4 == 0, $sformatf(
                    "driver access at byte offset %0h", offset));
          env.apb.access(kind == REQUEST_WRITE, offset / 4, value, 4'hF, data, slverr);
          if (kind == REQUEST_WRITE)
            env.check(!slverr, $sformatf("driver write %03h=%08h: PSLVERR", offset, value));
          rdata       = int'(data);
          slverr_word = int'(slverr);
        end
        REQUEST_WAIT: repeat (value) @(negedge clk);
        REQUEST_REPORT: begin
          if (driver_value.exists(name)) env.error($sformatf("driver reports %s twice", name));
          driver_value[name] = value;
          if (name == "halt") driver_halt(value);
        end
        REQUEST_TEXT: driver_text[name] = text;
        default: begin
          env.error($sformatf("driver request of unknown kind %0d", kind));
          break;
        end
      endcase
    end
    if (steps == DRIVER_STEP_LIMIT) env.error("driver job did not end");
  endtask

  // ---------------------------------------------------------------------------
  // Comparison of the reports
  // ---------------------------------------------------------------------------
  // Every comparison takes its report away, so that reports no one expects
  // are found at the end of the job
  function automatic void expect_value(string name, int unsigned value);
    if (!driver_value.exists(name)) begin
      env.error($sformatf("driver did not report %s", name));
      return;
    end
    env.check(driver_value[name] == value, $sformatf(
              "driver reports %s = %0h, expected %0h", name, driver_value[name], value));
    driver_value.delete(name);
  endfunction

  function automatic void expect_text(string name, string text);
    if (!driver_text.exists(name)) begin
      env.error($sformatf("driver did not name %s", name));
      return;
    end
    env.check(driver_text[name] == text, $sformatf(
              "driver names %s %s, expected %s", name, driver_text[name], text));
    driver_text.delete(name);
  endfunction

  function automatic void expect_fail(string prefix, int index, zmb_fail fail, bit with_expected);
    string head = $sformatf("%s%0d.", prefix, index);
    expect_value({head, "word"}, fail.addr);
    expect_value({head, "macro"}, fail.macro);
    expect_value({head, "op_index"}, fail.op_index);
    expect_value({head, "fail_type"}, fail.fail_type);
    expect_text({head, "fail_name"}, fail.fail_type.name());
    if (fail.pulses_defined) expect_value({head, "pulses"}, fail.pulses);
    else driver_value.delete({head, "pulses"});
    expect_value({head, "elem_id"}, fail.elem_id);
    if (fail.rdata_defined) begin
      expect_value({head, "data0"}, fail.rdata[31:0]);
      expect_value({head, "data1"}, fail.rdata[63:32]);
      expect_value({head, "data2"}, fail.rdata[71:64]);
    end else begin
      driver_value.delete({head, "data0"});
      driver_value.delete({head, "data1"});
      driver_value.delete({head, "data2"});
    end
    if (with_expected) begin
      expect_value({head, "exp0"}, fail.expected[31:0]);
      expect_value({head, "exp1"}, fail.expected[63:32]);
      expect_value({head, "exp2"}, fail.expected[71:64]);
    end
  endfunction

  function automatic void expect_nothing_else(string where);
    foreach (driver_value[name])
      env.error($sformatf("%s: driver report %s = %0h not expected", where, name, driver_value[name]));
    foreach (driver_text[name])
      env.error($sformatf("%s: driver name %s = %s not expected", where, name, driver_text[name]));
  endfunction

  // ---------------------------------------------------------------------------
  // Halt seen by the driver
  // ---------------------------------------------------------------------------
  // The driver has read ERR and waits to send continue. The model catches up
  // with the macro first, then the halt fail is compared.
  task automatic driver_halt(int index);
    env.checkpoint(0);
    for (int round = 0; round < 50 && env.model.step != STEP_NONE; round++) begin
      repeat (20) @(negedge clk);
      env.checkpoint(0);
    end
    env.check(env.model.halt_pending, "driver saw a halt with no error-raising fail before it");
    env.check(index == driver_halts, $sformatf("driver halt %0d, expected %0d", index,
                                               driver_halts));
    expect_value($sformatf("halt%0d.valid", index), 1);
    if (env.model.fails.size() != 0) expect_fail("halt", index, env.model.fails[$], 0);
    driver_value.delete("halt");
    env.model.resume();
    driver_halts++;
  endtask

  // ---------------------------------------------------------------------------
  // One element run by the driver
  // ---------------------------------------------------------------------------
  task automatic driver_element(element_t e, end_code_e expected_code = END_OK);
    end_code_e code;
    int        fails;
    int        logged;
    bit        expected_error;
    string     where = $sformatf("element %08h", e);

    tb_driver_set("start_addr", int'(env.cfg.start_addr));
    tb_driver_set("size", int'(env.cfg.size));
    tb_driver_set("macro", int'(env.cfg.macro));
    tb_driver_set("halt", int'(env.cfg.halt_mode));
    tb_driver_set("spare_lo", int'(env.cfg.spare[env.cfg.macro][31:0]));
    tb_driver_set("spare_hi", int'(env.cfg.spare[env.cfg.macro][63:32]));
    tb_driver_set("prog_width", int'(env.cfg.prog_width));
    tb_driver_set("soft_width", int'(env.cfg.soft_width));
    tb_driver_set("erase_width", int'(env.cfg.erase_width));
    tb_driver_set("erase_prescale", int'(env.cfg.erase_prescale));
    tb_driver_set("prog_max", int'(env.cfg.prog_max));
    tb_driver_set("erase_max", int'(env.cfg.erase_max));
    tb_driver_set("soft_max", int'(env.cfg.soft_max));
    tb_driver_set("down", int'(e.down));
    tb_driver_set("ops", int'(e.op_count_m1) + 1);
    for (int i = 0; i < 4; i++) tb_driver_set($sformatf("op%0d", i), int'(e.op[i]));
    tb_driver_set("background", int'(e.background));
    tb_driver_set("invert", int'(e.invert));
    tb_driver_set("count_mode", int'(e.count_mode));
    tb_driver_set("column_fast", int'(e.column_fast));
    tb_driver_set("mass_erase", int'(e.mass_erase));
    tb_driver_set("elem_id", int'(e.elem_id));
    tb_driver_set("poll_gap", 3);
    tb_driver_set("poll_limit", 20000);

    for (int m = 0; m < N_MACROS; m++)
      flash(m).set_widths(env.cfg.prog_cycles(), env.cfg.soft_cycles(), env.cfg.erase_cycles());
    env.follow_config();
    foreach (env.monitors[m]) env.monitors[m].clear_mergeable();
    env.model.start(e, env.cfg);
    $display("DRIVER %s macro=%0d start=%05h size=%0d halt=%0d: %0d ops, refusal %0d", where,
             env.cfg.macro, env.cfg.start_addr, env.cfg.size, env.cfg.halt_mode,
             env.model.qops.size(), env.model.refusal);
    driver_halts = 0;
    driver_run(JOB_ELEMENT);
    env.checkpoint(0);

    code = (env.model.refusal != END_OK) ? env.model.refusal : END_OK;
    env.check(code == expected_code, $sformatf("%s: model ends with %s, test expects %s", where,
                                               code.name(), expected_code.name()));
    if (code == END_OK)
      env.check(env.model.complete(), $sformatf("%s: element ended early, next: %s", where,
                                                env.model.expected_text()));
    fails          = env.model.fails.size();
    logged         = (fails > LOG_DEPTH) ? LOG_DEPTH : fails;
    expected_error = env.model.error || code != END_OK;

    // Geometry and pulse maximums read back
    expect_value("info.n_macros", N_MACROS);
    expect_value("info.sector_bits", SECTOR_BITS);
    expect_value("info.row_bits", ROW_BITS);
    expect_value("info.col_bits", COL_BITS);
    expect_value("info.version", 1);
    expect_value("max_pulses.prog", env.cfg.prog_max);
    expect_value("max_pulses.erase", env.cfg.erase_max);
    expect_value("max_pulses.soft", env.cfg.soft_max);

    // Element, status and halts
    expect_value("element", e);
    expect_value("status.finish", 1);
    expect_value("status.error", expected_error);
    expect_value("status.halted", 0);
    expect_value("status.busy", 0);
    expect_value("status.refused", 0);
    expect_value("status.aborted", 0);
    expect_value("status.timeout", 0);
    expect_value("status.saturated", 0);
    expect_value("status.end_code", code);
    expect_value("status.log_count", logged);
    expect_text("status.end_name", code.name());
    expect_value("halts", driver_halts);
    env.check(driver_halts == (env.cfg.halt_mode ? env.model.fails.size() : 0), $sformatf(
              "%s: %0d halts for %0d fails", where, driver_halts, env.model.fails.size()));

    // ERR, overflow and the log in order
    expect_value("err.valid", fails != 0);
    if (fails != 0) expect_fail("err", 0, env.model.fails[$], 0);
    else begin
      // Log clear keeps the ERR fields of an earlier element
      string stale[$];
      foreach (driver_value[name]) if (name.substr(0, 4) == "err0.") stale.push_back(name);
      foreach (stale[i]) driver_value.delete(stale[i]);
      driver_text.delete("err0.fail_name");
    end
    expect_value("overflow.count", fails - logged);
    expect_value("overflow.saturated", 0);
    expect_value("log.records", logged);
    for (int i = 0; i < logged; i++) expect_fail("log", i, env.model.fails[i], 1);

    // Histogram, then everything cleared
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      expect_value($sformatf("hist%0d.count", bin), env.hist[bin] + env.model.hist_delta[bin]);
      expect_value($sformatf("cleared%0d.hist", bin), 0);
      env.hist[bin] = 0;
    end
    expect_value("cleared.log_count", 0);
    expect_value("cleared.err_valid", 0);
    expect_value("cleared.overflow", 0);
    expect_value("cleared.log_addr", 0);
    expect_value("bus_errors", 0);
    expect_nothing_else(where);
    env.model.finish(code);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task automatic test_driver();
    element_t                      e;
    bit                     [16:0] victim;
    zmb_flash_pkg::zmb_flash_fault fault;

    // Reset values, read before any write
    driver_run(JOB_RESET);
    expect_value("reset.START_ADDR", 0);
    expect_value("reset.SIZE", 1);
    expect_value("reset.MACRO", 0);
    expect_value("reset.MODE", 0);
    expect_value("reset.PROG_WIDTH", 512);
    expect_value("reset.SOFT_WIDTH", 128);
    expect_value("reset.ERASE_WIDTH", 256);
    expect_value("reset.ERASE_PRESCALE", 255);
    expect_value("reset.MAX_PULSES", 8 | (8 << 4) | (4 << 8));
    expect_value("reset.CONTROL", 0);
    expect_value("reset.STATUS", 0);
    expect_value("reset.OVERFLOW", 0);
    expect_value("reset.LOG_ADDR", 0);
    expect_value("reset.ELEMENT_STAGE", 0);
    expect_value("reset.COMMAND", 0);
    expect_value("reset.IRQ_ENABLE", 0);
    for (int m = 0; m < N_MACROS; m++) expect_value($sformatf("reset.SPARE(%0d)", m), 0);
    expect_value("reset.mismatches", 0);
    expect_value("bus_errors", 0);
    expect_nothing_else("reset");

    // Header constants against the specification
    spec_table();
    driver_run(JOB_CONSTANTS);
    expect_value("bus_errors", 0);
    foreach (spec_value[name]) expect_value(name, spec_value[name]);
    expect_nothing_else("constants");

    // Macro 1 with sectors 1 to 3 spare and a low program maximum
    env.cfg.macro      = 1;
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[1]   = 64'hE;
    env.cfg.prog_max   = 3;
    env.cfg.erase_max  = 5;
    env.cfg.soft_max   = 2;

    // Erase, program and read back a background
    driver_element(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h71));
    driver_element(
        make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 3, 0, COUNT_BINARY, 0, 0, 8'h72));
    driver_element(make_element(1, 1, OP_READ0, 0, 0, 0, 3, 0, COUNT_GRAY, 1, 0, 8'h73));

    // One read fail, then a full log with overflow from read-1 over the data
    victim = word_address(1, 2, 1);
    stuck_cell(1, victim, 5, 0);
    driver_element(make_element(1, 1, OP_READ0, 0, 0, 0, 3, 0, COUNT_LFSR, 0, 0, 8'h74));
    env.check(env.model.fails.size() == 1 && env.model.fails[0].addr == victim,
              "stuck-at-0 cell: one read fail expected");
    driver_element(make_element(0, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h7C));
    env.check(env.model.fails.size() == 32, $sformatf(
              "read-1 over programmed words: %0d fails, expected 32", env.model.fails.size()));

    // Program fail at the program maximum
    env.cfg.start_addr = word_address(2, 0, 0);
    stuck_cell(1, word_address(2, 3, 2), 4, 1);
    driver_element(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h75));
    driver_element(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h76));
    env.check(env.model.fails.size() == 1 && env.model.fails[0].fail_type == FAIL_PROGRAM,
              "stuck-at-1 cell: one program fail expected");

    // Erase exhausted on a stuck-at-0 cell
    stuck_cell(1, word_address(2, 5, 3), 9, 0);
    driver_element(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h7D));
    env.check(env.model.fails.size() == 1 && env.model.fails[0].fail_type == FAIL_ERASE,
              "stuck-at-0 cell: one erase fail expected");

    // Over-erase repaired, then exhausted at the soft-program maximum
    env.cfg.start_addr = word_address(3, 0, 0);
    fault              = new(zmb_flash_pkg::FAULT_OE);
    fault.victim_addr  = word_address(3, 2, 1);
    fault.victim_bit   = 40;
    fault.floor        = -40;
    flash(1).add_fault(fault);
    driver_element(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h7E));
    env.check(env.model.fails.size() == 2 && env.model.fails[0].fail_type ==
              FAIL_OVER_ERASE_REPAIRED && env.model.fails[1].fail_type == FAIL_OVER_ERASE,
              "deep over-erase: REPAIRED then OVER_ERASE expected");

    // Halt mode over the read fail
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.halt_mode  = 1;
    driver_element(make_element(0, 2, OP_READ0, OP_READ0, 0, 0, 3, 0, COUNT_GRAY, 0, 0, 8'h77));
    env.check(driver_halts == 2, $sformatf("%0d halts, expected 2", driver_halts));
    env.cfg.halt_mode = 0;

    // Refusals, each found by the model from the element and the range
    e = make_element(0, 1, OP_PROGRAM, 0, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h78);
    driver_element(e, END_ZERO_TO_ONE);
    env.cfg.start_addr = word_address(0, 0, 0);
    driver_element(e, END_NOT_SPARE);
    env.cfg.size = 0;
    driver_element(e, END_BAD_RANGE);
    env.cfg.size  = 1;
    env.cfg.macro = 3;
    driver_element(e, END_BAD_MACRO);
    env.cfg.macro = 1;
    driver_element(make_element(0, 2, OP_READ0, 3'd5, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h79),
                   END_RESERVED_OP);
    driver_element(make_element(0, 2, OP_ERASE, OP_READ1, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h7A),
                   END_ERASE_MIXED);
    driver_element(make_element(0, 1, OP_READ0, 0, 0, 0, 9, 0, COUNT_BINARY, 0, 0, 8'h7B),
                   END_BACKGROUND_RANGE);
  endtask
