// =============================================================================
// tb_controller_top.sv: dedicated top with flash models, system port only
// =============================================================================

module tb_controller_top;
  import zmb_pkg::*;
  import zmb_flash_pkg::*;

  localparam int N_MACROS = 4;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int T_ACC = 2;
  localparam int T_HV = 2;
  localparam int WATCHDOG_LIMIT = 128;
  localparam int WORDS = 1 << (SECTOR_BITS + ROW_BITS + COL_BITS);
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int WATCHDOG_CYCLES = 3000000;

  localparam logic [3:0] CMD_STATUS = 4'd0;
  localparam logic [3:0] CMD_LOAD_RAM = 4'd1;
  localparam logic [3:0] CMD_WRITE_SPARE = 4'd2;
  localparam logic [3:0] CMD_START = 4'd4;
  localparam logic [3:0] CMD_RESUME = 4'd5;
  localparam logic [3:0] CMD_WRAPPER_READ = 4'd6;
  localparam logic [3:0] CMD_WRAPPER_CONTROL = 4'd8;
  localparam logic [3:0] CMD_LINK_RESET = 4'd9;

  localparam int STATUS_DONE = 1;
  localparam int STATUS_FAIL = 2;
  localparam int STATUS_HALTED = 3;

  // Pulse widths of the test programs, in cycles
  localparam int PROG_CYCLES = 8;
  localparam int SOFT_CYCLES = 4;
  localparam int ERASE_CYCLES = 4;

  // ---------------------------------------------------------------------------
  // Clock, DUT and macros
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                      rst_n;
  logic                      sys_valid;
  logic                      sys_ready;
  logic [         3:0]       sys_cmd;
  logic [         1:0]       sys_wrapper;
  logic [         7:0]       sys_addr;
  logic [        31:0]       sys_wdata;
  logic                      sys_rsp_valid;
  logic                      sys_rsp_error;
  logic [        31:0]       sys_rdata;
  logic                      hsel;
  logic [        31:0]       haddr;
  logic [         1:0]       htrans;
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
  logic                      done;
  logic                      fail;
  logic                      controller_halted;

  zmb_dedicated_top #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) dut (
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
      .i_hwrite          (1'b0),
      .i_hsize           (3'd3),
      .i_hburst          (3'd0),
      .i_hprot           (4'd0),
      .i_hwdata          (64'd0),
      .i_hready          (1'b1),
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
      .o_halted          (controller_halted)
  );

  for (genvar m = 0; m < N_MACROS; m++) begin : g_macro
    zmb_flash_model #(
        .SECTOR_BITS(SECTOR_BITS),
        .ROW_BITS   (ROW_BITS),
        .COL_BITS   (COL_BITS),
        .T_ACC      (T_ACC),
        .T_HV       (T_HV),
        .MACRO_ID   (m)
    ) u_flash (
        .i_clk       (clk),
        .i_addr      (flash_addr[m]),
        .i_wdata     (flash_wdata[m]),
        .i_read      (flash_read[m]),
        .i_margin    (flash_margin[m]),
        .i_prog      (flash_prog[m]),
        .i_erase     (flash_erase[m]),
        .i_erase_mass(flash_erase_mass[m]),
        .i_suspend   (flash_suspend[m]),
        .o_rdata     (flash_rdata[m]),
        .o_busy      (flash_busy[m])
    );
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic fail_test(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  int checks = 0;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) fail_test(what);
  endtask

  task automatic check_word(input logic [31:0] seen, input logic [31:0] expected,
                            input string what);
    checks++;
    if (seen !== expected) begin
      fail_test($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic zmb_flash_array cells(input int m);
    return zmb_flash_pkg::flash_macros[m];
  endfunction

  task automatic sys(input logic [3:0] cmd, input int wrapper, input logic [7:0] addr,
                     input logic [31:0] wdata, output logic [31:0] rdata, output logic rsp_error);
    int waited;
    @(negedge clk);
    sys_valid   = 1'b1;
    sys_cmd     = cmd;
    sys_wrapper = 2'(wrapper);
    sys_addr    = addr;
    sys_wdata   = wdata;
    while (!sys_ready) @(negedge clk);
    @(negedge clk);
    sys_valid = 1'b0;
    waited    = 0;
    while (!sys_rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) fail_test("no system port response");
    end
    rdata     = sys_rdata;
    rsp_error = sys_rsp_error;
  endtask

  task automatic sys_ok(input logic [3:0] cmd, input int wrapper, input logic [7:0] addr,
                        input logic [31:0] wdata, output logic [31:0] rdata);
    logic rsp_error;
    sys(cmd, wrapper, addr, wdata, rdata, rsp_error);
    checks++;
    if (rsp_error) fail_test($sformatf("command %0d wrapper %0d refused", cmd, wrapper));
  endtask

  task automatic wrapper_read(input int wrapper, input reg_addr_t register,
                              output logic [31:0] rdata);
    sys_ok(CMD_WRAPPER_READ, wrapper, 8'(register), 32'd0, rdata);
  endtask

  // Single AHB read, address phase in the next cycle
  task automatic ahb_read(input int macro, input logic [16:0] word, output logic [71:0] rdata,
                          output logic rsp_error);
    int waited;
    @(negedge clk);
    hsel   = 1'b1;
    htrans = 2'b10;
    haddr  = {10'd0, 2'(macro), word, 3'd0};
    @(negedge clk);
    hsel   = 1'b0;
    htrans = 2'b00;
    waited = 0;
    while (!hreadyout) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) fail_test("AHB read never completed");
    end
    rdata     = {hrdata_check, hrdata};
    rsp_error = hresp;
  endtask

  // ---------------------------------------------------------------------------
  // Test program
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] op_select(input logic [3:0] mask);
    return {4'd1, 24'd0, mask};
  endfunction

  function automatic logic [31:0] op_write_reg(input reg_addr_t register, input logic [21:0] value);
    return {4'd2, register, value};
  endfunction

  function automatic logic [31:0] op_branch_fail(input logic [5:0] target);
    return {4'd7, 22'd0, target};
  endfunction

  function automatic element_t make_element(input logic [7:0] id, input logic down,
                                            input logic [2:0] op0, input logic [2:0] op1,
                                            input int op_count, input logic [3:0] background);
    element_t value;
    value             = '0;
    value.elem_id     = id;
    value.count_mode  = COUNT_BINARY;
    value.background  = background;
    value.op[0]       = op0;
    value.op[1]       = op1;
    value.op_count_m1 = 2'(op_count - 1);
    value.down        = down;
    return value;
  endfunction

  localparam logic [31:0] OP_ELEMENT = {4'd3, 28'd0};
  localparam logic [31:0] OP_END = 32'd0;

  element_t erase_element;

  // Erase, then read-1 and program background 1 upwards, then read-0 downwards.
  // A failing run sets MODE back to 0 on every wrapper as a marker.
  task automatic load_test_program(input logic halt_mode);
    logic [31:0] words [64];
    logic [31:0] rdata;
    for (int i = 0; i < 64; i++) words[i] = OP_END;
    erase_element = make_element(8'd1, 1'b0, OP_ERASE, OP_READ0, 1, 4'd0);
    words[0] = op_select(4'hF);
    words[1] = op_write_reg(REG_SIZE, 22'(SECTORS));
    words[2] = op_write_reg(REG_PROG_WIDTH, 22'(PROG_CYCLES));
    words[3] = op_write_reg(REG_SOFT_WIDTH, 22'(SOFT_CYCLES));
    words[4] = op_write_reg(REG_ERASE_WIDTH, 22'(ERASE_CYCLES));
    words[5] = op_write_reg(REG_ERASE_PRESCALE, 22'd0);
    words[6] = op_write_reg(REG_MODE, {21'd0, halt_mode});
    words[7] = OP_ELEMENT;
    words[8] = erase_element;
    words[9] = OP_ELEMENT;
    words[10] = make_element(8'd2, 1'b0, OP_READ1, OP_PROGRAM, 2, 4'd1);
    words[11] = OP_ELEMENT;
    words[12] = make_element(8'd3, 1'b1, OP_READ0, OP_READ0, 1, 4'd1);
    words[13] = op_branch_fail(6'd16);
    words[14] = OP_END;
    words[16] = op_write_reg(REG_MODE, 22'd0);
    words[17] = OP_END;
    for (int i = 0; i < 64; i++) sys_ok(CMD_LOAD_RAM, 0, 8'(i), words[i], rdata);
  endtask

  task automatic prepare_macros();
    logic [31:0] rdata;
    for (int k = 0; k < N_MACROS; k++) begin
      sys_ok(CMD_WRITE_SPARE, k, 8'd0, 32'((64'd1 << SECTORS) - 1), rdata);
      cells(k).set_widths(PROG_CYCLES, SOFT_CYCLES, ERASE_CYCLES);
      cells(k).close_pending();
      cells(k).clear_counters();
    end
  endtask

  task automatic wait_end_or_halt(input int limit);
    int waited;
    waited = 0;
    while (!done && !controller_halted) begin
      @(negedge clk);
      waited++;
      if (waited > limit) fail_test("program neither ended nor halted");
    end
  endtask

  task automatic check_clean_macro(input int m);
    zmb_flash_array array;
    array = cells(m);
    check(array.protocol_errors == 0, $sformatf("macro %0d protocol errors", m));
    check(array.reads_by_margin[MARGIN_NORMAL] == 2 * WORDS, $sformatf(
          "macro %0d normal reads %0d", m, array.reads_by_margin[MARGIN_NORMAL]));
    check(array.program_pulses == WORDS, $sformatf(
          "macro %0d program pulses %0d", m, array.program_pulses));
    check(array.erase_pulses == SECTORS, $sformatf(
          "macro %0d erase pulses %0d", m, array.erase_pulses));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Four macros in parallel from the RAM, no fault
  task automatic test_program();
    logic [31:0] rdata;
    prepare_macros();
    load_test_program(1'b0);
    sys_ok(CMD_START, 0, 8'd1, 32'd0, rdata);
    wait_end_or_halt(200000);
    check(done && !fail && !controller_halted, "clean run did not end cleanly");
    for (int m = 0; m < N_MACROS; m++) check_clean_macro(m);
    wrapper_read(0, REG_MODE, rdata);
    check_word(rdata, 32'd0, "MODE");
    wrapper_read(3, REG_SIZE, rdata);
    check_word(rdata, 32'(SECTORS), "SIZE written over the link");
  endtask

  // Halt mode, cell of macro 2 stuck at 0: the erase, the read-1 and the read-0
  // of background 1 (bit 5 of word 0x29 is 1) each halt once
  task automatic test_halt();
    localparam logic [16:0] VICTIM = 17'h29;
    localparam int VICTIM_BIT = 5;
    zmb_flash_fault        fault;
    logic           [31:0] rdata;
    logic           [31:0] status;
    int                    halts;
    macro_t                err_macro;

    prepare_macros();
    fault             = new();
    fault.kind        = FAULT_SA;
    fault.victim_addr = VICTIM;
    fault.victim_bit  = VICTIM_BIT;
    fault.stuck_value = 1'b0;
    cells(2).add_fault(fault);
    load_test_program(1'b1);
    sys_ok(CMD_START, 0, 8'd1, 32'd0, rdata);

    halts = 0;
    wait_end_or_halt(200000);
    check(controller_halted, "no halt on the stuck cell");
    while (!done) begin
      halts++;
      sys_ok(CMD_STATUS, 0, 8'd0, 32'd0, status);
      check(status[STATUS_HALTED] && status[7:4] == 4'b0100, "halted wrapper field");
      wrapper_read(2, REG_STATUS, rdata);
      check(rdata[STATUS_HALTED] && rdata[STATUS_BUSY], "wrapper status over the link");
      wrapper_read(2, REG_ERR_ADDR, rdata);
      check_word({15'd0, rdata[16:0]}, {15'd0, VICTIM}, "ERR_ADDR address");
      check(rdata[31], "ERR_ADDR valid");
      err_macro = rdata[18:17];
      wrapper_read(2, REG_ERR_DATA0, rdata);
      // background 1 has bit i equal to bit 0 of i, so its low word is 0xAAAAAAAA
      check_word(rdata, (halts == 3 ? 32'hAAAA_AAAA : 32'hFFFF_FFFF) & ~(32'd1 << VICTIM_BIT),
                 "ERR_DATA0");
      wrapper_read(2, REG_LOG_ADDR, rdata);
      check(rdata[31] && rdata[16:0] == VICTIM, "log head");
      if (halts == 1) begin
        wrapper_read(2, REG_ELEMENT, rdata);
        check_word(rdata, erase_element, "WIR while halted");
      end
      sys_ok(CMD_WRAPPER_CONTROL, 2, 8'd0, 32'(1 << CONTROL_CONTINUE), rdata);
      sys_ok(CMD_RESUME, 0, 8'd0, 32'd0, rdata);
      wait_end_or_halt(200000);
      check(halts < 4, "too many halts");
    end
    check(halts == 3, $sformatf("%0d halts, expected 3", halts));
    check(fail, "fail not set");
    wrapper_read(1, REG_MODE, rdata);
    check_word(rdata, 32'd0, "BRANCH_FAIL marker");
    for (int m = 0; m < N_MACROS; m++) begin
      if (m != 2) check_clean_macro(m);
    end
    check(cells(2).protocol_errors == 0, "macro 2 protocol errors");
    check_word(32'(err_macro), 32'd2, "ERR_ADDR macro index");
  endtask

  // Link reset of one wrapper mid-element ends the wait on it, and an AHB read
  // of its macro follows in the first cycle of the link reset
  task automatic test_link_reset();
    localparam logic [16:0] AHB_WORD = 17'h45;
    logic [71:0] ahb_data;
    logic        ahb_error;
    logic [31:0] rdata;
    logic [31:0] status;
    int          waited;

    prepare_macros();
    load_test_program(1'b0);
    sys_ok(CMD_START, 0, 8'd1, 32'd0, rdata);

    // wait for a program pulse of the read-program element on macro 1
    waited = 0;
    while (!flash_prog[1]) begin
      @(negedge clk);
      waited++;
      if (waited > 100000) fail_test("no program pulse on macro 1");
    end
    fork
      sys_ok(CMD_LINK_RESET, 1, 8'd0, 32'd0, rdata);
      begin
        while (dut.link_rst_n[1]) @(negedge clk);
        ahb_read(1, AHB_WORD, ahb_data, ahb_error);
      end
    join
    check(!ahb_error, "AHB read after the link reset refused");
    check(ahb_data == cells(1).peek(AHB_WORD), "AHB read data after the link reset");
    wait_end_or_halt(200000);
    check(done && fail, "link reset run did not end with fail");
    sys_ok(CMD_STATUS, 0, 8'd0, 32'd0, status);
    check(status[11:8] == 4'b0010, "incomplete field");
    for (int m = 0; m < N_MACROS; m++) begin
      check(cells(m).protocol_errors == 0, $sformatf("macro %0d protocol errors", m));
      if (m != 1) check_clean_macro(m);
    end
    wrapper_read(1, REG_SIZE, rdata);
    check_word(rdata, 32'd1, "SIZE of the reset wrapper");

    // the next START takes wrapper 1 back
    prepare_macros();
    sys_ok(CMD_START, 0, 8'd1, 32'd0, rdata);
    wait_end_or_halt(200000);
    check(done && !fail, "rerun after link reset");
    for (int m = 0; m < N_MACROS; m++) check_clean_macro(m);
  endtask

  // ROM program on small macros, every sector spare
  task automatic test_rom();
    logic [31:0] rdata;
    prepare_macros();
    for (int m = 0; m < N_MACROS; m++) begin
      zmb_flash_array array;
      array            = cells(m);
      array.log_enable = 1'b0;
      array.set_widths(512, 128, 65536);
    end
    sys_ok(CMD_START, 0, 8'd0, 32'd0, rdata);
    wait_end_or_halt(2500000);
    check(done && !fail && !controller_halted, "ROM program did not end cleanly");
    for (int m = 0; m < N_MACROS; m++) begin
      check(cells(m).protocol_errors == 0, $sformatf("macro %0d protocol errors", m));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    sys_valid   = 1'b0;
    sys_cmd     = 4'd0;
    sys_wrapper = 2'd0;
    sys_addr    = 8'd0;
    sys_wdata   = 32'd0;
    hsel        = 1'b0;
    haddr       = 32'd0;
    htrans      = 2'd0;
    rst_n       = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "program";
    wait_cycles(4);
    rst_n = 1'b1;

    case (test_name)
      "program":    test_program();
      "halt":       test_halt();
      "link_reset": test_link_reset();
      "rom":        test_rom();
      default:      fail_test({"unknown test ", test_name});
    endcase

    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
