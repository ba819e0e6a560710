// =============================================================================
// tb_efuse_model.sv: eFuse macro model driven at its pins
// =============================================================================

module tb_efuse_model;

  import zmb_efuse_pkg::*;

  // ---------------------------------------------------------------------------
  // Model and pins
  // ---------------------------------------------------------------------------
  localparam int FUSE_BITS = 100;
  localparam int T_FUSE_ACC = 3;
  localparam int T_FUSE_REC = 2;
  localparam int T_SETUP_MIN = 3;
  localparam int T_HOLD_MIN = 3;
  localparam int PULSE_MIN = 3;
  localparam longint CYCLE_LIMIT = 100000;

  logic          clk = 1'b0;
  logic   [15:0] addr = '0;
  logic          read = 1'b0;
  logic          margin = 1'b0;
  logic   [31:0] rdata;
  logic          prog_en = 1'b0;
  logic          pulse = 1'b0;
  logic          busy;
  longint        cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  zmb_efuse_model #(
      .FUSE_BITS  (FUSE_BITS),
      .T_FUSE_ACC (T_FUSE_ACC),
      .T_FUSE_REC (T_FUSE_REC),
      .T_SETUP_MIN(T_SETUP_MIN),
      .T_HOLD_MIN (T_HOLD_MIN),
      .PULSE_MIN  (PULSE_MIN)
  ) u_efuse (
      .i_clk    (clk),
      .i_addr   (addr),
      .i_read   (read),
      .i_margin (margin),
      .o_rdata  (rdata),
      .i_prog_en(prog_en),
      .i_pulse  (pulse),
      .o_busy   (busy)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int checks = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  task automatic check_that(logic ok, string reason);
    checks++;
    if (ok !== 1'b1) fail(reason);
  endtask

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  // ---------------------------------------------------------------------------
  // Pin sequences
  // ---------------------------------------------------------------------------
  // Pins are set just after an edge and hold for that cycle
  task automatic next_cycle();
    @(posedge clk);
    #1;
    read = 1'b0;
  endtask

  task automatic idle(int count);
    repeat (count) next_cycle();
  endtask

  // Strobe, X until T_FUSE_ACC cycles later, then the word until the next strobe
  task automatic read_word(int word_addr, bit at_margin, output logic [31:0] word);
    addr   = 16'(word_addr);
    margin = at_margin;
    read   = 1'b1;
    for (int age = 1; age < T_FUSE_ACC; age++) begin
      next_cycle();
      @(negedge clk);
`ifndef VERILATOR
      check_that($isunknown(rdata), $sformatf("read data known %0d cycles after the strobe", age));
`endif
    end
    next_cycle();
    @(negedge clk);
    word = rdata;
    check_that(!$isunknown(word), "read data X when valid");
    next_cycle();
    next_cycle();
    @(negedge clk);
    check_that(rdata === word, "read data not held until the next strobe");
  endtask

  task automatic enable_on();
    prog_en = 1'b1;
    idle(T_SETUP_MIN);
  endtask

  task automatic enable_off();
    idle(T_HOLD_MIN);
    prog_en = 1'b0;
    next_cycle();
  endtask

  // Busy high through the pulse and T_FUSE_REC cycles after it
  task automatic pulse_fuse(int fuse, int width = PULSE_MIN);
    addr  = 16'(fuse);
    pulse = 1'b1;
    for (int step = 0; step < width; step++) begin
      @(negedge clk);
      check_that(busy === 1'b1, "busy low during a pulse");
      next_cycle();
    end
    pulse = 1'b0;
    for (int step = 0; step < T_FUSE_REC; step++) begin
      @(negedge clk);
      check_that(busy === 1'b1, "busy low in the recovery");
      next_cycle();
    end
    @(negedge clk);
    check_that(busy === 1'b0, "busy high after the recovery");
    next_cycle();
  endtask

  function automatic bit fuse_of(logic [31:0] word, int fuse);
    return word[fuse%32];
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Every fault kind read normally and at margin, pulse by pulse
  task automatic test_faults();
    logic [31:0] normal;
    logic [31:0] at_margin;
    u_efuse.preload(33, 1'b1);
    u_efuse.inject(34, PRE_BLOWN);
    u_efuse.inject(35, UNBLOWABLE);
    u_efuse.inject(36, WEAK, 3);
    u_efuse.inject(37, MARGIN_WEAK, 2);
    u_efuse.inject(38, FLAKY, 2);

    read_word(32, 1'b0, normal);
    read_word(32, 1'b1, at_margin);
    check_that(normal ==? 32'h0000_00?6 && normal[5:4] == 2'b00 && at_margin == 32'h0000_0006,
               "fresh word");
    check_that(u_efuse.blown_state(33) && u_efuse.blown_state(34) && !u_efuse.blown_state(38),
               "blown state before pulses");

    // one pulse on each of fuses 32 and 35 to 38
    enable_on();
    pulse_fuse(32);
    for (int fuse = 35; fuse <= 38; fuse++) pulse_fuse(fuse);
    read_word(32, 1'b0, normal);
    read_word(32, 1'b1, at_margin);
    check_that(normal[6:0] ==? 7'b?100111, $sformatf(
               "normal word after one pulse: %07b", normal[6:0]));
    check_that(at_margin[6:0] == 7'b0000111, $sformatf(
               "margin word after one pulse: %07b", at_margin[6:0]));

    // the second pulse settles the margin-weak and flaky fuses
    for (int fuse = 35; fuse <= 38; fuse++) pulse_fuse(fuse);
    read_word(32, 1'b1, at_margin);
    check_that(at_margin[6:0] == 7'b1100111, $sformatf(
               "margin word after two pulses: %07b", at_margin[6:0]));
    pulse_fuse(36);
    read_word(32, 1'b1, at_margin);
    check_that(at_margin[6:0] == 7'b1110111, "weak fuse after three pulses");
    enable_off();

    check_that(u_efuse.pulse_count(36) == 3 && u_efuse.pulse_count(35) == 2, "pulse counts");
    check_that(u_efuse.total_pulses() == 10, "total pulses");
    check_that(u_efuse.pulse_log.size() == 10 && u_efuse.pulse_log[0] == 32, "pulse log");
    check_that(u_efuse.blown_state(37) && !u_efuse.blown_state(35), "blown state after pulses");

    // fuses at and above FUSE_BITS read 0
    for (int fuse = 96; fuse < FUSE_BITS; fuse++) u_efuse.preload(fuse, 1'b1);
    read_word(96, 1'b0, normal);
    check_that(normal == 32'h0000_000F, "word across the end of the array");
  endtask

  // A flaky fuse reads both values when read normally, 0 at margin
  task automatic test_flaky();
    logic [31:0] word;
    int          ones = 0;
    u_efuse.inject(65, FLAKY);
    enable_on();
    pulse_fuse(65);
    for (int count = 0; count < 40; count++) begin
      read_word(64, 1'b0, word);
      ones += fuse_of(word, 65);
      read_word(64, 1'b1, word);
      check_that(fuse_of(word, 65) == 1'b0, "flaky fuse read 1 at margin");
    end
    enable_off();
    check_that(ones > 0 && ones < 40, $sformatf("flaky fuse read 1 in %0d of 40 reads", ones));
  endtask

  // Every kind of protocol error is counted once
  int expected_errors = 0;

  task automatic expect_errors(int added, string what);
    expected_errors += added;
    idle(T_FUSE_ACC + T_FUSE_REC + 2);
    check_that(u_efuse.errors == expected_errors, $sformatf(
               "%s: %0d errors, expected %0d", what, u_efuse.errors, expected_errors));
  endtask

  task automatic test_errors();
    u_efuse.errors_expected = 1'b1;

    // reads
    addr = 16'd0;
    read = 1'b1;
    next_cycle();
    read = 1'b1;
    expect_errors(1, "read before the data was valid");
    read = 1'b1;
    next_cycle();
    addr = 16'd32;
    next_cycle();
    addr = 16'd0;
    expect_errors(1, "address change in the access");
    read = 1'b1;
    next_cycle();
    margin = 1'b1;
    next_cycle();
    margin = 1'b0;
    expect_errors(1, "margin change in the access");
    addr = 16'd128;
    read = 1'b1;
    expect_errors(1, "read address above the array");
    addr = 16'd3;
    read = 1'b1;
    expect_errors(1, "read address not a word start");

    // pulses
    addr  = 16'd4;
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    expect_errors(PULSE_MIN, "pulse with the enable low, once per cycle");
    addr = 16'd5;
    prog_en = 1'b1;
    idle(T_SETUP_MIN - 1);
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    expect_errors(1, "pulse inside the setup");
    pulse = 1'b1;
    idle(PULSE_MIN - 1);
    pulse = 1'b0;
    expect_errors(1, "short pulse");
    pulse = 1'b1;
    next_cycle();
    addr = 16'd6;
    idle(PULSE_MIN);
    pulse = 1'b0;
    expect_errors(1, "address change in a pulse");
    addr  = 16'd0;
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    next_cycle();
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    expect_errors(1, "pulse in the recovery");
    pulse = 1'b1;
    next_cycle();
    read = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    expect_errors(1, "read in a pulse");
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    next_cycle();
    read = 1'b1;
    expect_errors(1, "read in the recovery");
    read = 1'b1;
    next_cycle();
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    expect_errors(1, "pulse before the read data was valid");
    addr  = 16'd100;
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    expect_errors(1, "pulse address above the array");

    // enable falls
    addr  = 16'd9;
    pulse = 1'b1;
    idle(PULSE_MIN);
    prog_en = 1'b0;
    next_cycle();
    pulse = 1'b0;
    expect_errors(2, "enable fall during a pulse, and the pulse cycle after it");
    prog_en = 1'b1;
    idle(T_SETUP_MIN);
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    idle(T_FUSE_REC);
    idle(T_HOLD_MIN - T_FUSE_REC - 1);
    prog_en = 1'b0;
    expect_errors(1, "enable fall inside the hold time");

    // a cut pulse and a fall in the recovery are aborts
    check_that(u_efuse.aborts == 0, "aborts before the cut");
    addr    = 16'd10;
    prog_en = 1'b1;
    idle(T_SETUP_MIN);
    pulse = 1'b1;
    idle(PULSE_MIN - 1);
    pulse   = 1'b0;
    prog_en = 1'b0;
    expect_errors(0, "cut pulse");
    check_that(u_efuse.aborts == 1 && u_efuse.last_pulse_cut, "cut pulse not an abort");
    check_that(u_efuse.pulse_count(10) == 0, "short cut pulse blew its fuse");
    check_that(u_efuse.pulse_count(4) == 0, "pulse with the enable low blew its fuse");
    prog_en = 1'b1;
    idle(T_SETUP_MIN);
    pulse = 1'b1;
    idle(PULSE_MIN);
    pulse = 1'b0;
    next_cycle();
    prog_en = 1'b0;
    expect_errors(0, "enable fall in the recovery");
    check_that(u_efuse.aborts == 2, "enable fall in the recovery not an abort");
    u_efuse.errors_expected = 1'b0;
    u_efuse.errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "faults";
    idle(2);

    case (test_name)
      "faults": test_faults();
      "flaky":  test_flaky();
      "errors": test_errors();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    idle(4);
    check_that(u_efuse.errors == 0, "protocol errors in the model");
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
