// =============================================================================
// tb_wrapper.sv: wrapper elements end to end on a small flash
// =============================================================================

module tb_wrapper;
  import zmb_pkg::*;

  localparam int N_MACROS = 2;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int T_ACC = 2;
  localparam int T_HV = 2;
  localparam int WATCHDOG_LIMIT = 200;

  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int SECTOR_WORDS = 1 << OFFSET_BITS;
  localparam int MACRO_WORDS = 1 << (SECTOR_BITS + OFFSET_BITS);
  localparam int TEST_CYCLES = 400000;
  localparam int ELEMENT_LIMIT = 20000;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                            rst_n;
  logic                            wir_write;
  element_t                        wir_data;
  logic                            wir_refused;
  logic                            reg_write;
  logic                            reg_read;
  reg_addr_t                       reg_addr;
  reg_data_t                       reg_wdata;
  reg_data_t                       reg_rdata;
  logic                            reg_refused;
  logic       [N_MACROS-1:0][63:0] spare_map;
  logic                            locked;
  logic                            finish;
  logic                            error;
  logic                            halted;
  macro_t                          macro;
  flash_req_t                      flash;
  flash_rsp_t                      flash_rsp;
  logic                            yield;

  zmb_wrapper #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_wir_write    (wir_write),
      .i_wir_data     (wir_data),
      .o_wir_refused  (wir_refused),
      .i_reg_write    (reg_write),
      .i_reg_read     (reg_read),
      .i_reg_read_addr(reg_addr),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_refused  (reg_refused),
      .i_spare_map    (spare_map),
      .o_locked       (locked),
      .o_finish       (finish),
      .o_error        (error),
      .o_halted       (halted),
      .o_macro        (macro),
      .o_flash        (flash),
      .i_flash        (flash_rsp),
      .i_preempt      (1'b0),
      .o_yield        (yield)
  );

  // ---------------------------------------------------------------------------
  // Flash responder
  // ---------------------------------------------------------------------------
  // Cells change only when a pulse ends, one pulse programs or erases fully,
  // and every margin reads the stored word. A stuck-at-0 mask on one word and a
  // stuck busy line give the fail and timeout cases.
  data_t                     mem             [MACRO_WORDS];
  int                        stuck_word;
  data_t                     stuck_mask;
  logic                      stuck_busy;

  logic                      read_d;
  int                        since_start;
  logic                      pulse_d;
  logic                      busy_d;
  logic  [ADDR_W+DATA_W+1:0] pins_d;
  logic                      prog_d;
  logic                      erase_d;
  addr_t                     pulse_addr;
  data_t                     pulse_wdata;
  logic                      pulse_mass;
  int                        hv_count;
  data_t                     rdata_r;

  int                        prog_length;
  int                        erase_length;
  int                        read_starts;
  int                        prog_pulses;
  int                        erase_pulses;
  int                        protocol_errors;
  int                        word_reads      [MACRO_WORDS];

  logic                      pulse_now;
  logic                      read_start;
  int                        word_index;

  assign pulse_now       = flash.prog | (flash.erase & ~flash.suspend);
  assign flash_rsp.busy  = stuck_busy | pulse_now | (hv_count != 0);
  assign flash_rsp.rdata = rdata_r;
  assign read_start      = flash.read && (!read_d || since_start >= T_ACC);
  assign word_index      = int'(flash.addr) % MACRO_WORDS;

  function automatic data_t stored_word(int index);
    data_t value;
    value = mem[index];
    if (index == stuck_word) value &= ~stuck_mask;
    return value;
  endfunction

  // Busy is judged in the cycle before a change
  always @(posedge clk) begin
    if (read_start && busy_d) begin
      protocol_errors++;
      $display("ERROR at %0t: read started while busy", $time);
    end
    if ((flash.prog && !prog_d || flash.erase && !erase_d) && busy_d) begin
      protocol_errors++;
      $display("ERROR at %0t: pulse raised while busy", $time);
    end
    if (busy_d && {flash.addr, flash.wdata, flash.margin} !== pins_d) begin
      protocol_errors++;
      $display("ERROR at %0t: address, data or margin changed after a busy cycle", $time);
    end
    if (flash.read && (flash.prog || flash.erase)) begin
      protocol_errors++;
      $display("ERROR at %0t: read during a pulse", $time);
    end

    // Reads, data valid in the last access cycle (T_ACC = 2)
    if (read_start) begin
      since_start = 1;
      read_starts++;
      word_reads[word_index]++;
      rdata_r <= (flash.margin == MARGIN_OVER_ERASE) ? '1 : stored_word(word_index);
    end else if (flash.read) begin
      since_start++;
    end
    read_d <= flash.read;

    // Pulses take effect when they end
    if (flash.prog && !prog_d) prog_pulses++;
    if (flash.erase && !erase_d) erase_pulses++;
    if (flash.prog) prog_length = prog_d ? prog_length + 1 : 1;
    if (flash.erase) erase_length = erase_d ? erase_length + 1 : 1;
    if (pulse_now) begin
      pulse_addr  <= flash.addr;
      pulse_wdata <= flash.wdata;
      pulse_mass  <= flash.erase_mass;
    end
    if (pulse_d && !pulse_now) begin
      if (prog_d) begin
        mem[int'(pulse_addr)%MACRO_WORDS] &= pulse_wdata;
      end else if (pulse_mass) begin
        for (int w = 0; w < MACRO_WORDS; w++) mem[w] = '1;
      end else begin
        for (int w = 0; w < SECTOR_WORDS; w++) begin
          mem[(int'(pulse_addr)/SECTOR_WORDS)*SECTOR_WORDS+w] = '1;
        end
      end
    end
    prog_d  <= flash.prog;
    erase_d <= flash.erase;
    pulse_d <= pulse_now;
    busy_d  <= flash_rsp.busy;
    pins_d  <= {flash.addr, flash.wdata, flash.margin};

    if (pulse_now) hv_count <= T_HV;
    else if (hv_count != 0) hv_count <= hv_count - 1;
  end

  // ---------------------------------------------------------------------------
  // Parallel port access
  // ---------------------------------------------------------------------------
  int errors;
  int checks;

  task automatic fail(string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
  endtask

  task automatic expect_value(string what, logic [71:0] seen, logic [71:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endtask

  // Inputs change at the falling edge and are sampled three steps before the
  // rising edge
  task automatic reg_write_word(reg_addr_t addr, reg_data_t data, logic refused);
    @(negedge clk);
    reg_write = 1'b1;
    reg_addr  = addr;
    reg_wdata = data;
    #3;
    expect_value($sformatf("refusal of write 0x%0h", addr), 72'(reg_refused), 72'(refused));
    @(negedge clk);
    reg_write = 1'b0;
  endtask

  task automatic reg_read_word(reg_addr_t addr, output reg_data_t data);
    @(negedge clk);
    reg_read = 1'b1;
    reg_addr = addr;
    @(negedge clk);
    reg_read = 1'b0;
    #3;
    data = reg_rdata;
  endtask

  task automatic check_reg(reg_addr_t addr, reg_data_t expected, reg_data_t mask = '1);
    reg_data_t data;
    reg_read_word(addr, data);
    expect_value($sformatf("register 0x%0h", addr), 72'(data & mask), 72'(expected & mask));
  endtask

  task automatic load_element(element_t element, logic refused);
    @(negedge clk);
    wir_write = 1'b1;
    wir_data  = element;
    #3;
    expect_value("WIR refusal", 72'(wir_refused), 72'(refused));
    @(negedge clk);
    wir_write = 1'b0;
  endtask

  task automatic wait_finish();
    int cycles;
    cycles = 0;
    while (!finish && cycles < ELEMENT_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
    checks++;
    if (!finish) fail("element did not finish");
    @(negedge clk);
  endtask

  task automatic wait_reads(int count);
    int cycles;
    cycles = 0;
    while (read_starts < count && cycles < ELEMENT_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  // STATUS word from its fields
  function automatic reg_data_t status_word(logic finish_bit, logic error_bit, logic halted_bit,
                                            logic busy_bit, logic refused_bit, logic aborted_bit,
                                            logic timeout_bit, end_code_e code, int log_count);
    reg_data_t value;
    value                      = '0;
    value[STATUS_FINISH]       = finish_bit;
    value[STATUS_ERROR]        = error_bit;
    value[STATUS_HALTED]       = halted_bit;
    value[STATUS_BUSY]         = busy_bit;
    value[STATUS_REFUSED]      = refused_bit;
    value[STATUS_ABORTED]      = aborted_bit;
    value[STATUS_TIMEOUT]      = timeout_bit;
    value[STATUS_END_CODE+:4]  = code;
    value[STATUS_LOG_COUNT+:5] = 5'(log_count);
    return value;
  endfunction

  function automatic element_t make_element(int op_count, logic [2:0] op0, logic [2:0] op1,
                                            logic [2:0] op2, int background, logic down,
                                            logic [7:0] id);
    element_t element;
    element             = '0;
    element.down        = down;
    element.op_count_m1 = 2'(op_count - 1);
    element.op[0]       = op0;
    element.op[1]       = op1;
    element.op[2]       = op2;
    element.background  = 4'(background);
    element.count_mode  = COUNT_BINARY;
    element.elem_id     = id;
    return element;
  endfunction

  // Background k: bit i is bit (k-1) of i, pattern 0 all zeros
  function automatic data_t pattern(int k);
    data_t value;
    for (int i = 0; i < DATA_W; i++) value[i] = (k == 0) ? 1'b0 : 1'((i >> (k - 1)) & 1);
    return value;
  endfunction

  // Row-fast binary walk: the row takes the low offset bits
  function automatic int row_fast_offset(int visit);
    return ((visit % (1 << ROW_BITS)) << COL_BITS) | (visit >> ROW_BITS);
  endfunction

  task automatic clear_counters();
    read_starts  = 0;
    prog_pulses  = 0;
    erase_pulses = 0;
    for (int w = 0; w < MACRO_WORDS; w++) word_reads[w] = 0;
  endtask

  task automatic expect_reads_once(int first_word, int words);
    int missing;
    missing = 0;
    for (int w = 0; w < MACRO_WORDS; w++) begin
      if ((w >= first_word && w < first_word + words) != (word_reads[w] == 1)) missing++;
    end
    expect_value("words read other than once each", 72'(missing), 72'd0);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : watchdog
    repeat (TEST_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "TEST FAILED: watchdog");
  end

  initial begin : stimulus
    reg_data_t data;
    element_t  element;
    int        range_first;
    int        range_words;

    errors          = 0;
    checks          = 0;
    protocol_errors = 0;
    stuck_word      = -1;
    stuck_mask      = '0;
    stuck_busy      = 1'b0;
    read_d          = 1'b0;
    prog_d          = 1'b0;
    erase_d         = 1'b0;
    pulse_d         = 1'b0;
    busy_d          = 1'b0;
    since_start     = 0;
    prog_length     = 0;
    erase_length    = 0;
    hv_count        = 0;
    rdata_r         = '0;
    for (int w = 0; w < MACRO_WORDS; w++) mem[w] = '1;
    clear_counters();
    rst_n     = 1'b0;
    wir_write = 1'b0;
    wir_data  = '0;
    reg_write = 1'b0;
    reg_read  = 1'b0;
    reg_addr  = '0;
    reg_wdata = '0;
    spare_map = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset values
    check_reg(REG_START_ADDR, 32'd0);
    check_reg(REG_SIZE, 32'd1);
    check_reg(REG_MACRO, 32'd0);
    check_reg(REG_MODE, 32'd0);
    check_reg(REG_PROG_WIDTH, 32'd512);
    check_reg(REG_SOFT_WIDTH, 32'd128);
    check_reg(REG_ERASE_WIDTH, 32'd256);
    check_reg(REG_ERASE_PRESCALE, 32'd255);
    check_reg(REG_MAX_PULSES, 32'h488);
    check_reg(REG_ELEMENT, 32'd0);
    check_reg(REG_CONTROL, 32'd0);
    check_reg(REG_STATUS, 32'd0);
    check_reg(6'h09, 32'd0);
    check_reg(6'h17, 32'd0);
    check_reg(6'h3F, 32'd0);

    // Read-only and unlisted words refuse without the sticky flag
    reg_write_word(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
    reg_write_word(REG_ELEMENT, 32'h1, 1'b1);
    reg_write_word(6'h0A, 32'h1, 1'b1);
    reg_write_word(REG_HIST_BASE, 32'h1, 1'b1);
    check_reg(REG_STATUS, 32'd0);

    // Field widths of the configuration registers
    for (int a = 0; a <= int'(REG_MAX_PULSES); a++) reg_write_word(6'(a), 32'hFFFF_FFFF, 1'b0);
    check_reg(REG_START_ADDR, 32'h1_FFFF);
    check_reg(REG_SIZE, 32'h7F);
    check_reg(REG_MACRO, 32'h3);
    check_reg(REG_MODE, 32'h1);
    check_reg(REG_PROG_WIDTH, 32'hFFFF);
    check_reg(REG_SOFT_WIDTH, 32'hFFFF);
    check_reg(REG_ERASE_WIDTH, 32'hFFFF);
    check_reg(REG_ERASE_PRESCALE, 32'hFFFF);
    check_reg(REG_MAX_PULSES, 32'hFFF);
    reg_write_word(REG_MODE, 32'h0, 1'b0);
    check_reg(REG_STATUS, 32'd0);

    // Configuration for the small macro: sectors 1 and 2 of macro 1
    range_first = SECTOR_WORDS;
    range_words = 2 * SECTOR_WORDS;
    reg_write_word(REG_START_ADDR, 32'(range_first), 1'b0);
    reg_write_word(REG_SIZE, 32'd2, 1'b0);
    reg_write_word(REG_MACRO, 32'd1, 1'b0);
    reg_write_word(REG_PROG_WIDTH, 32'd4, 1'b0);
    reg_write_word(REG_SOFT_WIDTH, 32'd2, 1'b0);
    reg_write_word(REG_ERASE_WIDTH, 32'd2, 1'b0);
    reg_write_word(REG_ERASE_PRESCALE, 32'd1, 1'b0);
    reg_write_word(REG_MAX_PULSES, 32'h0000_F234, 1'b0);
    check_reg(REG_MAX_PULSES, 32'h234);
    check_reg(REG_START_ADDR, 32'(range_first));
    check_reg(REG_MACRO, 32'd1);

    // Refused elements: reserved op, program outside the spare map, program on
    // unknown content, macro index past N_MACROS
    clear_counters();
    element = make_element(2, OP_READ0, 3'd5, OP_READ0, 1, 1'b0, 8'h11);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_RESERVED_OP, 0));
    check_reg(REG_ELEMENT, element);
    expect_value("error output", 72'(error), 72'd1);

    element = make_element(1, OP_PROGRAM, OP_READ0, OP_READ0, 1, 1'b0, 8'h12);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_NOT_SPARE, 0));

    spare_map[1] = 64'b0110;
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_ZERO_TO_ONE, 0));

    reg_write_word(REG_MACRO, 32'd2, 1'b0);
    element = make_element(1, OP_READ1, OP_READ0, OP_READ0, 0, 1'b0, 8'h13);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_BAD_MACRO, 0));
    reg_write_word(REG_MACRO, 32'd1, 1'b0);
    expect_value("flash accesses of refused elements",
                 72'(read_starts + prog_pulses + erase_pulses), 72'd0);

    // Read-only element over erased cells, with STATUS read in the start cycle
    // after an element that ended with an error
    clear_counters();
    element = make_element(1, OP_READ1, OP_READ0, OP_READ0, 0, 1'b1, 8'h21);
    load_element(element, 1'b0);
    reg_read = 1'b1;
    reg_addr = REG_STATUS;
    @(negedge clk);
    reg_read = 1'b0;
    #3;
    expect_value("STATUS in the start cycle", 72'(reg_rdata), 72'(status_word(
                 0, 0, 0, 1, 0, 0, 0, END_OK, 0)));
    expect_value("locked while running", 72'(locked), 72'd1);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
    expect_value("read-only reads", 72'(read_starts), 72'(range_words));
    expect_reads_once(range_first, range_words);
    expect_value("read-only pulses", 72'(prog_pulses + erase_pulses), 72'd0);

    // Erase, then read-1, program and read-0 at every word
    clear_counters();
    element = make_element(1, OP_ERASE, OP_READ0, OP_READ0, 0, 1'b0, 8'h31);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
    expect_value("erase pulses", 72'(erase_pulses), 72'd2);
    expect_value("erase pulse cycles", 72'(erase_length), 72'd4);
    expect_value("erase verify and over-erase reads", 72'(read_starts), 72'(2 * range_words));

    clear_counters();
    element = make_element(3, OP_READ1, OP_PROGRAM, OP_READ0, 1, 1'b0, 8'h32);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
    expect_value("program pulses", 72'(prog_pulses), 72'(range_words));
    expect_value("read-1, verify and read-0 reads", 72'(read_starts), 72'(3 * range_words));
    expect_value("programmed word", 72'(mem[range_first+5]), 72'(pattern(1)));
    expect_value("program pulse cycles", 72'(prog_length), 72'd4);
    expect_value("word outside the range", 72'(mem[0]), {72{1'b1}});
    check_reg(REG_HIST_BASE + 6'd1, 32'(range_words));
    check_reg(REG_HIST_BASE, 32'd0);
    reg_write_word(REG_CONTROL, 32'h10, 1'b0);
    check_reg(REG_HIST_BASE + 6'd1, 32'd0);

    // Halt mode: a stuck bit at the ninth visited word halts the read-0 element there
    clear_counters();
    stuck_word = range_first + row_fast_offset(8);
    stuck_mask = 72'h8;
    reg_write_word(REG_MODE, 32'd1, 1'b0);
    element = make_element(1, OP_READ0, OP_READ0, OP_READ0, 1, 1'b0, 8'h41);
    load_element(element, 1'b0);
    wait_reads(9);
    repeat (40) @(negedge clk);
    expect_value("reads when halted", 72'(read_starts), 72'd9);
    check_reg(REG_STATUS, status_word(0, 1, 1, 1, 0, 0, 0, END_OK, 1));
    expect_value("halted output", 72'(halted), 72'd1);
    check_reg(REG_ERR_ADDR, {1'b1, 3'd0, 4'd0, FAIL_READ, 2'd0, 2'd1, 17'(stuck_word)},
              32'h80FF_FFFF);
    check_reg(REG_ERR_DATA0, 32'(pattern(1) & ~stuck_mask));
    check_reg(REG_ERR_DATA2, {16'd0, 8'h41, 8'(pattern(1) >> 64)});
    check_reg(REG_LOG_EXP0, 32'(pattern(1)));

    // Refusals while locked, each setting the sticky flag, then continue
    load_element(make_element(1, OP_READ1, OP_READ0, OP_READ0, 0, 1'b0, 8'h99), 1'b1);
    check_reg(REG_STATUS, status_word(0, 1, 1, 1, 1, 0, 0, END_OK, 1));
    reg_write_word(REG_CONTROL, 32'h20, 1'b0);
    check_reg(REG_STATUS, status_word(0, 1, 1, 1, 0, 0, 0, END_OK, 1));
    reg_write_word(REG_SIZE, 32'd1, 1'b1);
    check_reg(REG_SIZE, 32'd2);
    check_reg(REG_ELEMENT, element);
    check_reg(REG_STATUS, status_word(0, 1, 1, 1, 1, 0, 0, END_OK, 1));
    reg_write_word(REG_CONTROL, 32'h20, 1'b0);
    check_reg(REG_STATUS, status_word(0, 1, 1, 1, 0, 0, 0, END_OK, 1));
    reg_write_word(REG_CONTROL, 32'h01, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_OK, 1));
    expect_value("reads after continue", 72'(read_starts), 72'(range_words));
    reg_write_word(REG_CONTROL, 32'h04, 1'b0);
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_OK, 0));

    // Continue and abort while unlocked are ignored
    reg_write_word(REG_CONTROL, 32'h03, 1'b0);
    repeat (4) @(negedge clk);
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_OK, 0));

    // Abort a read-0 element before it reaches the stuck word, which leaves the
    // content unknown, so a program element is refused afterwards
    reg_write_word(REG_MODE, 32'd0, 1'b0);

    // An abort written in the cycle of a WIR load finds the WIR unlocked and
    // is ignored, so the element runs to its end
    clear_counters();
    element = make_element(1, OP_READ0, OP_READ0, OP_READ0, 1, 1'b0, 8'h50);
    @(negedge clk);
    wir_write = 1'b1;
    wir_data  = element;
    reg_write = 1'b1;
    reg_addr  = REG_CONTROL;
    reg_wdata = 32'h02;
    @(negedge clk);
    wir_write = 1'b0;
    reg_write = 1'b0;
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_OK, 1));
    expect_value("reads with an abort before the load", 72'(read_starts), 72'(range_words));
    reg_write_word(REG_CONTROL, 32'h04, 1'b0);

    clear_counters();
    element = make_element(1, OP_READ0, OP_READ0, OP_READ0, 1, 1'b0, 8'h51);
    load_element(element, 1'b0);
    wait_reads(2);
    reg_write_word(REG_CONTROL, 32'h02, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 1, 0, END_ABORTED, 0));
    checks++;
    if (read_starts > 6) fail($sformatf("%0d reads after an abort at the second", read_starts));
    element = make_element(1, OP_PROGRAM, OP_READ0, OP_READ0, 1, 1'b0, 8'h52);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 0, END_ZERO_TO_ONE, 0));

    // Busy stuck high: the first access times out
    clear_counters();
    stuck_busy = 1'b1;
    element = make_element(1, OP_READ0, OP_READ0, OP_READ0, 1, 1'b0, 8'h61);
    load_element(element, 1'b0);
    wait_finish();
    stuck_busy = 1'b0;
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 1, END_TIMEOUT, 1));
    check_reg(REG_ERR_ADDR, {1'b1, 3'd0, 4'd0, FAIL_TIMEOUT, 2'd0, 2'd1, 17'(range_first)},
              32'h80FF_FFFF);
    expect_value("reads under stuck busy", 72'(read_starts), 72'd0);
    reg_write_word(REG_CONTROL, 32'h08, 1'b0);
    check_reg(REG_STATUS, status_word(1, 1, 0, 0, 0, 0, 1, END_TIMEOUT, 0));
    check_reg(REG_ERR_ADDR, 32'd0, 32'h8000_0000);

    // Zero widths act as one
    clear_counters();
    stuck_word = -1;
    reg_write_word(REG_ERASE_WIDTH, 32'd0, 1'b0);
    reg_write_word(REG_PROG_WIDTH, 32'd0, 1'b0);
    element = make_element(1, OP_ERASE, OP_READ0, OP_READ0, 0, 1'b0, 8'h65);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
    expect_value("erase pulse cycles at width 0", 72'(erase_length), 72'd2);
    element = make_element(1, OP_PROGRAM, OP_READ0, OP_READ0, 2, 1'b0, 8'h66);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
    expect_value("program pulse cycles at width 0", 72'(prog_length), 72'd1);
    expect_value("programmed word at width 0", 72'(mem[range_first+9]), 72'(pattern(2)));

    // An abort written in the cycle where the end record is processed is
    // ignored, so the content stays known and the same program is legal again
    element = make_element(1, OP_READ0, OP_READ0, OP_READ0, 2, 1'b0, 8'h67);
    load_element(element, 1'b0);
    while (!dut.diag_done) @(negedge clk);
    reg_write = 1'b1;
    reg_addr  = REG_CONTROL;
    reg_wdata = 32'h02;
    @(negedge clk);
    reg_write = 1'b0;
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
    element = make_element(1, OP_PROGRAM, OP_READ0, OP_READ0, 2, 1'b0, 8'h68);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));

    // Abort written in the start cycle
    clear_counters();
    element = make_element(1, OP_READ0, OP_READ0, OP_READ0, 2, 1'b0, 8'h69);
    load_element(element, 1'b0);
    reg_write = 1'b1;
    reg_addr  = REG_CONTROL;
    reg_wdata = 32'h02;
    @(negedge clk);
    reg_write = 1'b0;
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 1, 0, END_ABORTED, 0));
    checks++;
    if (read_starts > 2)
      fail($sformatf("%0d reads after an abort in the start cycle", read_starts));

    // Reset in the middle of an erase pulse, then a register access in the
    // first cycle after reset and a new element
    clear_counters();
    reg_write_word(REG_ERASE_WIDTH, 32'd40, 1'b0);
    element = make_element(1, OP_ERASE, OP_READ0, OP_READ0, 0, 1'b0, 8'h71);
    load_element(element, 1'b0);
    while (!flash.erase) @(negedge clk);
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    expect_value("strobes in reset", 72'({flash.read, flash.prog, flash.erase, flash.erase_mass}),
                 72'd0);
    @(negedge clk);
    rst_n     = 1'b1;
    reg_write = 1'b1;
    reg_addr  = REG_PROG_WIDTH;
    reg_wdata = 32'd6;
    #3;
    expect_value("refusal in the first cycle after reset", 72'(reg_refused), 72'd0);
    @(negedge clk);
    reg_write = 1'b0;
    check_reg(REG_PROG_WIDTH, 32'd6);
    check_reg(REG_STATUS, 32'd0);

    rst_n = 1'b0;
    @(negedge clk);
    rst_n    = 1'b1;
    reg_read = 1'b1;
    reg_addr = REG_PROG_WIDTH;
    @(negedge clk);
    reg_read = 1'b0;
    #3;
    expect_value("read in the first cycle after reset", 72'(reg_rdata), 72'd512);
    check_reg(REG_SIZE, 32'd1);
    check_reg(REG_ELEMENT, 32'd0);
    expect_value("lock after reset", 72'(locked), 72'd0);
    clear_counters();
    element = make_element(1, OP_READ1, OP_READ0, OP_READ0, 0, 1'b0, 8'h72);
    load_element(element, 1'b0);
    wait_finish();
    check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
    expect_value("reads after reset", 72'(read_starts), 72'(SECTOR_WORDS));

    // Histogram clear meeting a program count. The clear acts in the cycle
    // after its CONTROL write, so a count taken in the cycle of the write is
    // cleared and one taken in the next cycle is kept.
    reg_write_word(REG_MACRO, 32'd1, 1'b0);
    reg_write_word(REG_START_ADDR, 32'(range_first), 1'b0);
    reg_write_word(REG_PROG_WIDTH, 32'd4, 1'b0);
    reg_write_word(REG_ERASE_WIDTH, 32'd2, 1'b0);
    reg_write_word(REG_ERASE_PRESCALE, 32'd1, 1'b0);
    for (int lead = 0; lead < 2; lead++) begin
      element = make_element(1, OP_ERASE, OP_READ0, OP_READ0, 0, 1'b0, 8'(8'h73 + 2 * lead));
      load_element(element, 1'b0);
      wait_finish();
      element = make_element(1, OP_PROGRAM, OP_READ0, OP_READ0, 3, 1'b0, 8'(8'h74 + 2 * lead));
      load_element(element, 1'b0);
      while (!(dut.result_valid && dut.result_record.kind == RES_PROGRAM)) @(negedge clk);
      if (lead == 0) @(negedge clk);
      reg_write = 1'b1;
      reg_addr  = REG_CONTROL;
      reg_wdata = 32'h10;
      @(negedge clk);
      reg_write = 1'b0;
      wait_finish();
      check_reg(REG_STATUS, status_word(1, 0, 0, 0, 0, 0, 0, END_OK, 0));
      check_reg(REG_HIST_BASE + 6'd1, 32'(SECTOR_WORDS - 1 + lead));
    end

    repeat (10) @(negedge clk);
    expect_value("flash protocol errors", 72'(protocol_errors), 72'd0);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", errors, checks);
      $fatal(1, "TEST FAILED: %0d mismatches", errors);
    end
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
