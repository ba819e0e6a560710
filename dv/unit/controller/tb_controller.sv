// =============================================================================
// tb_controller.sv: controller against link and wrapper stand-ins
// =============================================================================

module tb_controller;
  import zmb_pkg::*;

  localparam int N_MACROS = 4;
  localparam int LATENCY = 10;
  localparam int WATCHDOG_CYCLES = 200000;

  localparam logic [2:0] WIR_UPDATE = 3'd0;
  localparam logic [2:0] DATA_WRITE = 3'd1;
  localparam logic [2:0] DATA_READ = 3'd2;
  localparam logic [2:0] CONTROL_WRITE = 3'd3;
  localparam logic [2:0] CONTROL_READ = 3'd4;

  localparam logic [3:0] CMD_STATUS = 4'd0;
  localparam logic [3:0] CMD_LOAD_RAM = 4'd1;
  localparam logic [3:0] CMD_WRITE_SPARE = 4'd2;
  localparam logic [3:0] CMD_READ_SPARE = 4'd3;
  localparam logic [3:0] CMD_START = 4'd4;
  localparam logic [3:0] CMD_RESUME = 4'd5;
  localparam logic [3:0] CMD_WRAPPER_READ = 4'd6;
  localparam logic [3:0] CMD_WRAPPER_WRITE = 4'd7;
  localparam logic [3:0] CMD_WRAPPER_CONTROL = 4'd8;
  localparam logic [3:0] CMD_LINK_RESET = 4'd9;

  localparam int OUTCOME_OK = 0;
  localparam int OUTCOME_ERROR = 1;
  localparam int OUTCOME_HALT = 2;
  localparam int OUTCOME_REFUSE = 3;
  localparam int OUTCOME_NEVER = 4;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_DONE = 1;
  localparam int STATUS_FAIL = 2;
  localparam int STATUS_HALTED = 3;
  localparam int STATUS_INCOMPLETE = 8;

  localparam int RESET_WINDOW = 3;

  // ---------------------------------------------------------------------------
  // Clock and DUT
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
  logic                      rom_read;
  logic [         5:0]       rom_addr;
  logic [        31:0]       rom_data;
  logic                      ram_write;
  logic [         5:0]       ram_write_addr;
  logic [        31:0]       ram_write_data;
  logic                      ram_read;
  logic [         5:0]       ram_read_addr;
  logic [        31:0]       ram_read_data;
  logic                      link_req_valid;
  logic                      link_req_ready;
  logic [         2:0]       link_req_kind;
  logic [N_MACROS-1:0]       link_req_mask;
  logic [        35:0]       link_req_data;
  logic                      link_rsp_valid;
  logic [        31:0]       link_rsp_data;
  logic [N_MACROS-1:0]       link_reset_req;
  logic [N_MACROS-1:0]       finish;
  logic [N_MACROS-1:0]       error;
  logic [N_MACROS-1:0]       halted;
  logic [N_MACROS-1:0]       locked;
  logic [N_MACROS-1:0][63:0] spare_map;
  logic                      done;
  logic                      fail;
  logic                      controller_halted;

  zmb_controller #(
      .N_MACROS(N_MACROS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sys_valid     (sys_valid),
      .o_sys_ready     (sys_ready),
      .i_sys_cmd       (sys_cmd),
      .i_sys_wrapper   (sys_wrapper),
      .i_sys_addr      (sys_addr),
      .i_sys_wdata     (sys_wdata),
      .o_sys_rsp_valid (sys_rsp_valid),
      .o_sys_rsp_error (sys_rsp_error),
      .o_sys_rdata     (sys_rdata),
      .o_rom_read      (rom_read),
      .o_rom_addr      (rom_addr),
      .i_rom_data      (rom_data),
      .o_ram_write     (ram_write),
      .o_ram_write_addr(ram_write_addr),
      .o_ram_write_data(ram_write_data),
      .o_ram_read      (ram_read),
      .o_ram_read_addr (ram_read_addr),
      .i_ram_read_data (ram_read_data),
      .o_link_req_valid(link_req_valid),
      .i_link_req_ready(link_req_ready),
      .o_link_req_kind (link_req_kind),
      .o_link_req_mask (link_req_mask),
      .o_link_req_data (link_req_data),
      .i_link_rsp_valid(link_rsp_valid),
      .i_link_rsp_data (link_rsp_data),
      .o_link_reset_req(link_reset_req),
      .i_finish        (finish),
      .i_error         (error),
      .i_halted        (halted),
      .i_locked        (locked),
      .o_spare_map     (spare_map),
      .o_done          (done),
      .o_fail          (fail),
      .o_halted        (controller_halted)
  );

  tb_controller_rom u_rom (
      .i_clk (clk),
      .i_read(rom_read),
      .i_addr(rom_addr),
      .o_data(rom_data)
  );

  zmb_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_ram (
      .i_clk       (clk),
      .i_write     (ram_write),
      .i_write_addr(ram_write_addr),
      .i_write_data(ram_write_data),
      .i_read      (ram_read),
      .i_read_addr (ram_read_addr),
      .o_read_data (ram_read_data)
  );

  tb_controller_links #(
      .N_LINKS(N_MACROS),
      .LATENCY(LATENCY)
  ) u_links (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (link_req_valid),
      .o_req_ready     (link_req_ready),
      .i_req_kind      (link_req_kind),
      .i_req_mask      (link_req_mask),
      .i_req_data      (link_req_data),
      .o_rsp_valid     (link_rsp_valid),
      .o_rsp_data      (link_rsp_data),
      .i_link_reset_req(link_reset_req),
      .o_finish        (finish),
      .o_error         (error),
      .o_halted        (halted),
      .o_locked        (locked)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and response accounting
  // ---------------------------------------------------------------------------
  int cycles = 0;
  int accepted = 0;
  int responses = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "TEST FAILED: watchdog");
    end
    if (sys_valid && sys_ready) accepted <= accepted + 1;
    if (sys_rsp_valid) responses <= responses + 1;
    if (!rst_n && sys_ready) fail_test("system port ready during reset");
  end

  // ---------------------------------------------------------------------------
  // Link reset window
  // ---------------------------------------------------------------------------
  // The window holds the request cycle and the cycles after it in which the
  // link master keeps the link reset low. No link request may be valid there.
  logic [N_MACROS-1:0] reset_req_q = '0;
  int                  reset_window_left = 0;
  int                  reset_requests = 0;
  int                  reset_request_cycle = 0;
  int                  rsp_cycle = 0;

  always @(posedge clk) begin
    reset_req_q <= link_reset_req;
    if (sys_rsp_valid) rsp_cycle <= cycles;
    if (rst_n) begin
      if ((|link_reset_req || reset_window_left > 0) && link_req_valid)
        fail_test("link request inside a link reset");
      if (|(link_reset_req & reset_req_q)) fail_test("link reset request longer than one cycle");
      if (!$onehot0(link_reset_req)) fail_test("link reset of several wrappers at once");
    end
    if (|link_reset_req) begin
      reset_requests      <= reset_requests + 1;
      reset_request_cycle <= cycles;
      reset_window_left   <= RESET_WINDOW - 1;
    end else if (reset_window_left > 0) begin
      reset_window_left <= reset_window_left - 1;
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

  task automatic check_word(input logic [35:0] seen, input logic [35:0] expected,
                            input string what);
    checks++;
    if (seen !== expected) begin
      fail_test($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
  endtask

  // One command: driven and sampled at negedges, accepted at the posedge between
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
    sys_cmd   = 4'hF;
    sys_wdata = 32'hDEAD_BEEF;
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

  task automatic sys_refused(input logic [3:0] cmd, input int wrapper, input logic [7:0] addr,
                             input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        rsp_error;
    sys(cmd, wrapper, addr, wdata, rdata, rsp_error);
    checks++;
    if (!rsp_error) fail_test($sformatf("command %0d wrapper %0d not refused", cmd, wrapper));
  endtask

  // Register contents that the link stand-in gives every wrapper at reset
  function automatic logic [31:0] preset_word(input int wrapper, input logic [5:0] addr);
    return {8'(wrapper), 8'hA5, 10'd0, addr};
  endfunction

  function automatic logic [31:0] status_now();
    return dut.status_word;
  endfunction

  task automatic read_status(output logic [31:0] status);
    sys_ok(CMD_STATUS, 0, 8'd0, 32'd0, status);
  endtask

  task automatic wait_done(input int limit);
    int waited;
    waited = 0;
    while (!done) begin
      @(negedge clk);
      waited++;
      if (waited > limit) fail_test("program did not end");
    end
  endtask

  task automatic wait_halted(input int limit);
    int waited;
    waited = 0;
    while (!controller_halted) begin
      @(negedge clk);
      waited++;
      if (waited > limit) fail_test("controller did not halt");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Instruction words
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] op_end();
    return 32'h0000_0000;
  endfunction

  function automatic logic [31:0] op_select(input logic [3:0] mask);
    return {4'd1, 24'd0, mask};
  endfunction

  function automatic logic [31:0] op_write_reg(input logic [5:0] register,
                                               input logic [21:0] value);
    return {4'd2, register, value};
  endfunction

  function automatic logic [31:0] op_element();
    return {4'd3, 28'd0};
  endfunction

  function automatic logic [31:0] op_load_count(input logic [15:0] count);
    return {4'd4, 12'd0, count};
  endfunction

  function automatic logic [31:0] op_loop(input logic [5:0] target);
    return {4'd5, 22'd0, target};
  endfunction

  function automatic logic [31:0] op_jump(input logic [5:0] target);
    return {4'd6, 22'd0, target};
  endfunction

  function automatic logic [31:0] op_branch_fail(input logic [5:0] target);
    return {4'd7, 22'd0, target};
  endfunction

  function automatic logic [31:0] op_nominal();
    return {4'd8, 28'd0};
  endfunction

  // Registers and values of NOMINAL, in order
  localparam logic [5:0] NOMINAL_REGISTER[5] = '{6'h04, 6'h05, 6'h06, 6'h07, 6'h08};
  localparam logic [21:0] NOMINAL_VALUE[5] = '{22'd512, 22'd128, 22'd256, 22'd255, 22'h488};

  logic [31:0] program_words[64];

  task automatic clear_program();
    for (int i = 0; i < 64; i++) program_words[i] = op_end();
  endtask

  task automatic load_rom();
    for (int i = 0; i < 64; i++) u_rom.words[i] = program_words[i];
  endtask

  task automatic load_ram();
    logic [31:0] rdata;
    for (int i = 0; i < 64; i++) sys_ok(CMD_LOAD_RAM, 0, 8'(i), program_words[i], rdata);
  endtask

  task automatic start(input logic from_ram);
    logic [31:0] rdata;
    sys_ok(CMD_START, 0, {7'd0, from_ram}, 32'd0, rdata);
  endtask

  task automatic plan(input int wrapper, input int element, input int outcome, input int cycles);
    u_links.plan_outcome[wrapper][element] = outcome;
    u_links.plan_cycles[wrapper][element]  = cycles;
  endtask

  // ---------------------------------------------------------------------------
  // Link log checks
  // ---------------------------------------------------------------------------
  int log_read = 0;

  task automatic expect_link(input logic [2:0] kind, input logic [3:0] mask,
                             input logic [35:0] data, input string what);
    int waited;
    waited = 0;
    while (u_links.log_count <= log_read) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) fail_test($sformatf("%s: no link request", what));
    end
    check_word(36'(u_links.log_kind[log_read]), 36'(kind), {what, " kind"});
    check_word(36'(u_links.log_mask[log_read]), 36'(mask), {what, " mask"});
    check_word(u_links.log_data[log_read], data, {what, " data"});
    log_read++;
  endtask

  task automatic expect_write_reg(input logic [3:0] mask, input logic [5:0] register,
                                  input logic [21:0] value, input string what);
    expect_link(WIR_UPDATE, mask, {4'd2, 26'd0, register}, {what, " select"});
    expect_link(DATA_WRITE, mask, {14'd0, value}, {what, " write"});
  endtask

  task automatic expect_element(input logic [3:0] mask, input logic [31:0] element,
                                input string what);
    expect_link(WIR_UPDATE, mask, {4'd1, element}, what);
  endtask

  task automatic expect_quiet(input string what);
    checks++;
    if (u_links.log_count != log_read) begin
      fail_test($sformatf("%s: %0d unexpected link requests", what, u_links.log_count - log_read));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Every instruction once, with a three-pass loop and a jump over dead words
  task automatic test_instructions();
    logic [31:0] status;
    clear_program();
    program_words[0]  = op_select(4'hF);
    program_words[1]  = op_write_reg(6'h01, 22'h2);
    program_words[2]  = op_load_count(16'd2);
    program_words[3]  = op_element();
    program_words[4]  = 32'h1122_3344;
    program_words[5]  = op_loop(6'd3);
    program_words[6]  = op_select(4'h5);
    program_words[7]  = op_write_reg(6'h03, 22'h3F_FFFF);
    program_words[8]  = op_jump(6'd11);
    program_words[9]  = op_write_reg(6'h04, 22'h1);
    program_words[10] = op_end();
    program_words[11] = op_branch_fail(6'd9);
    program_words[12] = op_end();
    load_rom();
    for (int k = 0; k < N_MACROS; k++) begin
      for (int n = 0; n < 3; n++) plan(k, n, OUTCOME_OK, 15 + 7 * k + n);
    end

    start(1'b0);
    status = status_now();
    check(status[STATUS_BUSY] && !status[STATUS_DONE], "busy after START");
    expect_write_reg(4'hF, 6'h01, 22'h2, "first WRITE_REG");
    for (int n = 0; n < 3; n++) expect_element(4'hF, 32'h1122_3344, "looped ELEMENT");
    expect_write_reg(4'h5, 6'h03, 22'h3F_FFFF, "WRITE_REG after SELECT");
    wait_done(2000);
    expect_quiet("after END");
    read_status(status);
    check(status[STATUS_DONE] && !status[STATUS_FAIL] && !status[STATUS_BUSY], "clean end");
    check(!fail && done && !controller_halted, "level outputs at the end");
    for (int k = 0; k < N_MACROS; k++) check(u_links.elements_seen[k] == 3, "three elements");

    // LOOP with a zero count falls through at once
    clear_program();
    program_words[0] = op_select(4'h2);
    program_words[1] = op_loop(6'd0);
    program_words[2] = op_write_reg(6'h02, 22'h0);
    load_rom();
    start(1'b0);
    expect_write_reg(4'h2, 6'h02, 22'h0, "LOOP on zero");
    wait_done(500);
    expect_quiet("after zero LOOP");
  endtask

  // The wait ends only once the slowest selected wrapper has finished
  task automatic test_wait();
    int last_finish;
    clear_program();
    program_words[0] = op_select(4'hF);
    program_words[1] = op_element();
    program_words[2] = 32'h0000_0101;
    program_words[3] = op_write_reg(6'h00, 22'h0);
    program_words[4] = op_select(4'h3);
    program_words[5] = op_element();
    program_words[6] = 32'h0000_0202;
    program_words[7] = op_write_reg(6'h00, 22'h1);
    load_rom();
    plan(0, 0, OUTCOME_OK, 10);
    plan(1, 0, OUTCOME_OK, 50);
    plan(2, 0, OUTCOME_OK, 300);
    plan(3, 0, OUTCOME_OK, 30);
    plan(0, 1, OUTCOME_OK, 40);
    plan(1, 1, OUTCOME_OK, 80);

    start(1'b0);
    expect_element(4'hF, 32'h0000_0101, "element on four");
    expect_link(WIR_UPDATE, 4'hF, {4'd2, 32'h0}, "SELECT after the wait");
    last_finish = 0;
    for (int k = 0; k < N_MACROS; k++) begin
      if (u_links.finish_cycle[k] > last_finish) last_finish = u_links.finish_cycle[k];
    end
    check(u_links.log_cycle[log_read-1] > last_finish, "request before the last finish");
    check(last_finish == u_links.finish_cycle[2], "slowest wrapper");
    expect_link(DATA_WRITE, 4'hF, 36'h0, "data after the wait");

    expect_element(4'h3, 32'h0000_0202, "element on two");
    expect_link(WIR_UPDATE, 4'h3, {4'd2, 32'h0}, "SELECT after the second wait");
    check(u_links.log_cycle[log_read-1] > u_links.finish_cycle[1], "second wait too short");
    check(u_links.elements_seen[2] == 1, "unselected wrapper got an element");
    expect_link(DATA_WRITE, 4'h3, 36'h1, "second data");
    wait_done(1000);
    check(!fail, "fail without an error");
  endtask

  // A halt parks the controller until RESUME, with link access in between
  task automatic test_halt();
    logic [31:0] status;
    logic [31:0] rdata;
    clear_program();
    program_words[0] = op_select(4'hF);
    program_words[1] = op_element();
    program_words[2] = 32'h0000_0303;
    program_words[3] = op_branch_fail(6'd6);
    program_words[4] = op_end();
    program_words[6] = op_select(4'h1);
    program_words[7] = op_write_reg(6'h05, 22'h77);
    load_rom();
    plan(0, 0, OUTCOME_OK, 20);
    plan(1, 0, OUTCOME_HALT, 30);
    plan(2, 0, OUTCOME_OK, 40);
    plan(3, 0, OUTCOME_OK, 120);

    sys_refused(CMD_RESUME, 0, 8'd0, 32'd0);
    start(1'b0);
    sys_refused(CMD_RESUME, 0, 8'd0, 32'd0);
    expect_element(4'hF, 32'h0000_0303, "halting element");
    wait_halted(1000);
    read_status(status);
    check(status[STATUS_HALTED] && !status[STATUS_BUSY] && !status[STATUS_DONE], "halted status");
    check(status[7:4] == 4'b0010, "halted wrapper field");

    // diagnosis over the link: locked wrapper by the control path
    sys_ok(CMD_WRAPPER_READ, 1, 8'h12, 32'd0, rdata);
    expect_link(CONTROL_WRITE, 4'b0010, 36'h0_0000_1200, "read address");
    expect_link(CONTROL_READ, 4'b0010, 36'h0, "control read");
    check_word(36'(rdata), 36'(preset_word(1, 6'h12)), "ERR_ADDR of the halted wrapper");
    sys_refused(CMD_WRITE_SPARE, 1, 8'd0, 32'h1);
    check(spare_map[1] == 64'd0, "spare map of a halted wrapper changed");

    // RESUME without continue halts again
    sys_ok(CMD_RESUME, 0, 8'd0, 32'd0, rdata);
    wait_cycles(3);
    check(controller_halted, "wrapper still halted");
    expect_quiet("halted again");

    sys_ok(CMD_WRAPPER_CONTROL, 1, 8'd0, 32'hFFFF_FFC1, rdata);
    expect_link(CONTROL_WRITE, 4'b0010, 36'h1, "continue");
    sys_ok(CMD_RESUME, 0, 8'd0, 32'd0, rdata);
    check(!controller_halted, "still halted after RESUME");
    expect_write_reg(4'h1, 6'h05, 22'h77, "branch after the error");
    wait_done(2000);
    check(fail, "fail after a wrapper error");
    check(u_links.log_cycle[log_read-1] > u_links.finish_cycle[3], "wait ended early");
  endtask

  // BRANCH_FAIL looks at the last ELEMENT only
  task automatic test_branch();
    clear_program();
    program_words[0]  = op_select(4'hF);
    program_words[1]  = op_element();
    program_words[2]  = 32'h0000_0404;
    program_words[3]  = op_branch_fail(6'd20);
    program_words[4]  = op_element();
    program_words[5]  = 32'h0000_0505;
    program_words[6]  = op_branch_fail(6'd10);
    program_words[7]  = op_write_reg(6'h01, 22'h7);
    program_words[10] = op_element();
    program_words[11] = 32'h0000_0606;
    program_words[12] = op_branch_fail(6'd20);
    program_words[13] = op_write_reg(6'h01, 22'h9);
    program_words[14] = op_end();
    program_words[20] = op_write_reg(6'h01, 22'h3);
    load_rom();
    plan(2, 1, OUTCOME_ERROR, 25);

    start(1'b0);
    expect_element(4'hF, 32'h0000_0404, "clean element");
    expect_element(4'hF, 32'h0000_0505, "not taken");
    expect_element(4'hF, 32'h0000_0606, "taken");
    expect_write_reg(4'hF, 6'h01, 22'h9, "clean after error");
    wait_done(2000);
    expect_quiet("branch program");
    check(fail, "sticky fail lost by a later clean element");
  endtask

  // Every illegal opcode ends the program with fail and no link access
  task automatic test_illegal();
    logic [31:0] status;
    for (int opcode = 9; opcode < 16; opcode++) begin
      clear_program();
      program_words[0] = op_select(4'h8);
      program_words[1] = op_write_reg(6'h02, 22'h0);
      program_words[2] = {4'(opcode), 28'h123_4567};
      program_words[3] = op_write_reg(6'h03, 22'h0);
      load_rom();
      start(1'b0);
      read_status(status);
      check(!status[STATUS_FAIL] && !status[STATUS_DONE], "fail or done kept over START");
      expect_write_reg(4'h8, 6'h02, 22'h0, "before the illegal word");
      wait_done(500);
      wait_cycles(50);
      expect_quiet("after the illegal word");
      check(fail, "illegal word without fail");
    end

    // END alone is a clean end, and START clears fail
    clear_program();
    load_rom();
    start(1'b0);
    wait_done(100);
    read_status(status);
    check(status[STATUS_DONE] && !status[STATUS_FAIL], "END after an illegal run");
  endtask

  // RAM program, refusals while running, spare map race with an element
  task automatic test_ram();
    logic [31:0] rdata;
    logic [31:0] status;
    clear_program();
    program_words[0] = op_select(4'h9);
    program_words[1] = op_write_reg(6'h06, 22'h2A);
    program_words[2] = op_element();
    program_words[3] = 32'hA5A5_0001;
    program_words[4] = op_end();
    load_ram();
    for (int i = 0; i < 64; i++) u_rom.words[i] = op_select(4'hF);
    plan(0, 0, OUTCOME_OK, 400);
    plan(3, 0, OUTCOME_OK, 300);

    start(1'b1);
    sys_refused(CMD_LOAD_RAM, 0, 8'd5, 32'd0);
    sys_refused(CMD_START, 0, 8'd0, 32'd0);
    sys_refused(CMD_WRAPPER_READ, 1, 8'h11, 32'd0);
    sys_refused(CMD_WRAPPER_WRITE, 1, 8'h00, 32'd0);
    sys_refused(CMD_WRAPPER_CONTROL, 1, 8'h00, 32'd0);
    read_status(status);
    check(status[STATUS_BUSY], "busy while running");
    expect_write_reg(4'h9, 6'h06, 22'h2A, "RAM program");
    expect_element(4'h9, 32'hA5A5_0001, "RAM element");
    sys_refused(CMD_WRITE_SPARE, 0, 8'd0, 32'hFFFF_FFFF);
    sys_refused(CMD_WRITE_SPARE, 3, 8'd1, 32'hFFFF_FFFF);
    sys_ok(CMD_WRITE_SPARE, 1, 8'd1, 32'h8000_0001, rdata);
    check(spare_map[1] == 64'h8000_0001_0000_0000, "spare map of an idle wrapper");
    check(spare_map[0] == 64'd0 && spare_map[3] == 64'd0, "locked spare maps changed");
    wait_done(2000);
    expect_quiet("RAM program end");
    check(!fail, "RAM program fail");

    // a RAM word written twice keeps the last
    sys_ok(CMD_LOAD_RAM, 0, 8'd4, op_write_reg(6'h07, 22'h5), rdata);
    sys_ok(CMD_LOAD_RAM, 0, 8'd5, op_end(), rdata);
    start(1'b1);
    expect_write_reg(4'h9, 6'h06, 22'h2A, "RAM rerun");
    expect_element(4'h9, 32'hA5A5_0001, "RAM rerun element");
    expect_write_reg(4'h9, 6'h07, 22'h5, "patched word");
    wait_done(2000);
  endtask

  // System port commands while idle, and ready during reset
  task automatic test_sys_port();
    logic [31:0] rdata;
    logic [31:0] status;
    logic        rsp_error;

    read_status(status);
    check(status == 32'd0, "STATUS after reset");

    for (int k = 0; k < N_MACROS; k++) begin
      sys_ok(CMD_WRITE_SPARE, k, 8'd0, 32'h1111_1111 * (k + 1), rdata);
      sys_ok(CMD_WRITE_SPARE, k, 8'd1, ~(32'h1111_1111 * (k + 1)), rdata);
    end
    for (int k = 0; k < N_MACROS; k++) begin
      logic [31:0] low;
      logic [31:0] high;
      low  = 32'h1111_1111 * (k + 1);
      high = ~low;
      sys_ok(CMD_READ_SPARE, k, 8'd0, 32'd0, rdata);
      check_word(36'(rdata), 36'(low), "spare low");
      sys_ok(CMD_READ_SPARE, k, 8'd1, 32'd0, rdata);
      check_word(36'(rdata), 36'(high), "spare high");
      check(spare_map[k] == {high, low}, "spare output");
    end

    sys_ok(CMD_WRAPPER_WRITE, 2, 8'h05, 32'h1234_5678, rdata);
    expect_link(WIR_UPDATE, 4'b0100, {4'd2, 32'h5}, "wrapper write select");
    expect_link(DATA_WRITE, 4'b0100, 36'h1234_5678, "wrapper write data");
    check(u_links.register_word[2][5] == 32'h1234_5678, "wrapper register written");
    sys_ok(CMD_WRAPPER_READ, 2, 8'h05, 32'd0, rdata);
    expect_link(WIR_UPDATE, 4'b0100, {4'd2, 32'h5}, "wrapper read select");
    expect_link(DATA_READ, 4'b0100, 36'h0, "wrapper read");
    check_word(36'(rdata), 36'h1234_5678, "wrapper read data");
    sys_ok(CMD_WRAPPER_CONTROL, 3, 8'h00, 32'hFFFF_FFFF, rdata);
    expect_link(CONTROL_WRITE, 4'b1000, 36'h3F, "wrapper control");
    sys_refused(CMD_RESUME, 0, 8'd0, 32'd0);
    for (int cmd = 10; cmd < 16; cmd++) sys_refused(4'(cmd), 0, 8'd0, 32'd0);

    // link reset while idle
    sys_ok(CMD_LINK_RESET, 0, 8'd0, 32'd0, rdata);
    check(u_links.reset_count[0] == 1, "link reset not issued");
    read_status(status);
    check(status[11:8] == 4'b0001 && status[STATUS_FAIL], "incomplete after link reset");
    expect_quiet("link reset");

    // commands back to back with valid held high
    @(negedge clk);
    sys_valid = 1'b1;
    sys_cmd   = CMD_STATUS;
    wait_cycles(6);
    sys_valid = 1'b0;
    wait_cycles(3);
    check(accepted == responses, "one response per accepted command");

    // valid held through a reset is not taken until reset ends
    @(negedge clk);
    rst_n       = 1'b0;
    sys_valid   = 1'b1;
    sys_cmd     = CMD_READ_SPARE;
    sys_wrapper = 2'd1;
    sys_addr    = 8'd0;
    wait_cycles(5);
    check(accepted == responses && !sys_ready, "accepted during reset");
    rst_n = 1'b1;
    @(negedge clk);
    sys_valid = 1'b0;
    wait_cycles(2);
    check(accepted == responses, "first command after reset unanswered");
    check(spare_map[1] == 64'd0, "spare map kept over reset");
    sys(CMD_STATUS, 0, 8'd0, 32'd0, rdata, rsp_error);
    check(rdata == 32'd0 && !rsp_error, "status after the second reset");
  endtask

  // A link reset ends the wait on its wrapper and drops it from later SELECTs
  task automatic test_link_reset();
    logic [31:0] status;
    logic [31:0] rdata;
    clear_program();
    program_words[0] = op_select(4'hF);
    program_words[1] = op_element();
    program_words[2] = 32'h0000_0707;
    program_words[3] = op_branch_fail(6'd8);
    program_words[4] = op_select(4'hF);
    program_words[5] = op_write_reg(6'h01, 22'h1);
    program_words[6] = op_end();
    program_words[8] = op_write_reg(6'h01, 22'h2);
    load_rom();
    plan(1, 0, OUTCOME_NEVER, 0);

    start(1'b0);
    expect_element(4'hF, 32'h0000_0707, "element with a stuck wrapper");
    wait_cycles(300);
    check(!done && !controller_halted && status_now() [STATUS_BUSY], "wait ended early");
    expect_quiet("stuck wait");
    sys_ok(CMD_LINK_RESET, 1, 8'd0, 32'd0, rdata);
    check(u_links.reset_count[1] == 1, "link reset not issued");
    expect_write_reg(4'hD, 6'h01, 22'h1, "SELECT without the reset wrapper");
    wait_done(1000);
    read_status(status);
    check(status[11:8] == 4'b0010 && status[STATUS_FAIL] && status[STATUS_DONE],
          "after link reset");
    check(!locked[1], "reset wrapper still locked");

    // a link reset during a request waits for its response
    clear_program();
    program_words[0] = op_select(4'hF);
    program_words[1] = op_write_reg(6'h02, 22'h5);
    program_words[2] = op_write_reg(6'h03, 22'h6);
    load_rom();
    start(1'b0);
    read_status(status);
    check(status[11:8] == 4'b0000 && !status[STATUS_FAIL], "START clears incomplete and fail");
    while (!u_links.busy) @(negedge clk);
    sys_ok(CMD_LINK_RESET, 3, 8'd0, 32'd0, rdata);
    check(u_links.overlap_count == 0, "link reset overlapped a request");
    expect_link(WIR_UPDATE, 4'hF, {4'd2, 32'h2}, "request in flight at the reset");
    expect_link(DATA_WRITE, 4'h7, 36'h5, "second half without the reset wrapper");
    expect_write_reg(4'h7, 6'h03, 22'h6, "later WRITE_REG");
    wait_done(1000);
    check(fail, "link reset without fail");
  endtask

  // A refused element on one of four wrappers ends with finish and error
  task automatic test_refused();
    clear_program();
    program_words[0] = op_select(4'hF);
    program_words[1] = op_element();
    program_words[2] = 32'h0000_0808;
    program_words[3] = op_branch_fail(6'd5);
    program_words[4] = op_end();
    program_words[5] = op_select(4'h4);
    program_words[6] = op_write_reg(6'h00, 22'h0);
    load_rom();
    plan(0, 0, OUTCOME_OK, 60);
    plan(1, 0, OUTCOME_OK, 70);
    plan(2, 0, OUTCOME_REFUSE, 0);
    plan(3, 0, OUTCOME_OK, 80);

    start(1'b0);
    expect_element(4'hF, 32'h0000_0808, "element refused by one");
    expect_write_reg(4'h4, 6'h00, 22'h0, "branch on the refusal");
    check(u_links.log_cycle[log_read-2] > u_links.finish_cycle[3], "wait ended early");
    wait_done(1000);
    check(fail, "refusal without fail");
  endtask

  // Leaving HALTED by a link reset of the halted wrapper, then by a new START
  // once the halted wrapper is aborted
  task automatic test_halt_exit();
    logic [31:0] status;
    logic [31:0] rdata;
    clear_program();
    program_words[0]  = op_select(4'hF);
    program_words[1]  = op_element();
    program_words[2]  = 32'h0000_0909;
    program_words[3]  = op_select(4'hF);
    program_words[4]  = op_element();
    program_words[5]  = 32'h0000_0A0A;
    program_words[6]  = op_end();
    program_words[10] = op_select(4'h1);
    program_words[11] = op_write_reg(6'h02, 22'h3);
    program_words[12] = op_end();
    load_rom();
    plan(2, 0, OUTCOME_HALT, 40);
    plan(0, 1, OUTCOME_HALT, 40);

    start(1'b0);
    wait_halted(1000);
    sys_ok(CMD_LINK_RESET, 2, 8'd0, 32'd0, rdata);
    check(controller_halted, "link reset left HALTED by itself");
    sys_ok(CMD_RESUME, 0, 8'd0, 32'd0, rdata);
    expect_element(4'hF, 32'h0000_0909, "halting element");
    expect_element(4'hB, 32'h0000_0A0A, "element without the reset wrapper");
    wait_halted(1000);
    read_status(status);
    check(status[7:4] == 4'b0001 && status[11:8] == 4'b0100, "second halt");

    // START from HALTED is refused while the halted wrapper is locked
    program_words[0] = op_jump(6'd10);
    load_rom();
    sys_refused(CMD_START, 0, 8'd0, 32'd0);
    read_status(status);
    check(status[STATUS_HALTED] && status[7:4] == 4'b0001 && status[11:8] == 4'b0100 &&
          status[STATUS_FAIL], "state kept by a refused START");
    expect_quiet("refused START");
    sys_refused(CMD_WRITE_SPARE, 0, 8'd0, 32'h1);
    sys_ok(CMD_WRAPPER_READ, 0, 8'h11, 32'd0, rdata);
    expect_link(CONTROL_WRITE, 4'b0001, 36'h0_0000_1100, "status read address");
    expect_link(CONTROL_READ, 4'b0001, 36'h0, "status read");
    check(rdata[2] && rdata[3], "wrapper 0 still halted and locked");

    // abort of the halted wrapper, then START from HALTED begins a new program
    sys_ok(CMD_WRAPPER_CONTROL, 0, 8'd0, 32'h2, rdata);
    expect_link(CONTROL_WRITE, 4'b0001, 36'h2, "abort of the halted wrapper");
    check(!locked[0] && controller_halted, "abort did not unlock the halted wrapper");
    start(1'b0);
    read_status(status);
    check(!status[STATUS_HALTED] && !status[STATUS_FAIL] && status[11:8] == 4'b0000,
          "START from HALTED");
    expect_link(WIR_UPDATE, 4'h1, {4'd2, 26'd0, 6'h02}, "new program select");
    expect_link(DATA_WRITE, 4'h1, 36'h3, "new program data");
    wait_done(500);
    check(!u_links.refused[0], "write to the unlocked wrapper refused by it");
    check(u_links.register_word[0][6'h02] == 32'h3, "new program register write");
  endtask

  // LINK_RESET while idle and at every point of a link request in a program
  task automatic test_link_reset_timing();
    logic [31:0] status;
    logic [31:0] rdata;
    int          requests;
    int          resets;
    int          log_before;

    // idle, then a wrapper access right behind it
    requests = reset_requests;
    sys_ok(CMD_LINK_RESET, 2, 8'd0, 32'd0, rdata);
    wait_cycles(1);
    check(reset_requests == requests + 1 && u_links.reset_count[2] == 1, "idle link reset");
    check(rsp_cycle >= reset_request_cycle + RESET_WINDOW, "response inside the link reset");
    sys_ok(CMD_WRAPPER_READ, 2, 8'h05, 32'd0, rdata);
    expect_link(WIR_UPDATE, 4'b0100, {4'd2, 32'h5}, "select after the link reset");
    expect_link(DATA_READ, 4'b0100, 36'h0, "read after the link reset");
    check(u_links.log_cycle[log_read-2] >= reset_request_cycle + RESET_WINDOW,
          "request inside the link reset");
    check_word(36'(rdata), 36'(preset_word(2, 6'h05)), "read after the link reset");

    // program of back-to-back requests, reset at each offset into a request
    clear_program();
    program_words[0] = op_select(4'hF);
    for (int i = 1; i < 9; i++) program_words[i] = op_write_reg(6'(i), 22'(i * 3));
    program_words[9] = op_end();
    load_rom();
    for (int offset = 0; offset < LATENCY + 4; offset++) begin
      start(1'b0);
      log_before = u_links.log_count;
      while (u_links.log_count == log_before) @(negedge clk);
      wait_cycles(offset);
      requests = reset_requests;
      resets   = u_links.reset_count[1];
      sys_ok(CMD_LINK_RESET, 1, 8'd0, 32'd0, rdata);
      wait_cycles(1);
      check(reset_requests == requests + 1 && u_links.reset_count[1] == resets + 1, $sformatf(
            "link reset %0d cycles into a request", offset));
      check(rsp_cycle >= reset_request_cycle + RESET_WINDOW, "response inside the link reset");
      wait_done(2000);
      for (int i = log_before; i < u_links.log_count; i++) begin
        if (u_links.log_cycle[i] >= reset_request_cycle)
          check(u_links.log_mask[i] == 4'hD, "reset wrapper still selected");
      end
      read_status(status);
      check(status[STATUS_INCOMPLETE+:4] == 4'b0010 && status[STATUS_FAIL] && status[STATUS_DONE],
            "status after a link reset in a program");
      log_read = u_links.log_count;
    end
  endtask

  task automatic expect_nominal(input logic [3:0] select_mask, input logic [3:0] data_mask,
                                input string what);
    for (int i = 0; i < 5; i++) begin
      expect_link(WIR_UPDATE, select_mask, {4'd2, 26'd0, NOMINAL_REGISTER[i]}, $sformatf(
                  "%s select %0d", what, i));
      expect_link(DATA_WRITE, data_mask, {14'd0, NOMINAL_VALUE[i]}, $sformatf(
                  "%s write %0d", what, i));
    end
  endtask

  function automatic bit holds_nominal(input int wrapper);
    for (int i = 0; i < 5; i++) begin
      if (u_links.register_word[wrapper][NOMINAL_REGISTER[i]] != 32'(NOMINAL_VALUE[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // NOMINAL from the ROM and the RAM over settings left by the system port
  task automatic test_nominal();
    logic [31:0] rdata;
    logic [31:0] status;

    for (int k = 0; k < N_MACROS; k++) begin
      for (int i = 0; i < 5; i++) begin
        sys_ok(CMD_WRAPPER_WRITE, k, 8'(NOMINAL_REGISTER[i]), 32'h10 + 32'(i), rdata);
        expect_link(WIR_UPDATE, 4'(1 << k), {4'd2, 26'd0, NOMINAL_REGISTER[i]}, "other setting");
        expect_link(DATA_WRITE, 4'(1 << k), 36'h10 + 36'(i), "other setting data");
      end
      check(!holds_nominal(k), "other settings not written");
    end

    // fields 27:0 are ignored
    clear_program();
    program_words[0] = op_select(4'h5);
    program_words[1] = {4'd8, 28'hFFF_FFFF};
    program_words[2] = op_write_reg(6'h02, 22'h1);
    program_words[3] = op_select(4'hF);
    program_words[4] = op_nominal();
    program_words[5] = op_end();
    load_rom();
    start(1'b0);
    expect_nominal(4'h5, 4'h5, "ROM NOMINAL on two");
    wait_cycles(LATENCY + 1);
    check(holds_nominal(0) && holds_nominal(2), "nominal settings of the selected wrappers");
    check(!holds_nominal(1) && !holds_nominal(3), "unselected wrappers written");
    expect_write_reg(4'h5, 6'h02, 22'h1, "WRITE_REG after NOMINAL");
    expect_nominal(4'hF, 4'hF, "ROM NOMINAL on four");
    wait_done(2000);
    expect_quiet("after the ROM program");
    read_status(status);
    check(status[STATUS_DONE] && !status[STATUS_FAIL], "ROM program with NOMINAL failed");
    for (int k = 0; k < N_MACROS; k++) check(holds_nominal(k), "nominal settings after the ROM");

    // RAM program, NOMINAL on both sides of an element
    for (int i = 0; i < 5; i++) begin
      sys_ok(CMD_WRAPPER_WRITE, 1, 8'(NOMINAL_REGISTER[i]), 32'd3, rdata);
      log_read += 2;
    end
    clear_program();
    program_words[0] = op_select(4'h2);
    program_words[1] = op_nominal();
    program_words[2] = op_element();
    program_words[3] = 32'h0000_0B0B;
    program_words[4] = op_nominal();
    program_words[5] = op_end();
    load_ram();
    plan(1, 0, OUTCOME_OK, 60);
    start(1'b1);
    expect_nominal(4'h2, 4'h2, "RAM NOMINAL");
    wait_cycles(LATENCY + 1);
    check(holds_nominal(1), "nominal settings from the RAM");
    expect_element(4'h2, 32'h0000_0B0B, "element after NOMINAL");
    expect_nominal(4'h2, 4'h2, "RAM NOMINAL after the element");
    check(u_links.log_cycle[log_read-10] > u_links.finish_cycle[1], "NOMINAL inside the wait");
    wait_done(2000);
    expect_quiet("after the RAM program");
    check(!fail, "RAM program with NOMINAL failed");
  endtask

  // A locked wrapper gets no register data, START is refused while it is
  // locked, and a link reset drops its wrapper from the NOMINAL writes that
  // remain
  task automatic test_nominal_locked();
    logic [31:0] rdata;
    logic [31:0] status;
    int          log_before;

    clear_program();
    program_words[0]  = op_select(4'hF);
    program_words[1]  = op_element();
    program_words[2]  = 32'h0000_0C0C;
    program_words[3]  = op_end();
    program_words[10] = op_select(4'hF);
    program_words[11] = op_nominal();
    program_words[12] = op_end();
    load_rom();
    plan(3, 0, OUTCOME_HALT, 40);
    start(1'b0);
    expect_element(4'hF, 32'h0000_0C0C, "halting element");
    wait_halted(1000);
    sys_ok(CMD_WRAPPER_WRITE, 3, 8'h04, 32'h77, rdata);
    expect_link(WIR_UPDATE, 4'h8, {4'd2, 32'h4}, "system write select to the locked wrapper");
    expect_link(DATA_WRITE, 4'h0, 36'h77, "system write data kept from the locked wrapper");
    check(u_links.refused[3], "system write to the locked wrapper not refused");

    // START from HALTED is refused while wrapper 3 is locked
    program_words[0] = op_jump(6'd10);
    load_rom();
    sys_refused(CMD_START, 0, 8'd0, 32'd0);
    wait_cycles(LATENCY + 1);
    expect_quiet("refused START with a locked wrapper");
    check(controller_halted && locked[3] && halted[3], "locked wrapper released by a refused START");
    for (int k = 0; k < N_MACROS; k++) check(!holds_nominal(k), "nominal settings without NOMINAL");
    sys_ok(CMD_WRAPPER_CONTROL, 3, 8'd0, 32'h2, rdata);
    expect_link(CONTROL_WRITE, 4'h8, 36'h2, "abort of the halted wrapper");
    wait_cycles(3);
    check(!locked[3], "wrapper still locked after abort");

    // START from HALTED once every wrapper is unlocked
    start(1'b0);
    expect_nominal(4'hF, 4'hF, "NOMINAL after the abort");
    wait_done(2000);
    expect_quiet("after NOMINAL");
    for (int k = 0; k < N_MACROS; k++) check(holds_nominal(k), "wrapper without nominal settings");

    // link reset at each point of the NOMINAL writes
    for (int offset = 0; offset < 10 * (LATENCY + 3); offset += 7) begin
      for (int k = 0; k < N_MACROS; k++) begin
        for (int i = 0; i < 5; i++) u_links.register_word[k][NOMINAL_REGISTER[i]] = 32'd1;
      end
      clear_program();
      program_words[0] = op_select(4'hF);
      program_words[1] = op_nominal();
      program_words[2] = op_write_reg(6'h01, 22'h2);
      load_rom();
      start(1'b0);
      log_before = u_links.log_count;
      wait_cycles(offset);
      sys_ok(CMD_LINK_RESET, 2, 8'd0, 32'd0, rdata);
      wait_done(2000);
      check(u_links.log_count - log_before == 12, $sformatf(
            "link reset %0d cycles into NOMINAL: %0d requests", offset, u_links.log_count - log_before));
      for (int i = log_before; i < u_links.log_count; i++) begin
        if (u_links.log_cycle[i] >= reset_request_cycle)
          check(u_links.log_mask[i] == 4'hB, "reset wrapper still written");
        else
          check(u_links.log_mask[i] == 4'hF || u_links.log_mask[i] == 4'hB,
                "unselected wrapper written");
      end
      for (int k = 0; k < N_MACROS; k++) begin
        if (k != 2) check(holds_nominal(k), "NOMINAL incomplete after a link reset");
      end
      read_status(status);
      check(status[STATUS_INCOMPLETE+:4] == 4'b0100 && status[STATUS_FAIL] && status[STATUS_DONE],
            "status after a link reset in NOMINAL");
      log_read = u_links.log_count;
    end
  endtask

  // Wrapper 3 halts while wrapper 1 still runs its element. START from HALTED
  // is refused while either is locked, so NOMINAL never meets the lock of
  // wrapper 1 and its data update never lands on START_ADDR, the register
  // wrapper 1 selected before it was locked. START is held valid at every
  // edge after the abort of wrapper 3, and each response must follow the lock
  // lines at its edge.
  task automatic test_nominal_unlock();
    logic [31:0] rdata;
    logic [ 3:0] locked_at_edge;
    int          refusals;
    int          first_log;
    int          accept_cycle;

    clear_program();
    program_words[0]  = op_select(4'hF);
    program_words[1]  = op_element();
    program_words[2]  = 32'h0000_0D0D;
    program_words[3]  = op_end();
    program_words[10] = op_select(4'hF);
    program_words[11] = op_nominal();
    program_words[12] = op_end();
    load_rom();
    plan(1, 0, OUTCOME_OK, 2000);
    plan(3, 0, OUTCOME_HALT, 40);
    start(1'b0);
    expect_element(4'hF, 32'h0000_0D0D, "element of wrappers 1 and 3");
    wait_halted(1000);
    check(locked[1] && locked[3], "wrapper 1 running and wrapper 3 halted");

    program_words[0] = op_jump(6'd10);
    load_rom();
    sys_refused(CMD_START, 0, 8'd0, 32'd0);
    expect_quiet("START refused with wrappers 1 and 3 locked");
    sys_ok(CMD_WRAPPER_CONTROL, 3, 8'd0, 32'h2, rdata);
    expect_link(CONTROL_WRITE, 4'h8, 36'h2, "abort of the halted wrapper");
    check(!locked[3] && locked[1], "wrapper 3 aborted while wrapper 1 runs");
    first_log = u_links.log_count;

    // START back to back until one is accepted
    refusals = 0;
    @(negedge clk);
    sys_valid   = 1'b1;
    sys_cmd     = CMD_START;
    sys_wrapper = 2'd0;
    sys_addr    = 8'd0;
    sys_wdata   = 32'd0;
    forever begin
      locked_at_edge = locked;
      @(negedge clk);
      check(sys_rsp_valid, "no response to START");
      check(sys_rsp_error == (|locked_at_edge), $sformatf(
            "START response error %0b with lock lines %04b at its edge", sys_rsp_error,
            locked_at_edge));
      if (!sys_rsp_error) break;
      refusals++;
      if (refusals > 3000) fail_test("START never accepted");
    end
    sys_valid    = 1'b0;
    sys_cmd      = 4'hF;
    accept_cycle = u_links.cycle;
    $display("START refused %0d times, accepted %0d cycles after wrapper 1 finished", refusals,
             accept_cycle - u_links.finish_cycle[1]);
    check(refusals > 0, "START accepted while wrapper 1 ran");
    check(u_links.log_count == first_log, "link request before START was accepted");

    expect_nominal(4'hF, 4'hF, "NOMINAL after wrapper 1 finished");
    wait_done(2000);
    expect_quiet("after NOMINAL");
    check(!u_links.refused[1], "NOMINAL select refused by wrapper 1");
    check_word(36'(u_links.register_word[1][6'h00]), 36'(preset_word(1, 6'h00)),
               "START_ADDR of wrapper 1 after NOMINAL");
    for (int k = 0; k < N_MACROS; k++) check(holds_nominal(k), "wrapper without nominal settings");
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
    rst_n       = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "instructions";
    wait_cycles(2);
    check(!sys_ready, "ready during reset");
    apply_reset();

    case (test_name)
      "instructions":      test_instructions();
      "wait":              test_wait();
      "halt":              test_halt();
      "branch":            test_branch();
      "illegal":           test_illegal();
      "ram":               test_ram();
      "sys_port":          test_sys_port();
      "link_reset":        test_link_reset();
      "refused":           test_refused();
      "halt_exit":         test_halt_exit();
      "link_reset_timing": test_link_reset_timing();
      "nominal":           test_nominal();
      "nominal_locked":    test_nominal_locked();
      "nominal_unlock":    test_nominal_unlock();
      default:             fail_test({"unknown test ", test_name});
    endcase

    wait_cycles(5);
    check(accepted == responses, "responses missing");
    check(u_links.overlap_count == 0, "link reset overlapped a request");
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
