// =============================================================================
// tb_gate_shared.sv: gate-level test of the shared netlist
// =============================================================================

module tb_gate_shared #(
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

  // Short pulses keep the element to a few seconds of simulation. The model
  // is given the same widths, so its thresholds move as at nominal widths.
  localparam int PULSE_WIDTH = 4;
  localparam int TEST_MACRO = (N_MACROS > 1) ? 1 : 0;
  localparam int OTHER_MACRO = (TEST_MACRO + 1) % N_MACROS;
  localparam int TEST_SECTOR = 5 % SECTORS;
  localparam int OTHER_SECTOR = (TEST_SECTOR + 1) % SECTORS;
  localparam int OTHER_MACRO_SECTOR = (N_MACROS > 1) ? TEST_SECTOR : OTHER_SECTOR;
  localparam int BACKGROUND = 3;

  // Register word indices
  localparam int REG_START_ADDR = 'h00;
  localparam int REG_SIZE = 'h01;
  localparam int REG_MACRO = 'h02;
  localparam int REG_MODE = 'h03;
  localparam int REG_PROG_WIDTH = 'h04;
  localparam int REG_SOFT_WIDTH = 'h05;
  localparam int REG_ERASE_WIDTH = 'h06;
  localparam int REG_ERASE_PRESCALE = 'h07;
  localparam int REG_MAX_PULSES = 'h08;
  localparam int REG_ELEMENT = 'h0C;
  localparam int REG_CONTROL = 'h10;
  localparam int REG_STATUS = 'h11;
  localparam int REG_ERR_ADDR = 'h12;
  localparam int REG_OVERFLOW = 'h16;
  localparam int REG_LOG_ADDR = 'h18;
  localparam int REG_HIST0 = 'h20;
  localparam int REG_ELEMENT_STAGE = 'h30;
  localparam int REG_COMMAND = 'h31;
  localparam int REG_IRQ_ENABLE = 'h32;
  localparam int REG_INFO = 'h33;
  localparam int REG_SPARE_LO = 'h38;
  localparam int REG_SPARE_HI = 'h39;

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
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [        11:0]       paddr;
  logic [        31:0]       pwdata;
  logic [         3:0]       pstrb;
  logic [        31:0]       prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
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

  zmb_shared_top u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (3'd0),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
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
      .i_flash_busy      (flash_busy)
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
  // APB master
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge. Outputs of the access phase are taken
  // 1 ns after that edge, once the netlist has settled.
  task automatic apb_access(bit write, int index, logic [31:0] wdata, logic [3:0] strobes,
                            logic [2:0] page, output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = {page, 7'(index), 2'b00};
    pwdata  = wdata;
    pstrb   = strobes;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1, $sformatf("PREADY %b in the access phase", pready));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(int index, logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, index, wdata, 4'hF, 3'd0, rdata, error);
    check(error === 1'b0, $sformatf("write of register %02h: PSLVERR %b", index, error));
  endtask

  task automatic apb_read(int index, output logic [31:0] rdata);
    logic error;
    apb_access(1'b0, index, 32'd0, 4'h0, 3'd0, rdata, error);
    check(error === 1'b0, $sformatf("read of register %02h: PSLVERR %b", index, error));
  endtask

  task automatic apb_expect(int index, logic [31:0] expected, string name);
    logic [31:0] rdata;
    apb_read(index, rdata);
    check_value(rdata, expected, name);
  endtask

  task automatic apb_refused(int index, logic [31:0] wdata, logic [3:0] strobes, logic [2:0] page,
                             string what);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, index, wdata, strobes, page, rdata, error);
    check(error === 1'b1, {what, ": no PSLVERR"});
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
  // Elements and expected words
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

  task automatic wait_irq(longint unsigned budget, string what);
    longint unsigned limit = cycle + budget;
    @(negedge clk);
    while (irq !== 1'b1 && cycle < limit) @(negedge clk);
    check(irq === 1'b1, $sformatf("%s: no interrupt within %0d cycles", what, budget));
  endtask

  task automatic run_element(logic [31:0] word, longint unsigned budget, string what);
    logic [31:0] status;
    longint unsigned start;
    apb_write(REG_ELEMENT_STAGE, word);
    apb_write(REG_COMMAND, 32'd1);
    start = cycle;
    apb_expect(REG_ELEMENT, word, {what, ": ELEMENT"});
    wait_irq(budget, what);
    $display("%s %08h ended after %0d cycles", what, word, cycle - start);
    apb_read(REG_STATUS, status);
    check(status[0] === 1'b1, $sformatf("%s: STATUS %08h without finish", what, status));
    check(status[1] === 1'b0, $sformatf("%s: STATUS %08h with error", what, status));
    check(status[3] === 1'b0, $sformatf("%s: STATUS %08h still busy", what, status));
    check(status[11:8] === 4'd0, $sformatf("%s: end code %0d", what, status[11:8]));
    check(status[16:12] === 5'd0, $sformatf("%s: %0d fails logged", what, status[16:12]));
  endtask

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
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    hsel    = 1'b0;
    haddr   = '0;
    htrans  = 2'b00;
    hwrite  = 1'b0;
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
    check(!$isunknown(pready), $sformatf("%s: o_pready %b", when, pready));
    check(!$isunknown(pslverr), $sformatf("%s: o_pslverr %b", when, pslverr));
    check(!$isunknown(hreadyout), $sformatf("%s: o_hreadyout %b", when, hreadyout));
    check(!$isunknown(hresp), $sformatf("%s: o_hresp %b", when, hresp));
    check(!$isunknown(irq), $sformatf("%s: o_irq %b", when, irq));
  endfunction

  // Without a command no macro operation starts, and reset clears the pins
  function automatic void check_quiet(string when);
    logic [N_MACROS-1:0] strobes;
    strobes = flash_read | flash_prog | flash_erase | flash_erase_mass | flash_suspend;
    check(strobes === '0, $sformatf("%s: a strobe is high or unknown (%b)", when, strobes));
    check(flash_addr === '0 && flash_wdata === '0 && flash_margin === '0, $sformatf(
          "%s: address, write data or margin not cleared", when));
  endfunction

  task automatic test_reset_x();
    logic        okay;
    logic [71:0] data;
    logic [31:0] rdata;
    int          latency;

    reset_dut();
    for (int i = 0; i < QUIET_CYCLES; i++) begin
      @(negedge clk);
      #1;
      check_known($sformatf("cycle %0d after reset", i));
      check_quiet($sformatf("cycle %0d after reset", i));
    end

    // first transfers after reset
    apb_read(REG_STATUS, rdata);
    check(!$isunknown(rdata), $sformatf("STATUS after reset %08h", rdata));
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
  // Registers, one element pair and functional reads
  // ---------------------------------------------------------------------------
  task automatic test_march();
    logic [31:0] rdata;
    logic [31:0] info;
    logic [31:0] element_erase;
    logic [31:0] element_march;
    logic [71:0] expected;
    logic [71:0] erased;
    int          base;
    int          program_pulses;

    erased = '1;
    base   = word_address(TEST_SECTOR, 0);
    reset_dut();
    repeat (T_HV + 2) @(negedge clk);

    // identity and reset values
    info = {8'd1, 4'd0, 4'(COL_BITS), 4'(ROW_BITS), 4'(SECTOR_BITS), 5'd0, 3'(N_MACROS)};
    apb_expect(REG_INFO, info, "INFO");
    apb_expect(REG_START_ADDR, 32'd0, "START_ADDR after reset");
    apb_expect(REG_SIZE, 32'd1, "SIZE after reset");
    apb_expect(REG_MACRO, 32'd0, "MACRO after reset");
    apb_expect(REG_MODE, 32'd0, "MODE after reset");
    apb_expect(REG_PROG_WIDTH, 32'd512, "PROG_WIDTH after reset");
    apb_expect(REG_SOFT_WIDTH, 32'd128, "SOFT_WIDTH after reset");
    apb_expect(REG_ERASE_WIDTH, 32'd256, "ERASE_WIDTH after reset");
    apb_expect(REG_ERASE_PRESCALE, 32'd255, "ERASE_PRESCALE after reset");
    apb_expect(REG_MAX_PULSES, 32'h0000_0488, "MAX_PULSES after reset");
    apb_expect(REG_STATUS, 32'd0, "STATUS after reset");
    apb_expect(REG_LOG_ADDR, 32'd0, "LOG_ADDR with an empty log");
    apb_expect(REG_OVERFLOW, 32'd0, "OVERFLOW after reset");
    apb_expect(REG_SPARE_LO + 2 * TEST_MACRO, 32'd0, "SPARE_LO after reset");
    apb_expect('h34, 32'd0, "unmapped index 34");

    // writes, read back and refused
    apb_write(REG_START_ADDR, 32'hFFFF_FFFF);
    apb_expect(REG_START_ADDR, 32'h0001_FFFF, "START_ADDR unused bits");
    apb_write(REG_ELEMENT_STAGE, 32'hA5C3_5A3C);
    apb_expect(REG_ELEMENT_STAGE, 32'hA5C3_5A3C, "ELEMENT_STAGE");
    apb_refused(REG_INFO, 32'h0, 4'hF, 3'd0, "write to INFO");
    apb_refused(REG_MODE, 32'h1, 4'h3, 3'd0, "write with PSTRB 3");
    apb_refused(REG_MODE, 32'h1, 4'hF, 3'd1, "write with PADDR[11:9] set");
    apb_expect(REG_MODE, 32'd0, "MODE after refused writes");

    // set-up: one spare sector, short pulses, interrupt on finish and error
    apb_write(REG_START_ADDR, 32'(base));
    apb_write(REG_SIZE, 32'd1);
    apb_write(REG_MACRO, 32'(TEST_MACRO));
    apb_write(REG_PROG_WIDTH, 32'(PULSE_WIDTH));
    apb_write(REG_SOFT_WIDTH, 32'(PULSE_WIDTH));
    apb_write(REG_ERASE_WIDTH, 32'(PULSE_WIDTH));
    apb_write(REG_ERASE_PRESCALE, 32'd0);
    if (TEST_SECTOR < 32) apb_write(REG_SPARE_LO + 2 * TEST_MACRO, 32'(1) << TEST_SECTOR);
    else apb_write(REG_SPARE_HI + 2 * TEST_MACRO, 32'(1) << (TEST_SECTOR - 32));
    apb_write(REG_IRQ_ENABLE, 32'h3);
    apb_expect(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE");
    apb_write(REG_CONTROL, 32'h18);
    for (int m = 0; m < N_MACROS; m++) flash(m).set_widths(PULSE_WIDTH, PULSE_WIDTH, PULSE_WIDTH);
    check(irq === 1'b0, "interrupt before the first element");

    // erase the sector, then read it, program the background and read it back
    element_erase = element(1'b0, '{OP_ERASE}, 0, 1'b0, 'h11);
    run_element(element_erase, 4 * SECTOR_WORDS * T_ACC + 2000, "erase element");
    check(flash(TEST_MACRO).erase_pulses == 1, $sformatf(
          "erase element: %0d erase pulses", flash(TEST_MACRO).erase_pulses));

    element_march = element(1'b0, '{OP_READ1, OP_PROGRAM, OP_READ0}, BACKGROUND, 1'b0, 'h22);
    expected      = pattern(BACKGROUND, 1'b0);
    fork
      run_element(element_march, 16 * SECTOR_WORDS * (T_ACC + T_HV + PULSE_WIDTH) + 2000,
                  "march element");
      begin
        // functional reads while the element runs
        repeat (SECTOR_WORDS) @(negedge clk);
        apb_expect(REG_STATUS, 32'h0000_0008, "STATUS while the element runs");
        ahb_expect(TEST_MACRO, word_address(OTHER_SECTOR, 'h15), erased, 1'b1,
                   "functional read of a test sector's neighbour");
        ahb_expect_error(1'b0, TEST_MACRO, base + 'h15, "functional read of the spare sector");
      end
    join

    program_pulses = flash(TEST_MACRO).program_pulses;
    check(program_pulses == SECTOR_WORDS, $sformatf(
          "march element: %0d program pulses for %0d words", program_pulses, SECTOR_WORDS));
    apb_expect(REG_HIST0 + 1, 32'(SECTOR_WORDS), "HIST1");
    apb_expect(REG_HIST0, 32'd0, "HIST0");
    apb_read(REG_ERR_ADDR, rdata);
    check(rdata[31] === 1'b0, $sformatf("ERR_ADDR %08h valid after a clean element", rdata));
    check_model_words(TEST_MACRO, base, expected);

    // functional reads after the element
    ahb_expect(TEST_MACRO, base + 'h2A, expected, 1'b0, "functional read of a programmed word");
    ahb_expect(TEST_MACRO, base + SECTOR_WORDS - 1, expected, 1'b0,
               "functional read of the last word");
    ahb_expect(OTHER_MACRO, word_address(OTHER_MACRO_SECTOR, 'h2A), erased, 1'b0,
               "functional read of another macro");
    if (N_MACROS < 4) ahb_expect_error(1'b0, N_MACROS, base, "functional read of a missing macro");
    ahb_expect_error(1'b1, TEST_MACRO, base, "functional write");

    // the interrupt follows its enable
    apb_write(REG_IRQ_ENABLE, 32'h0);
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "interrupt after IRQ_ENABLE cleared");

    report_model(TEST_MACRO);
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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "march";
    $display("tb_gate_shared: test %s, %0d macros of %0d sectors of %0d words", test_name,
             N_MACROS, SECTORS, SECTOR_WORDS);

    case (test_name)
      "reset_x": test_reset_x();
      "march":   test_march();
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
