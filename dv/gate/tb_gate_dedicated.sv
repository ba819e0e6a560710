// =============================================================================
// tb_gate_dedicated.sv: gate-level test of the dedicated netlist
// =============================================================================

module tb_gate_dedicated #(
    parameter int N_MACROS       = 4,
    parameter int SECTOR_BITS    = 6,
    parameter int ROW_BITS       = 7,
    parameter int COL_BITS       = 4,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 1024
);

  // ---------------------------------------------------------------------------
  // Geometry and test settings
  // ---------------------------------------------------------------------------
  localparam int T_HV = 2;
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int SECTOR_WORDS = 1 << OFFSET_BITS;
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int L_IDLE = T_ACC + 1;
  localparam int QUIET_CYCLES = 32;

  // Reset from power-up: the strobes fall at the first edge, and the held
  // pins are cleared at the second with busy low. A one-cycle reset leaves
  // the held pins at their power-up value.
  localparam int RESET_CYCLES = 2;
  localparam int PROGRAM_WORDS = 64;

  // Short pulses keep the program to a few seconds of simulation. The model
  // is given the same widths, so its thresholds move as at nominal widths.
  localparam int PULSE_WIDTH = 4;
  localparam int TEST_WRAPPER = N_MACROS - 1;
  localparam int TEST_SECTOR = 9 % SECTORS;
  localparam int OTHER_SECTOR = (TEST_SECTOR + 1) % SECTORS;
  localparam int BACKGROUND = 5;

  // System port commands
  localparam bit [3:0] SYS_STATUS = 4'd0;
  localparam bit [3:0] SYS_LOAD_RAM = 4'd1;
  localparam bit [3:0] SYS_WRITE_SPARE = 4'd2;
  localparam bit [3:0] SYS_READ_SPARE = 4'd3;
  localparam bit [3:0] SYS_START = 4'd4;
  localparam bit [3:0] SYS_WRAPPER_READ = 4'd6;
  localparam bit [3:0] SYS_WRAPPER_CONTROL = 4'd8;
  localparam bit [3:0] SYS_RESERVED = 4'd10;

  // Instruction opcodes
  localparam bit [3:0] INS_END = 4'd0;
  localparam bit [3:0] INS_SELECT = 4'd1;
  localparam bit [3:0] INS_WRITE_REG = 4'd2;
  localparam bit [3:0] INS_ELEMENT = 4'd3;

  // Wrapper register indices
  localparam int REG_START_ADDR = 'h00;
  localparam int REG_SIZE = 'h01;
  localparam int REG_PROG_WIDTH = 'h04;
  localparam int REG_SOFT_WIDTH = 'h05;
  localparam int REG_ERASE_WIDTH = 'h06;
  localparam int REG_ERASE_PRESCALE = 'h07;
  localparam int REG_ELEMENT = 'h0C;
  localparam int REG_STATUS = 'h11;
  localparam int REG_HIST0 = 'h20;

  // Element op codes
  localparam bit [2:0] OP_READ0 = 3'd0;
  localparam bit [2:0] OP_READ1 = 3'd1;
  localparam bit [2:0] OP_PROGRAM = 3'd2;
  localparam bit [2:0] OP_ERASE = 3'd3;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  logic                      sys_valid;
  logic                      sys_ready;
  logic [         3:0]       sys_cmd;
  logic [         1:0]       sys_wrapper;
  logic [         7:0]       sys_addr;
  logic [        31:0]       sys_wdata;
  logic                      sys_rsp_valid;
  logic                      sys_rsp_error;
  logic [        31:0]       sys_rdata;
  logic                      done;
  logic                      fail;
  logic                      halted;
  logic                      hsel;
  logic [        31:0]       haddr;
  logic [         1:0]       htrans;
  logic                      hwrite;
  logic                      hreadyout;
  logic                      hresp;
  logic [        63:0]       hrdata;
  logic [         7:0]       hrdata_check;

  logic [N_MACROS-1:0][16:0] flash_addr;
  logic [N_MACROS-1:0][71:0] flash_wdata;
  logic [N_MACROS-1:0]       flash_read;
  logic [N_MACROS-1:0][ 1:0] flash_margin;
  logic [N_MACROS-1:0]       flash_prog;
  logic [N_MACROS-1:0]       flash_erase;
  logic [N_MACROS-1:0]       flash_erase_mass;
  logic [N_MACROS-1:0]       flash_suspend;
  logic [N_MACROS-1:0][71:0] flash_rdata;
  logic [N_MACROS-1:0]       flash_busy;

  zmb_dedicated_top u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_sys_valid       (sys_valid),
      .o_sys_ready       (sys_ready),
      .i_sys_cmd         (sys_cmd),
      .i_sys_wrapper     (sys_wrapper),
      .i_sys_addr        (sys_addr),
      .i_sys_wdata       (sys_wdata),
      .o_sys_rsp_valid   (sys_rsp_valid),
      .o_sys_rsp_error   (sys_rsp_error),
      .o_sys_rdata       (sys_rdata),
      .i_hsel            (hsel),
      .i_haddr           (haddr),
      .i_htrans          (htrans),
      .i_hwrite          (hwrite),
      .i_hsize           (3'd3),
      .i_hburst          (3'd0),
      .i_hprot           (4'd1),
      .i_hwdata          (64'd0),
      .i_hready          (hreadyout),
      .o_hreadyout       (hreadyout),
      .o_hresp           (hresp),
      .o_hrdata          (hrdata),
      .o_hrdata_check    (hrdata_check),
      .o_flash_addr      (flash_addr),
      .o_flash_wdata     (flash_wdata),
      .o_flash_read      (flash_read),
      .o_flash_margin    (flash_margin),
      .o_flash_prog      (flash_prog),
      .o_flash_erase     (flash_erase),
      .o_flash_erase_mass(flash_erase_mass),
      .o_flash_suspend   (flash_suspend),
      .i_flash_rdata     (flash_rdata),
      .i_flash_busy      (flash_busy),
      .o_done            (done),
      .o_fail            (fail),
      .o_halted          (halted)
  );

  // ---------------------------------------------------------------------------
  // Flash macros
  // ---------------------------------------------------------------------------
  // The netlist's flops change their outputs in the time step of the clock
  // edge, with no delay. The pins therefore reach the models 1 ns late, so
  // that each model samples the values of the cycle before the edge, and the
  // model outputs come back 1 ns late for the same reason.
  for (genvar m = 0; m < N_MACROS; m++) begin : g_macro
    logic [16:0] addr;
    logic [71:0] wdata;
    logic        read;
    logic [ 1:0] margin;
    logic        prog;
    logic        erase;
    logic        erase_mass;
    logic        suspend;
    logic [71:0] rdata;
    logic        busy;

    assign #1 addr = flash_addr[m];
    assign #1 wdata = flash_wdata[m];
    assign #1 read = flash_read[m];
    assign #1 margin = flash_margin[m];
    assign #1 prog = flash_prog[m];
    assign #1 erase = flash_erase[m];
    assign #1 erase_mass = flash_erase_mass[m];
    assign #1 suspend = flash_suspend[m];
    assign #1 flash_rdata[m] = rdata;
    assign #1 flash_busy[m] = busy;

    zmb_flash_model #(
        .SECTOR_BITS(SECTOR_BITS),
        .ROW_BITS   (ROW_BITS),
        .COL_BITS   (COL_BITS),
        .T_ACC      (T_ACC),
        .T_HV       (T_HV),
        .MACRO_ID   (m)
    ) u_flash (
        .i_clk       (clk),
        .i_addr      (addr),
        .i_wdata     (wdata),
        .i_read      (read),
        .i_margin    (margin),
        .i_prog      (prog),
        .i_erase     (erase),
        .i_erase_mass(erase_mass),
        .i_suspend   (suspend),
        .o_rdata     (rdata),
        .o_busy      (busy)
    );
  end

  function automatic zmb_flash_pkg::zmb_flash_array flash(int m);
    return zmb_flash_pkg::flash_macros[m];
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned checks;
  int unsigned errors;

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void check_value(logic [31:0] seen, logic [31:0] expected, string what);
    check(seen === expected, $sformatf("%s: read %08h, expected %08h", what, seen, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // System port master
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge, and outputs are taken 1 ns after it,
  // once the netlist has settled.
  task automatic sys_access(logic [3:0] command, int wrapper, int address, logic [31:0] wdata,
                            output logic rsp_error, output logic [31:0] rdata);
    longint unsigned limit = cycle + 1000;
    @(negedge clk);
    sys_valid   = 1'b1;
    sys_cmd     = command;
    sys_wrapper = 2'(wrapper);
    sys_addr    = 8'(address);
    sys_wdata   = wdata;
    #1;
    while (sys_ready !== 1'b1 && cycle < limit) begin
      @(negedge clk);
      #1;
    end
    check(sys_ready === 1'b1, $sformatf("system command %0d not accepted", command));
    @(negedge clk);
    sys_valid = 1'b0;
    #1;
    while (sys_rsp_valid !== 1'b1 && cycle < limit) begin
      @(negedge clk);
      #1;
    end
    check(sys_rsp_valid === 1'b1, $sformatf("system command %0d without response", command));
    rsp_error = sys_rsp_error;
    rdata     = sys_rdata;
  endtask

  task automatic sys_ok(logic [3:0] command, int wrapper, int address, logic [31:0] wdata,
                        output logic [31:0] rdata);
    logic rsp_error;
    sys_access(command, wrapper, address, wdata, rsp_error, rdata);
    check(rsp_error === 1'b0, $sformatf(
          "system command %0d, wrapper %0d, address %02h: error response %b",
          command,
          wrapper,
          address,
          rsp_error
          ));
  endtask

  task automatic sys_command(logic [3:0] command, int wrapper, int address, logic [31:0] wdata);
    logic [31:0] rdata;
    sys_ok(command, wrapper, address, wdata, rdata);
  endtask

  task automatic sys_refused(logic [3:0] command, int wrapper, int address, string what);
    logic        rsp_error;
    logic [31:0] rdata;
    sys_access(command, wrapper, address, 32'd0, rsp_error, rdata);
    check(rsp_error === 1'b1, {what, ": no error response"});
  endtask

  task automatic wrapper_expect(int register, logic [31:0] expected, string name);
    logic [31:0] rdata;
    sys_ok(SYS_WRAPPER_READ, TEST_WRAPPER, register, 32'd0, rdata);
    check_value(rdata, expected, name);
  endtask

  // ---------------------------------------------------------------------------
  // AHB read master
  // ---------------------------------------------------------------------------
  // Returns the response and the number of data-phase cycles
  task automatic ahb_access(bit write, int macro, int word, output logic okay,
                            output logic [71:0] data, output int latency);
    @(negedge clk);
    while (hreadyout !== 1'b1) @(negedge clk);
    hsel   = 1'b1;
    htrans = 2'b10;
    hwrite = write;
    haddr  = {10'd0, 2'(macro), 17'(word), 3'd0};
    @(negedge clk);
    hsel    = 1'b0;
    htrans  = 2'b00;
    hwrite  = 1'b0;
    latency = 1;
    #1;
    while (hreadyout !== 1'b1) begin
      @(negedge clk);
      #1;
      latency++;
      if (latency > WATCHDOG_LIMIT + 16) break;
    end
    okay = (hresp === 1'b0);
    data = {hrdata_check, hrdata};
  endtask

  // A read of an idle macro takes exactly L_IDLE cycles, and one that
  // preempts a test at most L_IDLE + 4
  task automatic ahb_expect(int macro, int word, logic [71:0] expected, bit under_test,
                            string what);
    logic        okay;
    logic [71:0] data;
    int          latency;
    int          latency_limit;
    latency_limit = under_test ? L_IDLE + 4 : L_IDLE;
    ahb_access(1'b0, macro, word, okay, data, latency);
    check(okay === 1'b1, $sformatf("%s: ERROR response", what));
    check(data === expected, $sformatf("%s: read %018h, expected %018h", what, data, expected));
    check(latency <= latency_limit && (under_test || latency == L_IDLE), $sformatf(
          "%s: %0d data-phase cycles, L_idle %0d", what, latency, L_IDLE));
  endtask

  task automatic ahb_expect_error(bit write, int macro, int word, string what);
    logic        okay;
    logic [71:0] data;
    int          latency;
    ahb_access(write, macro, word, okay, data, latency);
    check(okay === 1'b0, $sformatf("%s: OKAY response", what));
    check(latency >= 2, $sformatf("%s: ERROR response of %0d cycles", what, latency));
  endtask

  // ---------------------------------------------------------------------------
  // Program words and expected words
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] element(bit down, bit [2:0] ops[$], int background, bit invert,
                                          int id);
    logic [31:0] word;
    word      = '0;
    word[0]   = down;
    word[2:1] = 2'(ops.size() - 1);
    foreach (ops[i]) word[3+3*i+:3] = ops[i];
    word[18:15] = 4'(background);
    word[19]    = invert;
    word[31:24] = 8'(id);
    return word;
  endfunction

  function automatic logic [31:0] write_reg(int register, int value);
    return {INS_WRITE_REG, 6'(register), 22'(value)};
  endfunction

  // Pattern k has bit i equal to bit k-1 of i
  function automatic logic [71:0] pattern(int background, bit invert);
    logic [71:0] word;
    word = '0;
    if (background > 0) begin
      for (int i = 0; i < 72; i++) word[i] = 1'((i >> (background - 1)) & 1);
    end
    return invert ? ~word : word;
  endfunction

  function automatic int word_address(int sector, int offset);
    return (sector << OFFSET_BITS) | offset;
  endfunction

  // Words of the sector as the macro model holds them
  task automatic check_model_words(int macro, int base, logic [71:0] expected);
    zmb_flash_pkg::zmb_flash_array cells = flash(macro);
    logic [71:0] held;
    for (int offset = 0; offset < SECTOR_WORDS; offset += SECTOR_WORDS / 8 + 3) begin
      held = cells.peek(17'(base + offset));
      check(held === expected, $sformatf(
            "macro %0d word %05h: model holds %018h, expected %018h",
            macro,
            base + offset,
            held,
            expected
            ));
    end
  endtask

  task automatic report_model(int macro);
    zmb_flash_pkg::zmb_flash_array cells = flash(macro);
    $display("macro %0d: %0d reads, %0d program pulses, %0d erase pulses", macro, cells.reads,
             cells.program_pulses, cells.erase_pulses);
  endtask

  // ---------------------------------------------------------------------------
  // Reset from unknown state
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    sys_valid   = 1'b0;
    sys_cmd     = '0;
    sys_wrapper = '0;
    sys_addr    = '0;
    sys_wdata   = '0;
    hsel        = 1'b0;
    haddr       = '0;
    htrans      = 2'b00;
    hwrite      = 1'b0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every control output must be known in every cycle after reset
  function automatic void check_known(string when);
    check(!$isunknown(flash_read), $sformatf("%s: o_flash_read %b", when, flash_read));
    check(!$isunknown(flash_prog), $sformatf("%s: o_flash_prog %b", when, flash_prog));
    check(!$isunknown(flash_erase), $sformatf("%s: o_flash_erase %b", when, flash_erase));
    check(!$isunknown(flash_erase_mass), $sformatf(
          "%s: o_flash_erase_mass %b", when, flash_erase_mass));
    check(!$isunknown(flash_suspend), $sformatf("%s: o_flash_suspend %b", when, flash_suspend));
    check(!$isunknown(flash_margin), $sformatf("%s: o_flash_margin %b", when, flash_margin));
    check(!$isunknown(hreadyout), $sformatf("%s: o_hreadyout %b", when, hreadyout));
    check(!$isunknown(hresp), $sformatf("%s: o_hresp %b", when, hresp));
    check(!$isunknown(sys_ready), $sformatf("%s: o_sys_ready %b", when, sys_ready));
    check(!$isunknown(sys_rsp_valid), $sformatf("%s: o_sys_rsp_valid %b", when, sys_rsp_valid));
    check(!$isunknown(sys_rsp_error), $sformatf("%s: o_sys_rsp_error %b", when, sys_rsp_error));
    check(!$isunknown(sys_rdata), $sformatf("%s: o_sys_rdata %h", when, sys_rdata));
    check(!$isunknown(done), $sformatf("%s: o_done %b", when, done));
    check(!$isunknown(fail), $sformatf("%s: o_fail %b", when, fail));
    check(!$isunknown(halted), $sformatf("%s: o_halted %b", when, halted));
  endfunction

  // Without a command no macro operation starts, and reset clears the pins
  function automatic void check_quiet(string when);
    logic [N_MACROS-1:0] strobes;
    strobes = flash_read | flash_prog | flash_erase | flash_erase_mass | flash_suspend;
    check(strobes === '0, $sformatf("%s: a strobe is high or unknown (%b)", when, strobes));
    check(flash_addr === '0 && flash_wdata === '0 && flash_margin === '0, $sformatf(
          "%s: address, write data or margin not cleared", when));
    check(sys_rsp_valid === 1'b0, $sformatf("%s: response without a command", when));
  endfunction

  task automatic test_reset_x();
    logic        okay;
    logic [71:0] data;
    logic [31:0] status;
    int          latency;

    reset_dut();
    for (int i = 0; i < QUIET_CYCLES; i++) begin
      @(negedge clk);
      #1;
      check_known($sformatf("cycle %0d after reset", i));
      check_quiet($sformatf("cycle %0d after reset", i));
    end

    // first transfers after reset
    sys_ok(SYS_STATUS, 0, 0, 32'd0, status);
    check(!$isunknown(status), $sformatf("status word after reset %08h", status));
    ahb_access(1'b0, 0, 0, okay, data, latency);
    check(okay === 1'b1, "first functional read after reset: ERROR response");
    check(!$isunknown(data), $sformatf("first functional read after reset: %018h", data));
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      #1;
      check_known($sformatf("cycle %0d after the first transfers", i));
    end
  endtask

  // ---------------------------------------------------------------------------
  // RAM program of two elements and functional reads
  // ---------------------------------------------------------------------------
  task automatic test_element();
    logic            [31:0] words         [$];
    logic            [31:0] rdata;
    logic            [31:0] element_erase;
    logic            [31:0] element_march;
    logic            [71:0] expected;
    logic            [71:0] erased;
    longint unsigned        start;
    longint unsigned        limit;
    int                     base;
    bit                     clean;

    erased        = '1;
    base          = word_address(TEST_SECTOR, 0);
    element_erase = element(1'b0, '{OP_ERASE}, 0, 1'b0, 'h31);
    element_march = element(1'b1, '{OP_READ1, OP_PROGRAM, OP_READ0}, BACKGROUND, 1'b1, 'h32);
    expected      = pattern(BACKGROUND, 1'b1);
    reset_dut();
    repeat (T_HV + 2) @(negedge clk);

    // program and set-up
    words.push_back({INS_SELECT, 24'd0, 4'(1 << TEST_WRAPPER)});
    words.push_back(write_reg(REG_START_ADDR, base));
    words.push_back(write_reg(REG_SIZE, 1));
    words.push_back(write_reg(REG_PROG_WIDTH, PULSE_WIDTH));
    words.push_back(write_reg(REG_SOFT_WIDTH, PULSE_WIDTH));
    words.push_back(write_reg(REG_ERASE_WIDTH, PULSE_WIDTH));
    words.push_back(write_reg(REG_ERASE_PRESCALE, 0));
    words.push_back({INS_ELEMENT, 28'd0});
    words.push_back(element_erase);
    words.push_back({INS_ELEMENT, 28'd0});
    words.push_back(element_march);
    for (int address = 0; address < PROGRAM_WORDS; address++)
      sys_command(SYS_LOAD_RAM, 0, address,
                  (address < words.size()) ? words[address] : {INS_END, 28'd0});

    sys_command(SYS_WRITE_SPARE, TEST_WRAPPER, TEST_SECTOR / 32, 32'(1) << (TEST_SECTOR % 32));
    sys_ok(SYS_READ_SPARE, TEST_WRAPPER, TEST_SECTOR / 32, 32'd0, rdata);
    check_value(rdata, 32'(1) << (TEST_SECTOR % 32), "spare map read back");
    sys_command(SYS_WRAPPER_CONTROL, TEST_WRAPPER, 0, 32'h18);
    sys_refused(SYS_RESERVED, 0, 0, "reserved command");
    sys_ok(SYS_STATUS, 0, 0, 32'd0, rdata);
    check_value(rdata & 32'h0000_FFFD, 32'd0, "status word before the start");
    for (int m = 0; m < N_MACROS; m++) flash(m).set_widths(PULSE_WIDTH, PULSE_WIDTH, PULSE_WIDTH);

    // run the RAM program, with functional reads while it runs
    sys_command(SYS_START, 0, 1, 32'd0);
    start = cycle;
    limit = cycle + 20 * SECTOR_WORDS * (T_ACC + T_HV + PULSE_WIDTH) + 4000;
    repeat (4 * SECTOR_WORDS) @(negedge clk);
    sys_ok(SYS_STATUS, 0, 0, 32'd0, rdata);
    check(rdata[0] === 1'b1 && rdata[1] === 1'b0, $sformatf(
          "status word %08h while the program runs", rdata));
    sys_refused(SYS_LOAD_RAM, 0, PROGRAM_WORDS - 1, "RAM load while the program runs");
    ahb_expect(TEST_WRAPPER, word_address(OTHER_SECTOR, 'h33), erased, 1'b1,
               "functional read of a test sector's neighbour");
    ahb_expect_error(1'b0, TEST_WRAPPER, base + 'h33, "functional read of the spare sector");
    while (done !== 1'b1 && cycle < limit) @(negedge clk);
    check(done === 1'b1, "program not done");
    $display("RAM program ended after %0d cycles", cycle - start);
    #1;
    check(fail === 1'b0 && halted === 1'b0, $sformatf(
          "program ended with fail %b, halted %b", fail, halted));

    // results
    sys_ok(SYS_STATUS, 0, 0, 32'd0, rdata);
    check_value(rdata, 32'h0000_0002, "status word after the program");
    wrapper_expect(REG_ELEMENT, element_march, "wrapper ELEMENT");
    sys_ok(SYS_WRAPPER_READ, TEST_WRAPPER, REG_STATUS, 32'd0, rdata);
    clean = rdata[0] === 1'b1 && rdata[1] === 1'b0 && rdata[3] === 1'b0;
    clean &= rdata[11:8] === 4'd0 && rdata[16:12] === 5'd0;
    check(clean, $sformatf("wrapper STATUS %08h after the program", rdata));
    wrapper_expect(REG_HIST0 + 1, 32'(SECTOR_WORDS), "wrapper HIST1");
    wrapper_expect(REG_HIST0, 32'd0, "wrapper HIST0");
    check(flash(TEST_WRAPPER).erase_pulses == 1, $sformatf(
          "%0d erase pulses", flash(TEST_WRAPPER).erase_pulses));
    check(flash(TEST_WRAPPER).program_pulses == SECTOR_WORDS, $sformatf(
          "%0d program pulses for %0d words", flash(TEST_WRAPPER).program_pulses, SECTOR_WORDS));
    check_model_words(TEST_WRAPPER, base, expected);

    // functional reads after the program
    ahb_expect(TEST_WRAPPER, base + 'h5C, expected, 1'b0, "functional read of a programmed word");
    ahb_expect(TEST_WRAPPER, base, expected, 1'b0, "functional read of the first word");
    if (N_MACROS < 4) ahb_expect_error(1'b0, N_MACROS, base, "functional read of a missing macro");
    ahb_expect_error(1'b1, TEST_WRAPPER, base, "functional write");

    report_model(TEST_WRAPPER);
    for (int m = 0; m < N_MACROS; m++)
      check(flash(m).protocol_errors == 0, $sformatf(
            "macro %0d: %0d protocol violations", m, flash(m).protocol_errors));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  string           test_name;
  longint unsigned cycle_limit;

  initial begin
    drive_idle();
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "element";
    $display("tb_gate_dedicated: test %s, %0d macros of %0d sectors of %0d words", test_name,
             N_MACROS, SECTORS, SECTOR_WORDS);

    case (test_name)
      "reset_x": test_reset_x();
      "element": test_element();
      default:   check(1'b0, {"unknown test ", test_name});
    endcase

    repeat (4) @(negedge clk);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
      $finish;
    end
    $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $fatal(1, "TEST FAILED: %0d of %0d checks failed", errors, checks);
  end

  // Hard stop for a run that hangs
  initial begin
    cycle_limit = 200_000;
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    wait (cycle == cycle_limit);
    $display("TEST FAILED: cycle limit %0d reached after %0d checks", cycle_limit, checks);
    $fatal(1, "TEST FAILED: cycle limit reached");
  end

  // ---------------------------------------------------------------------------
  // Flash model set-up
  // ---------------------------------------------------------------------------
  // The netlist starts from unknown state, so the models ignore their pins
  // until an edge has seen reset low, and are armed between edges.
  initial begin
    for (int m = 0; m < N_MACROS; m++) begin
      wait (zmb_flash_pkg::flash_macros[m] != null);
      zmb_flash_pkg::flash_macros[m].checks_armed = 1'b0;
    end
    @(posedge clk iff rst_n === 1'b0);
    @(negedge clk);
    for (int m = 0; m < N_MACROS; m++) zmb_flash_pkg::flash_macros[m].checks_armed = 1'b1;
  end

endmodule
