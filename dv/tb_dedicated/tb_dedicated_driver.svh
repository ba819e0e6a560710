// =============================================================================
// tb_dedicated_driver.svh: C driver test on the system port header
// =============================================================================

  `include "tb_driver_dpi.svh"

  localparam int DRIVER_STEP_LIMIT = 200000;

  int unsigned driver_value[string];
  string       driver_text [string];

  // ---------------------------------------------------------------------------
  // Driver steps
  // ---------------------------------------------------------------------------
  // System commands come packed as command, wrapper and address fields of the
  // offset, and register accesses have no bus on this top
  task automatic driver_run(int job);
    int        kind;
    int        offset;
    int        value;
    int        rdata;
    int        refused;
    string     name;
    string     text;
    bit        rsp_error;
    bit [31:0] data;
    int        steps;

    driver_value.delete();
    driver_text.delete();
    tb_driver_start(job);
    rdata   = 0;
    refused = 0;
    for (steps = 0; steps < DRIVER_STEP_LIMIT; steps++) begin
      kind = tb_driver_step(rdata, refused, offset, value, name, text);
      if (kind == REQUEST_DONE) break;
      case (kind)
        REQUEST_SYSTEM: begin
          sys_access(4'(offset), (offset >> 4) & 'hF, (offset >> 8) & 'hFF, value, rsp_error, data);
          rdata   = int'(data);
          refused = int'(rsp_error);
        end
        REQUEST_WAIT: repeat (value) @(negedge clk);
        REQUEST_REPORT: begin
          if (driver_value.exists(name)) error($sformatf("driver reports %s twice", name));
          driver_value[name] = value;
        end
        REQUEST_TEXT: driver_text[name] = text;
        default: begin
          error($sformatf("driver request of kind %0d on the dedicated top", kind));
          break;
        end
      endcase
    end
    if (steps == DRIVER_STEP_LIMIT) error("driver job did not end");
  endtask

  function automatic void expect_value(string name, int unsigned value);
    if (!driver_value.exists(name)) begin
      error($sformatf("driver did not report %s", name));
      return;
    end
    check(driver_value[name] == value, $sformatf(
          "driver reports %s = %0h, expected %0h", name, driver_value[name], value));
    driver_value.delete(name);
  endfunction

  function automatic void expect_text(string name, string text);
    if (!driver_text.exists(name)) begin
      error($sformatf("driver did not name %s", name));
      return;
    end
    check(driver_text[name] == text, $sformatf(
          "driver names %s %s, expected %s", name, driver_text[name], text));
    driver_text.delete(name);
  endfunction

  // ---------------------------------------------------------------------------
  // Test: RAM program composed by the driver
  // ---------------------------------------------------------------------------
  // The same program shape as the RAM program test, with every command,
  // address field and instruction taken from the headers
  task automatic test_driver();
    pin_op_t  expected     [N_MACROS] [$];
    element_t erase_sectors;
    element_t program_d3;
    element_t read_ones;
    element_t skipped;
    bit       failing;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);

    erase_sectors = erase_element(1'b0, 1);
    program_d3 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 3, 1'b0, COUNT_GRAY, 1'b1, 1'b0, 2);
    read_ones = element(1'b1, 1, OP_READ1, 3'd0, 3'd0, 0, 1'b0, COUNT_LFSR, 1'b0, 1'b0, 3);
    skipped = erase_element(1'b1, 9);

    tb_driver_set("wrappers", N_MACROS);
    tb_driver_set("spare_lo", (1 << SECTORS) - 1);
    tb_driver_set("spare_hi", 0);
    tb_driver_set("size", SECTORS);
    tb_driver_set("prog_width", PROG_WIDTH);
    tb_driver_set("soft_width", SOFT_WIDTH);
    tb_driver_set("erase_width", ERASE_WIDTH);
    tb_driver_set("erase_prescale", ERASE_PRESCALE);
    tb_driver_set("prog_max", MAX_PULSES & 'hF);
    tb_driver_set("erase_max", (MAX_PULSES >> 4) & 'hF);
    tb_driver_set("soft_max", (MAX_PULSES >> 8) & 'hF);
    tb_driver_set("erase_element", int'(erase_sectors));
    tb_driver_set("program_element", int'(program_d3));
    tb_driver_set("read_element", int'(read_ones));
    tb_driver_set("skipped_element", int'(skipped));
    tb_driver_set("poll_gap", 20);
    tb_driver_set("poll_limit", 20000);

    for (int m = 0; m < N_MACROS; m++) begin
      predict_element(erase_sectors, 0, SECTORS, expected[m]);
      if (m % 2 == 0) predict_element(program_d3, 0, SECTORS, expected[m]);
      predict_element(read_ones, 0, SECTORS, expected[m]);
      predict_element(read_ones, 0, SECTORS, expected[m]);
    end

    driver_run(JOB_SYSTEM);

    // Macro operations and the program's end
    for (int m = 0; m < N_MACROS; m++) check_ops(m, expected[m]);
    check(done === 1'b1 && fail === 1'b1 && halted === 1'b0, $sformatf(
          "done %b fail %b halted %b after the driver's program", done, fail, halted));
    for (int m = 0; m < N_MACROS; m++) begin
      expect_value($sformatf("spare%0d.lo", m), (1 << SECTORS) - 1);
      expect_value($sformatf("spare%0d.hi", m), 0);
    end
    expect_value("sys.busy", 0);
    expect_value("sys.done", 1);
    expect_value("sys.fail", 1);
    expect_value("sys.halted", 0);
    expect_value("sys.halted_lines", 0);
    expect_value("sys.incomplete", 0);
    expect_value("sys.error_lines", 'h5);

    // Wrappers: the branch skipped the last element, and the read-1 of the
    // programmed macros failed on every word, the last at the walk's end
    for (int m = 0; m < N_MACROS; m++) begin
      string head = $sformatf("wrapper%0d.", m);
      failing = m % 2 == 0;
      expect_value({head, "finish"}, 1);
      expect_value({head, "error"}, failing);
      expect_value({head, "halted"}, 0);
      expect_value({head, "busy"}, 0);
      expect_value({head, "refused"}, 0);
      expect_value({head, "aborted"}, 0);
      expect_value({head, "timeout"}, 0);
      expect_value({head, "saturated"}, 0);
      expect_value({head, "end_code"}, END_OK);
      expect_value({head, "log_count"}, failing ? LOG_DEPTH : 0);
      expect_text({head, "end_name"}, "END_OK");
      expect_value({head, "element"}, read_ones);
      expect_value({head, "err_valid"}, failing);
      if (failing) begin
        expect_value({head, "err_word"}, expected[m][$].addr);
        expect_value({head, "err_macro"}, m);
        expect_value({head, "err_fail_type"}, FAIL_READ);
      end else begin
        driver_value.delete({head, "err_word"});
        driver_value.delete({head, "err_macro"});
        driver_value.delete({head, "err_fail_type"});
      end
      expect_value({head, "cleared_log_addr"}, 0);
    end
    expect_value("sys.reserved_refused", 1);
    expect_value("bus_errors", 0);
    foreach (driver_value[name])
      error($sformatf("driver report %s = %0h not expected", name, driver_value[name]));
    foreach (driver_text[name])
      error($sformatf("driver name %s = %s not expected", name, driver_text[name]));
  endtask
