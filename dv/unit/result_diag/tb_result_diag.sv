// =============================================================================
// tb_result_diag.sv: unit testbench of the diagnosis unit
// =============================================================================

// Checks compare values of mixed widths as 64-bit numbers
/* verilator lint_off WIDTHEXPAND */
module tb_result_diag;
  import zmb_pkg::*;
  import diag_model_pkg::*;

  localparam int MACRO_OFFSET = 1;
  localparam int OVERFLOW_MAX = (1 << OVERFLOW_W) - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  logic                            result_valid;
  result_t                         result;
  macro_t                          macro;
  logic         [ELEMENT_ID_W-1:0] elem_id;
  logic                            halt_mode;
  logic                            start;
  logic                            cont;
  logic                            log_pop;
  logic                            log_clear;
  logic                            hist_clear;
  logic                            read;
  reg_addr_t                       read_addr;
  reg_data_t                       read_data;
  logic                            busy;
  logic                            halted;
  logic                            error;
  logic                            done;
  end_code_e                       done_code;
  logic         [ LOG_COUNT_W-1:0] log_count;
  logic                            saturated;
  logic                            fail;
  fail_record_t                    fail_record;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  zmb_result_diag #(
      .MACRO_OFFSET(MACRO_OFFSET)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_result_valid(result_valid),
      .i_result      (result),
      .i_macro       (macro),
      .i_elem_id     (elem_id),
      .i_halt_mode   (halt_mode),
      .i_start       (start),
      .i_continue    (cont),
      .i_log_pop     (log_pop),
      .i_log_clear   (log_clear),
      .i_hist_clear  (hist_clear),
      .i_read        (read),
      .i_read_addr   (read_addr),
      .o_read_data   (read_data),
      .o_busy        (busy),
      .o_halted      (halted),
      .o_error       (error),
      .o_done        (done),
      .o_done_code   (done_code),
      .o_log_count   (log_count),
      .o_saturated   (saturated),
      .o_fail        (fail),
      .o_fail_record (fail_record)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  diag_model                          model;
  string                              test_name;
  longint unsigned                    cycle_count;
  longint unsigned                    watchdog_limit;
  longint unsigned                    checks;
  macro_t                             current_macro;
  logic            [ELEMENT_ID_W-1:0] current_elem_id;
  bit                                 current_halt_mode;
  int                                 fail_percent;

  task automatic test_failed(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle_count);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > watchdog_limit) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic data_t random_data();
    return data_t'({$urandom, $urandom, $urandom});
  endfunction

  function automatic diag_stim_t idle_stim();
    diag_stim_t s;
    s.valid      = 0;
    s.result     = '0;
    s.macro      = current_macro;
    s.elem_id    = current_elem_id;
    s.halt_mode  = current_halt_mode;
    s.start      = 0;
    s.cont       = 0;
    s.pop        = 0;
    s.clear      = 0;
    s.hist_clear = 0;
    s.read       = 0;
    s.read_addr  = '0;
    return s;
  endfunction

  // The low address bits are repeated in rdata so that a snapshot can be
  // matched to its ERR_ADDR read without the model.
  function automatic result_t read_result(addr_t address, bit failing);
    result_t r;
    data_t   flip;
    r                      = '0;
    r.kind                 = RES_READ;
    r.addr                 = address;
    r.op_index             = 2'($urandom_range(0, 3));
    r.expected             = random_data();
    r.expected[ADDR_W-1:0] = address;
    flip                   = '0;
    if (failing) begin
      flip[$urandom_range(ADDR_W, DATA_W-1)] = 1'b1;
      if ($urandom_range(0, 1) == 1) flip = flip | (random_data() & ~data_t'((1 << ADDR_W) - 1));
    end
    r.rdata = r.expected ^ flip;
    return r;
  endfunction

  function automatic result_t program_result(pulse_count_t pulses, bit failing);
    result_t r;
    r          = '0;
    r.kind     = RES_PROGRAM;
    r.addr     = addr_t'($urandom);
    r.op_index = 2'($urandom_range(0, 3));
    r.pulses   = pulses;
    r.fail     = failing;
    r.expected = random_data();
    r.rdata    = failing ? r.expected ^ random_data() : r.expected;
    return r;
  endfunction

  function automatic result_t kind_result(result_kind_e kind);
    result_t r;
    r          = '0;
    r.kind     = kind;
    r.addr     = addr_t'($urandom);
    r.op_index = 2'($urandom_range(0, 3));
    r.pulses   = pulse_count_t'($urandom);
    r.fail     = (kind != RES_REPAIRED) || ($urandom_range(0, 1) == 1);
    r.expected = '1;
    r.rdata    = random_data();
    return r;
  endfunction

  function automatic result_t end_result(end_code_e code);
    result_t r;
    r          = '0;
    r.kind     = RES_END;
    r.end_code = code;
    r.addr     = addr_t'($urandom);
    return r;
  endfunction

  function automatic result_t random_result();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 50) begin
      return read_result(addr_t'($urandom), $urandom_range(0, 99) < fail_percent);
    end else if (pick < 72) begin
      return program_result(pulse_count_t'($urandom_range(1, 15)), $urandom_range(0, 99) < 15);
    end else if (pick < 76) begin
      return kind_result(RES_ERASE);
    end else if (pick < 80) begin
      return kind_result(RES_OVER_ERASE);
    end else if (pick < 88) begin
      return kind_result(RES_REPAIRED);
    end else if (pick < 90) begin
      return kind_result(RES_TIMEOUT);
    end else begin
      return end_result(end_code_e'($urandom_range(0, 9)));
    end
  endfunction

  function automatic reg_addr_t random_read_addr();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 20) return REG_ERR_ADDR;
    if (pick < 35) return reg_addr_t'($urandom_range(int'(REG_ERR_DATA0), int'(REG_ERR_DATA2)));
    if (pick < 40) return REG_OVERFLOW;
    if (pick < 65) return reg_addr_t'($urandom_range(int'(REG_LOG_ADDR), int'(REG_LOG_EXP2)));
    if (pick < 85)
      return reg_addr_t'($urandom_range(int'(REG_HIST_BASE), int'(REG_HIST_BASE) + HIST_BINS - 1));
    return reg_addr_t'($urandom);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver and checker
  // ---------------------------------------------------------------------------
  task automatic drive(diag_stim_t s);
    result_valid = s.valid;
    result       = s.result;
    macro        = s.macro;
    elem_id      = s.elem_id;
    halt_mode    = s.halt_mode;
    start        = s.start;
    cont         = s.cont;
    log_pop      = s.pop;
    log_clear    = s.clear;
    hist_clear   = s.hist_clear;
    read         = s.read;
    read_addr    = s.read_addr;
  endtask

  task automatic check_outputs();
    diag_outputs_t outputs;
    string         mismatch;
    checks++;
    outputs.busy        = busy;
    outputs.log_count   = log_count;
    outputs.saturated   = saturated;
    outputs.error       = error;
    outputs.halted      = halted;
    outputs.done        = done;
    outputs.done_code   = done_code;
    outputs.fail        = fail;
    outputs.fail_record = fail_record;
    outputs.read_data   = read_data;
    mismatch            = model.compare(outputs);
    if (mismatch != "") test_failed(mismatch);
  endtask

  // Inputs are driven after the falling edge and outputs checked at the next
  task automatic run_cycle(diag_stim_t s);
    drive(s);
    model.step(s);
    @(negedge clk);
    check_outputs();
  endtask

  task automatic idle_cycles(int count);
    repeat (count) run_cycle(idle_stim());
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      drive(idle_stim());
      @(negedge clk);
    end
    rst_n = 1'b1;
    model.reset();
    check_outputs();
  endtask

  task automatic read_reg(reg_addr_t address, output reg_data_t value);
    diag_stim_t s;
    s           = idle_stim();
    s.read      = 1;
    s.read_addr = address;
    run_cycle(s);
    value = read_data;
  endtask

  task automatic push_record(result_t r);
    diag_stim_t s;
    s        = idle_stim();
    s.valid  = 1;
    s.result = r;
    run_cycle(s);
  endtask

  task automatic expect_value(string what, longint actual, longint expected);
    checks++;
    if (actual != expected)
      test_failed($sformatf("%s is %0d, expected %0d", what, actual, expected));
  endtask

  // Reads every register, then empties the log through LOG_* reads and pops
  task automatic read_everything();
    reg_data_t value;
    idle_cycles(3);
    read_reg(REG_ERR_ADDR, value);
    for (int a = REG_ERR_DATA0; a <= REG_ERR_DATA2; a++) read_reg(reg_addr_t'(a), value);
    read_reg(REG_OVERFLOW, value);
    for (int b = 0; b < HIST_BINS; b++) read_reg(reg_addr_t'(REG_HIST_BASE + b), value);
    while (model.log.size() > 0) begin
      diag_stim_t s;
      for (int a = REG_LOG_ADDR; a <= REG_LOG_EXP2; a++) read_reg(reg_addr_t'(a), value);
      s     = idle_stim();
      s.pop = 1;
      run_cycle(s);
    end
    read_reg(REG_LOG_ADDR, value);
    expect_value("LOG_ADDR of an empty log", value, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Random streams
  // ---------------------------------------------------------------------------
  task automatic random_stream(int cycles, bit with_resets);
    diag_stim_t s;
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 399) == 0) current_halt_mode = !current_halt_mode;
      if (with_resets && $urandom_range(0, 999) == 0) begin
        reset_dut($urandom_range(1, 3));
      end
      s = idle_stim();
      s.valid = $urandom_range(0, 99) < 70;
      if (s.valid) s.result = random_result();
      s.start      = $urandom_range(0, 99) < 2;
      s.cont       = $urandom_range(0, 99) < 5;
      s.pop        = $urandom_range(0, 99) < 20;
      s.clear      = $urandom_range(0, 199) < 3;
      s.hist_clear = $urandom_range(0, 199) < 2;
      s.read       = $urandom_range(0, 99) < 50;
      if (s.read) s.read_addr = random_read_addr();
      run_cycle(s);
      if (s.valid && s.result.kind == RES_END) begin
        current_elem_id = current_elem_id + 1;
        if ($urandom_range(0, 3) == 0) current_macro = macro_t'($urandom);
      end
    end
    read_everything();
  endtask

  // ---------------------------------------------------------------------------
  // Full log in continue mode, ERR read while fails arrive
  // ---------------------------------------------------------------------------
  task automatic full_log_test();
    int         fails;
    int         err_reads;
    int         phase;
    reg_data_t  err_address;
    reg_data_t  value;
    diag_stim_t s;

    current_halt_mode = 0;
    fails             = 60;
    err_reads         = 0;
    phase             = 0;
    for (int c = 0; c < fails + 8; c++) begin
      s = idle_stim();
      if (c < fails) begin
        s.valid  = 1;
        s.result = read_result(addr_t'(c + 'h100), 1);
      end
      s.read      = 1;
      s.read_addr = reg_addr_t'(REG_ERR_ADDR + phase);
      run_cycle(s);
      // The data words must belong to the record of the last ERR_ADDR read
      if (phase == 0) err_address = read_data;
      if (phase == 1 && err_address[31]) begin
        checks++;
        if (read_data[ADDR_W-1:0] !== err_address[ADDR_W-1:0])
          test_failed($sformatf("ERR_DATA0 %h does not match ERR_ADDR %h", read_data, err_address));
        err_reads++;
      end
      phase = (phase + 1) % 4;
    end
    expect_value("log count", log_count, LOG_DEPTH);
    read_reg(REG_OVERFLOW, value);
    expect_value("overflow", value, fails - LOG_DEPTH);
    expect_value("error", error, 1);
    expect_value("halted", halted, 0);
    read_reg(REG_ERR_ADDR, value);
    expect_value("ERR_ADDR address", value[ADDR_W-1:0], fails - 1 + 'h100);
    read_reg(REG_LOG_ADDR, value);
    expect_value("LOG_ADDR address", value[ADDR_W-1:0], 'h100);
    expect_value("coherent ERR reads", err_reads > 10, 1);
    read_everything();
  endtask

  // ---------------------------------------------------------------------------
  // Meeting rules
  // ---------------------------------------------------------------------------
  // A record driven in cycle c meets the controls driven in cycle c+1, so
  // each case drives the record and then the control in the next cycle.
  task automatic record_then_control(result_t r, diag_stim_t control);
    push_record(r);
    run_cycle(control);
    idle_cycles(1);
  endtask

  task automatic fill_log(int count);
    for (int i = 0; i < count; i++) push_record(read_result(addr_t'(i), 1));
    idle_cycles(2);
  endtask

  task automatic meeting_test();
    diag_stim_t c;
    reg_data_t  value;

    // Push and pop on a full log
    current_halt_mode = 0;
    fill_log(LOG_DEPTH);
    expect_value("full log count", log_count, LOG_DEPTH);
    c = idle_stim();
    c.pop = 1;
    record_then_control(read_result(addr_t'('h1234), 1), c);
    expect_value("count after push+pop on full", log_count, LOG_DEPTH);
    read_reg(REG_OVERFLOW, value);
    expect_value("overflow after push+pop on full", value, 0);
    read_reg(REG_LOG_ADDR, value);
    expect_value("head after push+pop on full", value[ADDR_W-1:0], 1);

    // Push and pop on an empty log
    c = idle_stim();
    c.clear = 1;
    run_cycle(c);
    idle_cycles(1);
    expect_value("count after clear", log_count, 0);
    c = idle_stim();
    c.pop = 1;
    record_then_control(read_result(addr_t'('h0777), 1), c);
    expect_value("count after push+pop on empty", log_count, 1);
    read_reg(REG_LOG_ADDR, value);
    expect_value("head after push+pop on empty", value[ADDR_W-1:0], 'h0777);

    // Clear and push on a full log with overflow counted
    fill_log(LOG_DEPTH + 3);
    read_reg(REG_OVERFLOW, value);
    expect_value("overflow before clear+push", value, 4);
    c = idle_stim();
    c.clear = 1;
    record_then_control(read_result(addr_t'('h0abc), 1), c);
    expect_value("count after clear+push", log_count, 1);
    read_reg(REG_OVERFLOW, value);
    expect_value("overflow after clear+push", value, 0);
    read_reg(REG_ERR_ADDR, value);
    expect_value("ERR valid after clear+push", value[31], 1);
    expect_value("ERR address after clear+push", value[ADDR_W-1:0], 'h0abc);

    // Clear, pop and push together
    c = idle_stim();
    c.clear = 1;
    c.pop = 1;
    record_then_control(read_result(addr_t'('h0def), 1), c);
    expect_value("count after clear+pop+push", log_count, 1);
    read_reg(REG_LOG_ADDR, value);
    expect_value("head after clear+pop+push", value[ADDR_W-1:0], 'h0def);

    // Clear and pop without a push, then clear alone drops ERR valid
    c = idle_stim();
    c.clear = 1;
    c.pop = 1;
    run_cycle(c);
    idle_cycles(1);
    expect_value("count after clear+pop", log_count, 0);
    read_reg(REG_ERR_ADDR, value);
    expect_value("ERR valid after clear", value[31], 0);

    // Histogram clear and increment
    push_record(program_result(4'd3, 0));
    push_record(program_result(4'd3, 0));
    idle_cycles(2);
    read_reg(reg_addr_t'(REG_HIST_BASE + 3), value);
    expect_value("bin 3 before clear", value, 2);
    c = idle_stim();
    c.hist_clear = 1;
    record_then_control(program_result(4'd3, 0), c);
    read_reg(reg_addr_t'(REG_HIST_BASE + 3), value);
    expect_value("bin 3 after clear+increment", value, 1);
    c = idle_stim();
    c.hist_clear = 1;
    record_then_control(program_result(4'd7, 1), c);
    read_reg(reg_addr_t'(REG_HIST_BASE + 3), value);
    expect_value("bin 3 after clear+failed program", value, 0);
    read_reg(reg_addr_t'(REG_HIST_BASE + 0), value);
    expect_value("bin 0 after clear+failed program", value, 1);
    read_reg(reg_addr_t'(REG_HIST_BASE + 7), value);
    expect_value("bin 7 after clear+failed program", value, 0);

    // ERR_ADDR read in the cycle a fail lands
    push_record(read_result(addr_t'('h0111), 1));
    push_record(read_result(addr_t'('h0222), 1));
    c           = idle_stim();
    c.read      = 1;
    c.read_addr = REG_ERR_ADDR;
    run_cycle(c);
    expect_value("ERR_ADDR read meeting a fail", read_data[ADDR_W-1:0], 'h0111);
    read_reg(REG_ERR_DATA0, value);
    expect_value("ERR_DATA0 read meeting a fail", value[ADDR_W-1:0], 'h0111);
    read_reg(REG_ERR_ADDR, value);
    expect_value("ERR_ADDR after the fail", value[ADDR_W-1:0], 'h0222);
    read_reg(REG_ERR_DATA0, value);
    expect_value("ERR_DATA0 after the fail", value[ADDR_W-1:0], 'h0222);

    // Continue or start meeting a fail in halt mode
    current_halt_mode = 1;
    c = idle_stim();
    c.cont = 1;
    record_then_control(read_result(addr_t'('h0333), 1), c);
    expect_value("halted after continue+fail", halted, 1);
    c = idle_stim();
    c.cont = 1;
    run_cycle(c);
    expect_value("halted after continue", halted, 0);
    c = idle_stim();
    c.start = 1;
    record_then_control(kind_result(RES_ERASE), c);
    expect_value("halted after start+fail", halted, 1);
    expect_value("error after start+fail", error, 1);
    c = idle_stim();
    c.start = 1;
    run_cycle(c);
    expect_value("halted after start", halted, 0);
    expect_value("error after start", error, 0);

    // Repaired word in halt mode: logged, no error, no halt
    c = idle_stim();
    c.clear = 1;
    run_cycle(c);
    push_record(kind_result(RES_REPAIRED));
    idle_cycles(2);
    expect_value("count after repaired", log_count, 1);
    expect_value("halted after repaired", halted, 0);
    expect_value("error after repaired", error, 0);

    // End clears halted
    push_record(kind_result(RES_TIMEOUT));
    idle_cycles(2);
    expect_value("halted after timeout", halted, 1);
    push_record(end_result(END_TIMEOUT));
    idle_cycles(1);
    expect_value("done after end", done, 1);
    expect_value("halted after end", halted, 0);
    expect_value("error after end", error, 1);

    read_everything();
  endtask

  // ---------------------------------------------------------------------------
  // Overflow saturation by a long stream
  // ---------------------------------------------------------------------------
  task automatic saturation_test();
    reg_data_t value;
    diag_stim_t s;
    longint unsigned total;

    current_halt_mode = 0;
    total = longint'(LOG_DEPTH) + longint'(OVERFLOW_MAX) + 3;
    s = idle_stim();
    s.valid = 1;
    s.result = read_result(addr_t'('h1fff), 1);
    for (longint unsigned i = 0; i < total; i++) begin
      s.result.addr = addr_t'(i);
      if (i == total - 4 || i == total - 2) begin
        s.read      = 1;
        s.read_addr = REG_OVERFLOW;
      end else begin
        s.read = 0;
      end
      run_cycle(s);
    end
    idle_cycles(2);
    expect_value("saturated", saturated, 1);
    read_reg(REG_OVERFLOW, value);
    expect_value("OVERFLOW count", value[OVERFLOW_W-1:0], OVERFLOW_MAX);
    expect_value("OVERFLOW saturated bit", value[31], 1);
    expect_value("fails logged plus counted", model.fails_logged + model.fails_counted,
                 LOG_DEPTH + OVERFLOW_MAX);
    read_reg(REG_ERR_ADDR, value);
    expect_value("ERR holds the last fail", value[ADDR_W-1:0], (total - 1) % (1 << ADDR_W));
    s = idle_stim();
    s.clear = 1;
    run_cycle(s);
    read_reg(REG_OVERFLOW, value);
    expect_value("OVERFLOW after clear", value, 0);
    expect_value("saturated after clear", saturated, 0);
    read_everything();
  endtask

  // ---------------------------------------------------------------------------
  // Fail on the record just before an end
  // ---------------------------------------------------------------------------
  task automatic fail_before_end_case(bit halt, result_t last, end_code_e code, bit error_expected);
    int count_before;
    reg_data_t value;
    current_halt_mode = halt;
    count_before = log_count;
    push_record(last);
    push_record(end_result(code));
    idle_cycles(1);
    // done is high now, and the log and ERR must already hold the fail
    expect_value("done", done, 1);
    expect_value("done code", done_code, code);
    expect_value("log count at done", log_count, count_before + 1);
    expect_value("error at done", error, error_expected);
    expect_value("halted at done", halted, 0);
    read_reg(REG_ERR_ADDR, value);
    expect_value("ERR address at done", value[ADDR_W-1:0], last.addr);
    expect_value("ERR valid at done", value[31], 1);
    run_cycle(idle_stim());
    expect_value("done is one cycle", done, 0);
    begin
      diag_stim_t s;
      s = idle_stim();
      s.start = 1;
      run_cycle(s);
    end
  endtask

  task automatic fail_before_end_test();
    result_t r;
    r = read_result(addr_t'('h0444), 1);
    fail_before_end_case(0, r, END_OK, 1);
    r = read_result(addr_t'('h0555), 1);
    fail_before_end_case(1, r, END_OK, 1);
    r = kind_result(RES_REPAIRED);
    fail_before_end_case(1, r, END_OK, 0);
    r = kind_result(RES_REPAIRED);
    fail_before_end_case(0, r, END_ABORTED, 0);
    r = kind_result(RES_REPAIRED);
    fail_before_end_case(0, r, END_NOT_SPARE, 1);
    r = program_result(4'd15, 1);
    fail_before_end_case(1, r, END_OK, 1);
    r = kind_result(RES_TIMEOUT);
    fail_before_end_case(1, r, END_TIMEOUT, 1);

    // End records alone: refusals and timeouts raise error, aborts do not
    for (int code = END_OK; code <= END_TIMEOUT; code++) begin
      diag_stim_t s;
      current_halt_mode = 0;
      push_record(end_result(end_code_e'(code)));
      idle_cycles(1);
      expect_value("done of a lone end", done, 1);
      expect_value("code of a lone end", done_code, code);
      expect_value("error of a lone end", error,
                   (code >= END_RESERVED_OP && code <= END_ZERO_TO_ONE) || code == END_TIMEOUT);
      s = idle_stim();
      s.start = 1;
      run_cycle(s);
      expect_value("error after start", error, 0);
    end
    read_everything();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("FAIL_PERCENT=%d", fail_percent)) fail_percent = 30;

    model             = new(MACRO_OFFSET);
    cycle_count       = 0;
    checks            = 0;
    watchdog_limit    = longint'(cycles) * 2 + 10000;
    current_macro     = macro_t'($urandom);
    current_elem_id   = 8'($urandom);
    current_halt_mode = 0;
    if (test_name == "saturation") watchdog_limit = longint'(OVERFLOW_MAX) + 100000;

    rst_n = 1'b0;
    drive(idle_stim());
    @(negedge clk);
    reset_dut(2);

    case (test_name)
      "random":          random_stream(cycles, 0);
      "random_reset":    random_stream(cycles, 1);
      "full_log":        full_log_test();
      "meeting":         meeting_test();
      "saturation":      saturation_test();
      "fail_before_end": fail_before_end_test();
      default:           test_failed($sformatf("unknown test %s", test_name));
    endcase

    model.report();
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A failing record valid in cycle c is pushed into the log in cycle c+1
  logic push_cycle = 1'b0;

  always @(posedge clk) begin
    automatic fail_type_e fail_type;
    push_cycle <= rst_n && result_valid && diag_model::is_fail(result, fail_type);
  end

  cover_log_push_pop :
  cover property (@(posedge clk) rst_n && push_cycle && log_pop);
  cover_log_clear_push :
  cover property (@(posedge clk) rst_n && push_cycle && log_clear);
  cover_err_read_on_fail :
  cover property (@(posedge clk) rst_n && push_cycle && read && read_addr == REG_ERR_ADDR);

endmodule
