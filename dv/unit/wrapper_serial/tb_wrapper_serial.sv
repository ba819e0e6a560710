// =============================================================================
// tb_wrapper_serial.sv: link master and serial wrappers on flash models
// =============================================================================

module tb_wrapper_serial;
  import zmb_pkg::*;
  import zmb_flash_pkg::*;

  localparam int N_LINKS = 4;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int T_ACC = 2;
  localparam int T_HV = 2;
  localparam int WATCHDOG_LIMIT = 200;

  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int SECTOR_WORDS = 1 << OFFSET_BITS;
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int TEST_CYCLES = 200000;
  localparam int WAIT_LIMIT = 20000;

  // Request kinds of the link master
  localparam logic [2:0] KIND_WIR_UPDATE = 3'd0;
  localparam logic [2:0] KIND_DATA_WRITE = 3'd1;
  localparam logic [2:0] KIND_DATA_READ = 3'd2;
  localparam logic [2:0] KIND_CONTROL_WRITE = 3'd3;
  localparam logic [2:0] KIND_CONTROL_READ = 3'd4;
  localparam logic [2:0] KIND_WIR_READ = 3'd5;

  localparam logic [3:0] OPCODE_ELEMENT = 4'd1;
  localparam logic [3:0] OPCODE_SELECT = 4'd2;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic   rst_n;
  longint cycle = 0;
  string  test_name;

  always @(posedge clk) begin
    cycle++;
    if (cycle > TEST_CYCLES) $fatal(1, "TEST FAILED: watchdog");
  end

  // ---------------------------------------------------------------------------
  // Link master
  // ---------------------------------------------------------------------------
  logic               req_valid;
  logic               req_ready;
  logic [        2:0] req_kind;
  logic [N_LINKS-1:0] req_mask;
  logic [       35:0] req_data;
  logic               rsp_valid;
  logic [       31:0] rsp_data;
  logic [N_LINKS-1:0] link_reset_req;
  logic [N_LINKS-1:0] finish;
  logic [N_LINKS-1:0] error;
  logic [N_LINKS-1:0] halted;

  logic [N_LINKS-1:0] master_wsi;
  logic [N_LINKS-1:0] master_select_wir;
  logic [N_LINKS-1:0] master_select_control;
  logic [N_LINKS-1:0] master_capture;
  logic [N_LINKS-1:0] master_shift;
  logic [N_LINKS-1:0] master_update;
  logic [N_LINKS-1:0] link_rst_n;
  logic [N_LINKS-1:0] link_wso;
  logic [N_LINKS-1:0] link_finish;
  logic [N_LINKS-1:0] link_error;
  logic [N_LINKS-1:0] link_halted;

  zmb_link_master #(
      .N_LINKS(N_LINKS)
  ) u_master (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_req_valid          (req_valid),
      .o_req_ready          (req_ready),
      .i_req_kind           (req_kind),
      .i_req_mask           (req_mask),
      .i_req_data           (req_data),
      .o_rsp_valid          (rsp_valid),
      .o_rsp_data           (rsp_data),
      .i_link_reset_req     (link_reset_req),
      .o_finish             (finish),
      .o_error              (error),
      .o_halted             (halted),
      .o_link_wsi           (master_wsi),
      .i_link_wso           (link_wso),
      .o_link_select_wir    (master_select_wir),
      .o_link_select_control(master_select_control),
      .o_link_capture       (master_capture),
      .o_link_shift         (master_shift),
      .o_link_update        (master_update),
      .o_link_rst_n         (link_rst_n),
      .i_link_finish        (link_finish),
      .i_link_error         (link_error),
      .i_link_halted        (link_halted)
  );

  // ---------------------------------------------------------------------------
  // Direct driver on link 0
  // ---------------------------------------------------------------------------
  logic               direct;
  logic               direct_wsi;
  logic               direct_select_wir;
  logic               direct_select_control;
  logic               direct_capture;
  logic               direct_shift;
  logic               direct_update;

  logic [N_LINKS-1:0] wsi;
  logic [N_LINKS-1:0] select_wir;
  logic [N_LINKS-1:0] select_control;
  logic [N_LINKS-1:0] capture;
  logic [N_LINKS-1:0] shift;
  logic [N_LINKS-1:0] update;

  always_comb begin
    wsi            = master_wsi;
    select_wir     = master_select_wir;
    select_control = master_select_control;
    capture        = master_capture;
    shift          = master_shift;
    update         = master_update;
    if (direct) begin
      wsi[0]            = direct_wsi;
      select_wir[0]     = direct_select_wir;
      select_control[0] = direct_select_control;
      capture[0]        = direct_capture;
      shift[0]          = direct_shift;
      update[0]         = direct_update;
    end
  end

  // ---------------------------------------------------------------------------
  // Serial wrappers and flash models
  // ---------------------------------------------------------------------------
  logic       [N_LINKS-1:0][63:0] spare_map;
  flash_req_t [N_LINKS-1:0]       flash;
  flash_rsp_t [N_LINKS-1:0]       flash_rsp;
  logic       [N_LINKS-1:0]       yield;
  logic       [N_LINKS-1:0]       locked;

  for (genvar link = 0; link < N_LINKS; link++) begin : g_link
    zmb_wrapper_serial #(
        .SECTOR_BITS   (SECTOR_BITS),
        .ROW_BITS      (ROW_BITS),
        .COL_BITS      (COL_BITS),
        .T_ACC         (T_ACC),
        .WATCHDOG_LIMIT(WATCHDOG_LIMIT),
        .MACRO_INDEX   (link)
    ) u_serial (
        .i_clk                (clk),
        .i_rst_n              (rst_n),
        .i_link_wsi           (wsi[link]),
        .o_link_wso           (link_wso[link]),
        .i_link_select_wir    (select_wir[link]),
        .i_link_select_control(select_control[link]),
        .i_link_capture       (capture[link]),
        .i_link_shift         (shift[link]),
        .i_link_update        (update[link]),
        .i_link_rst_n         (link_rst_n[link]),
        .o_link_finish        (link_finish[link]),
        .o_link_error         (link_error[link]),
        .o_link_halted        (link_halted[link]),
        .i_spare_map          (spare_map[link]),
        .o_flash              (flash[link]),
        .i_flash              (flash_rsp[link]),
        .i_preempt            (1'b0),
        .o_yield              (yield[link]),
        .o_locked             (locked[link])
    );

    zmb_flash_model #(
        .SECTOR_BITS(SECTOR_BITS),
        .ROW_BITS   (ROW_BITS),
        .COL_BITS   (COL_BITS),
        .T_ACC      (T_ACC),
        .T_HV       (T_HV),
        .MACRO_ID   (link)
    ) u_flash (
        .i_clk       (clk),
        .i_addr      (flash[link].addr),
        .i_wdata     (flash[link].wdata),
        .i_read      (flash[link].read),
        .i_margin    (flash[link].margin),
        .i_prog      (flash[link].prog),
        .i_erase     (flash[link].erase),
        .i_erase_mass(flash[link].erase_mass),
        .i_suspend   (flash[link].suspend),
        .o_rdata     (flash_rsp[link].rdata),
        .o_busy      (flash_rsp[link].busy)
    );
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks;

  task automatic fail(string what);
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $fatal(1, "TEST FAILED: %s", what);
  endtask

  task automatic expect_value(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  function automatic reg_data_t config_mask(reg_addr_t addr);
    case (addr)
      REG_START_ADDR:                                                      return 32'h0001_FFFF;
      REG_SIZE:                                                            return 32'h0000_007F;
      REG_MACRO:                                                           return 32'h0000_0003;
      REG_MODE:                                                            return 32'h0000_0001;
      REG_PROG_WIDTH, REG_SOFT_WIDTH, REG_ERASE_WIDTH, REG_ERASE_PRESCALE: return 32'h0000_FFFF;
      REG_MAX_PULSES:                                                      return 32'h0000_0FFF;
      default:                                                             return 32'h0000_0000;
    endcase
  endfunction

  function automatic reg_data_t config_reset(reg_addr_t addr);
    case (addr)
      REG_SIZE:           return 32'd1;
      REG_PROG_WIDTH:     return 32'd512;
      REG_SOFT_WIDTH:     return 32'd128;
      REG_ERASE_WIDTH:    return 32'd256;
      REG_ERASE_PRESCALE: return 32'd255;
      REG_MAX_PULSES:     return 32'h0000_0488;
      default:            return 32'd0;
    endcase
  endfunction

  function automatic reg_data_t status_word(bit finish_bit, bit error_bit, bit halted_bit,
                                            bit busy_bit, bit refused_bit, bit aborted_bit,
                                            logic [3:0] end_code, int log_count);
    reg_data_t word;
    word        = '0;
    word[0]     = finish_bit;
    word[1]     = error_bit;
    word[2]     = halted_bit;
    word[3]     = busy_bit;
    word[4]     = refused_bit;
    word[5]     = aborted_bit;
    word[11:8]  = end_code;
    word[16:12] = 5'(log_count);
    return word;
  endfunction

  function automatic data_t background_word(int index, bit invert);
    data_t word;
    for (int i = 0; i < DATA_W; i++) begin
      word[i] = (index == 0) ? 1'b0 : 1'((i >> (index - 1)) & 1);
    end
    return invert ? ~word : word;
  endfunction

  function automatic element_t make_element(logic [7:0] id, logic [2:0] op0, logic [2:0] op1,
                                            int op_count, int background);
    element_t element;
    element             = '0;
    element.elem_id     = id;
    element.background  = 4'(background);
    element.op[0]       = op0;
    element.op[1]       = op1;
    element.op_count_m1 = 2'(op_count - 1);
    return element;
  endfunction

  // ---------------------------------------------------------------------------
  // Link requests
  // ---------------------------------------------------------------------------
  task automatic link_request(logic [2:0] kind, logic [N_LINKS-1:0] mask, logic [35:0] data,
                              output logic [31:0] read_data);
    int waited;
    @(negedge clk);
    req_valid = 1'b1;
    req_kind  = kind;
    req_mask  = mask;
    req_data  = data;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    req_kind  = 3'bx;
    req_mask  = 'x;
    req_data  = 'x;
    waited    = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 100) fail("no link master response");
    end
    read_data = rsp_data;
  endtask

  task automatic wir_update(logic [N_LINKS-1:0] mask, logic [3:0] opcode, reg_data_t payload);
    logic [31:0] unused;
    link_request(KIND_WIR_UPDATE, mask, {opcode, payload}, unused);
  endtask

  task automatic start_element(logic [N_LINKS-1:0] mask, element_t element);
    wir_update(mask, OPCODE_ELEMENT, element);
  endtask

  task automatic select_register(logic [N_LINKS-1:0] mask, reg_addr_t addr);
    wir_update(mask, OPCODE_SELECT, 32'(addr));
  endtask

  task automatic write_register(logic [N_LINKS-1:0] mask, reg_addr_t addr, reg_data_t value);
    logic [31:0] unused;
    select_register(mask, addr);
    link_request(KIND_DATA_WRITE, mask, 36'(value), unused);
  endtask

  task automatic data_read(int link, output reg_data_t value);
    link_request(KIND_DATA_READ, N_LINKS'(1) << link, '0, value);
  endtask

  task automatic read_register(int link, reg_addr_t addr, output reg_data_t value);
    select_register(N_LINKS'(1) << link, addr);
    data_read(link, value);
  endtask

  task automatic control_write(logic [N_LINKS-1:0] mask, logic [5:0] pulses, reg_addr_t read_addr);
    logic [31:0] unused;
    link_request(KIND_CONTROL_WRITE, mask, 36'({read_addr, 2'b00, pulses}), unused);
  endtask

  task automatic control_capture(int link, output reg_data_t value);
    link_request(KIND_CONTROL_READ, N_LINKS'(1) << link, '0, value);
  endtask

  task automatic control_read(int link, reg_addr_t addr, output reg_data_t value);
    control_write(N_LINKS'(1) << link, 6'd0, addr);
    control_capture(link, value);
  endtask

  task automatic wir_read(int link, output reg_data_t value);
    link_request(KIND_WIR_READ, N_LINKS'(1) << link, '0, value);
  endtask

  task automatic check_register(int link, reg_addr_t addr, reg_data_t expected);
    reg_data_t value;
    read_register(link, addr, value);
    expect_value($sformatf("link %0d register 0x%02h", link, addr), value, expected);
  endtask

  task automatic check_control(int link, reg_addr_t addr, reg_data_t expected);
    reg_data_t value;
    control_read(link, addr, value);
    expect_value($sformatf("link %0d control read 0x%02h", link, addr), value, expected);
  endtask

  // Waits until every masked link shows finish or halted
  task automatic wait_end(logic [N_LINKS-1:0] mask);
    int waited;
    waited = 0;
    while (((finish | halted) & mask) != mask) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) fail($sformatf("no finish or halt on links 0x%0h", mask));
    end
  endtask

  task automatic wait_halted_low(int link);
    int waited;
    waited = 0;
    while (halted[link]) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) fail("halted did not fall");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Direct driver
  // ---------------------------------------------------------------------------
  // Enables are set after the falling edge and the link output is sampled in
  // the same cycle, before the rising edge that acts on them.
  task automatic direct_cycle(logic capture_bit, logic shift_bit, logic update_bit, logic data_bit,
                              output logic wso);
    @(negedge clk);
    direct_capture = capture_bit;
    direct_shift   = shift_bit;
    direct_update  = update_bit;
    direct_wsi     = data_bit;
    #1;
    wso = link_wso[0];
  endtask

  task automatic direct_idle(int count);
    logic unused;
    repeat (count) direct_cycle(1'b0, 1'b0, 1'b0, 1'b0, unused);
  endtask

  task automatic direct_path(logic wir_bit, logic control_bit);
    @(negedge clk);
    direct_capture        = 1'b0;
    direct_shift          = 1'b0;
    direct_update         = 1'b0;
    direct_select_wir     = wir_bit;
    direct_select_control = control_bit;
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    rst_n                 = 1'b0;
    req_valid             = 1'b0;
    req_kind              = '0;
    req_mask              = '0;
    req_data              = '0;
    link_reset_req        = '0;
    direct                = 1'b0;
    direct_wsi            = 1'b0;
    direct_select_wir     = 1'b0;
    direct_select_control = 1'b0;
    direct_capture        = 1'b0;
    direct_shift          = 1'b0;
    direct_update         = 1'b0;
    spare_map             = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Test: WIR shift and update
  // ---------------------------------------------------------------------------
  task automatic test_wir();
    reg_data_t        value;
    element_t         element;
    logic             wso;
    logic      [35:0] shifted;

    wir_read(0, value);
    expect_value("WIR after reset", value, 0);

    // Unknown opcodes do nothing
    wir_update(4'b0001, 4'd0, 32'h1234_5678);
    wir_update(4'b0001, 4'd15, 32'h0000_0001);
    wir_read(0, value);
    expect_value("WIR after unknown opcodes", value, 0);
    check_register(0, REG_STATUS, 0);

    // SELECT changes the data register address
    check_register(0, REG_SIZE, 1);
    check_register(0, REG_PROG_WIDTH, 512);

    // A reserved op is refused by the decoder, with finish and error
    element = make_element(8'hA5, 3'd4, 3'd0, 1, 0);
    start_element(4'b0001, element);
    wait_end(4'b0001);
    expect_value("finish after refused element", finish[0], 1);
    expect_value("error after refused element", error[0], 1);
    wir_read(0, value);
    expect_value("WIR after element", value, element);
    check_control(0, REG_STATUS, status_word(1, 1, 0, 0, 0, 0, END_RESERVED_OP, 0));

    // Capture shows a zero opcode above the WIR
    direct = 1'b1;
    direct_path(1'b1, 1'b0);
    direct_cycle(1'b1, 1'b0, 1'b0, 1'b0, wso);
    for (int i = 0; i < 36; i++) begin
      direct_cycle(1'b0, 1'b1, 1'b0, 1'b0, wso);
      shifted[i] = wso;
    end
    direct_cycle(1'b1, 1'b0, 1'b0, 1'b0, wso);
    direct_cycle(1'b0, 1'b0, 1'b1, 1'b0, wso);
    direct_idle(1);
    direct_path(1'b0, 1'b0);
    direct = 1'b0;
    expect_value("WIR shifted out", shifted, {4'd0, element});

    // Element after a finished element clears finish in the response cycle
    element = make_element(8'h11, OP_READ1, 3'd0, 1, 0);
    start_element(4'b0001, element);
    expect_value("finish in the response cycle", finish[0], 0);
    expect_value("error in the response cycle", error[0], 0);
    wait_end(4'b0001);
    expect_value("error after read element", error[0], 0);
  endtask

  // ---------------------------------------------------------------------------
  // Test: element end to end
  // ---------------------------------------------------------------------------
  task automatic test_element();
    element_t element;
    reg_data_t value;
    int start_cycle;

    write_register(4'b0001, REG_START_ADDR, 32'(2 * SECTOR_WORDS));
    write_register(4'b0001, REG_SIZE, 2);
    flash_macros[0].clear_counters();

    element = make_element(8'h21, OP_READ1, 3'd0, 1, 0);
    start_element(4'b0001, element);
    start_cycle = int'(cycle);
    expect_value("locked after element update", locked[0], 1);
    expect_value("finish low while running", finish[0], 0);
    wait_end(4'b0001);
    $display("element of %0d reads ended after %0d cycles", 2 * SECTOR_WORDS,
             int'(cycle) - start_cycle);

    expect_value("finish line", finish[0], 1);
    expect_value("error line", error[0], 0);
    expect_value("halted line", halted[0], 0);
    expect_value("reads on the macro", flash_macros[0].reads_by_margin[0], 2 * SECTOR_WORDS);
    expect_value("reads on another macro", flash_macros[1].reads, 0);
    check_register(0, REG_STATUS, status_word(1, 0, 0, 0, 0, 0, END_OK, 0));
    read_register(0, REG_ELEMENT, value);
    expect_value("ELEMENT register", value, element);
  endtask

  // ---------------------------------------------------------------------------
  // Test: WIR update refused while locked
  // ---------------------------------------------------------------------------
  task automatic test_locked_refusal();
    element_t  element;
    element_t  other;
    reg_data_t value;

    // Four reads per word keep the element running through the whole test
    write_register(4'b0001, REG_SIZE, SECTORS);
    element = make_element(8'h31, OP_READ1, OP_READ1, 4, 0);
    element.op[2] = OP_READ1;
    element.op[3] = OP_READ1;
    other = make_element(8'h32, OP_READ0, 3'd0, 1, 1);
    start_element(4'b0001, element);
    expect_value("locked", locked[0], 1);

    start_element(4'b0001, other);
    wir_read(0, value);
    expect_value("WIR after refused update", value, element);
    check_control(0, REG_STATUS, status_word(0, 0, 0, 1, 1, 0, END_OK, 0));

    control_write(4'b0001, 6'b10_0000, REG_STATUS);
    control_capture(0, value);
    expect_value("refused cleared", value, status_word(0, 0, 0, 1, 0, 0, END_OK, 0));

    // Configuration write on the SELECT taken before the lock
    link_request(KIND_DATA_WRITE, 4'b0001, 36'd1, value);
    data_read(0, value);
    expect_value("SIZE after a write while locked", value, SECTORS);
    check_control(0, REG_STATUS, status_word(0, 0, 0, 1, 1, 0, END_OK, 0));
    control_write(4'b0001, 6'b10_0000, REG_STATUS);

    // SELECT is refused as well, so the data path stays on SIZE
    select_register(4'b0001, REG_PROG_WIDTH);
    data_read(0, value);
    expect_value("SIZE through the old SELECT", value, SECTORS);
    check_control(0, REG_STATUS, status_word(0, 0, 0, 1, 1, 0, END_OK, 0));
    control_write(4'b0001, 6'b10_0000, REG_STATUS);

    // Configuration write after the refused SELECT, dropped without a refusal
    link_request(KIND_DATA_WRITE, 4'b0001, 36'd1, value);
    data_read(0, value);
    expect_value("SIZE after refused write", value, SECTORS);
    check_control(0, REG_STATUS, status_word(0, 0, 0, 1, 0, 0, END_OK, 0));
    wir_read(0, value);
    expect_value("WIR still the running element", value, element);

    control_write(4'b0001, 6'b00_0010, REG_STATUS);
    wait_end(4'b0001);
    expect_value("error after abort", error[0], 0);
    check_control(0, REG_STATUS, status_word(1, 0, 0, 0, 0, 1, END_ABORTED, 0));

    // Unlocked, the data path stays closed until a SELECT is taken
    link_request(KIND_DATA_WRITE, 4'b0001, 36'd1, value);
    data_read(0, value);
    expect_value("SIZE after a write behind the refused SELECT", value, SECTORS);
    check_control(0, REG_STATUS, status_word(1, 0, 0, 0, 0, 1, END_ABORTED, 0));
    write_register(4'b0001, REG_SIZE, 2);
    data_read(0, value);
    expect_value("SIZE after a SELECT taken unlocked", value, 2);
    write_register(4'b0001, REG_SIZE, SECTORS);

    // Unlocked again: the update is taken
    start_element(4'b0001, other);
    wir_read(0, value);
    expect_value("WIR after unlocked update", value, other);
    control_write(4'b0001, 6'b00_0010, REG_STATUS);
    wait_end(4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // Test: configuration registers over the data path
  // ---------------------------------------------------------------------------
  task automatic test_data_access();
    reg_data_t written[9];
    reg_data_t value;

    for (int addr = 0; addr <= int'(REG_MAX_PULSES); addr++) begin
      check_register(2, reg_addr_t'(addr), config_reset(reg_addr_t'(addr)));
    end

    for (int addr = 0; addr <= int'(REG_MAX_PULSES); addr++) begin
      written[addr] = $urandom();
      write_register(4'b0100, reg_addr_t'(addr), written[addr]);
    end
    for (int addr = 0; addr <= int'(REG_MAX_PULSES); addr++) begin
      check_register(2, reg_addr_t'(addr), written[addr] & config_mask(reg_addr_t'(addr)));
    end

    // Read-only and unlisted words refuse without the sticky flag
    write_register(4'b0100, REG_STATUS, 32'hFFFF_FFFF);
    write_register(4'b0100, REG_ELEMENT, 32'hFFFF_FFFF);
    write_register(4'b0100, 6'h09, 32'hFFFF_FFFF);
    write_register(4'b0100, 6'h3F, 32'hFFFF_FFFF);
    check_register(2, REG_STATUS, 0);
    check_register(2, REG_ELEMENT, 0);
    check_register(2, 6'h09, 0);
    check_register(2, 6'h3F, 0);
    check_register(2, REG_CONTROL, 0);

    // Broadcast write reaches the masked links only
    value = 32'h0000_1357;
    write_register(4'b1010, REG_PROG_WIDTH, value);
    check_register(1, REG_PROG_WIDTH, value);
    check_register(3, REG_PROG_WIDTH, value);
    check_register(0, REG_PROG_WIDTH, 512);
    check_register(2, REG_PROG_WIDTH, written[REG_PROG_WIDTH] & 32'hFFFF);
  endtask

  // ---------------------------------------------------------------------------
  // Test: control path on a halted wrapper
  // ---------------------------------------------------------------------------
  task automatic test_control_locked();
    element_t  element;
    reg_data_t value;

    write_register(4'b0001, REG_MODE, 1);
    element = make_element(8'h5A, OP_READ0, 3'd0, 1, 0);
    start_element(4'b0001, element);
    wait_end(4'b0001);
    expect_value("halted line", halted[0], 1);
    expect_value("error line", error[0], 1);
    expect_value("finish line", finish[0], 0);

    check_control(0, REG_STATUS, status_word(0, 1, 1, 1, 0, 0, END_OK, 1));
    check_control(0, REG_ERR_ADDR, 32'h8000_0000);
    check_control(0, REG_ERR_DATA0, 32'hFFFF_FFFF);
    check_control(0, REG_ERR_DATA1, 32'hFFFF_FFFF);
    check_control(0, REG_ERR_DATA2, 32'h0000_5AFF);
    check_control(0, REG_LOG_DATA0, 32'hFFFF_FFFF);
    check_control(0, REG_LOG_EXP0, 32'h0000_0000);

    // Log head read, then pop
    control_read(0, REG_LOG_ADDR, value);
    expect_value("log head", value, 32'h8000_0000);
    control_write(4'b0001, 6'b00_0100, REG_STATUS);
    control_capture(0, value);
    expect_value("status after pop", value, status_word(0, 1, 1, 1, 0, 0, END_OK, 0));
    control_read(0, REG_LOG_ADDR, value);
    expect_value("log empty", value[31], 0);

    // Continue reaches the next word, which halts again
    control_write(4'b0001, 6'b00_0001, REG_ERR_ADDR);
    wait_halted_low(0);
    wait_end(4'b0001);
    expect_value("halted again", halted[0], 1);
    control_capture(0, value);
    expect_value("second fail address", value, 32'h8000_0000 | 32'(1 << COL_BITS));

    control_write(4'b0001, 6'b00_0010, REG_STATUS);
    wait_end(4'b0001);
    wait_halted_low(0);
    wait_end(4'b0001);
    expect_value("finish after abort", finish[0], 1);
    expect_value("error after abort", error[0], 1);
    control_capture(0, value);
    expect_value("status after abort", value, status_word(1, 1, 0, 0, 0, 1, END_ABORTED, 1));
  endtask

  // ---------------------------------------------------------------------------
  // Test: control accesses across the end of an element
  // ---------------------------------------------------------------------------
  int config_writes = 0;

  always @(posedge clk) begin
    if (g_link[0].u_serial.u_wrapper.i_reg_write &&
        g_link[0].u_serial.u_wrapper.i_reg_addr <= REG_MAX_PULSES) begin
      config_writes++;
    end
  end

  task automatic test_control_meets_end();
    element_t element;
    reg_data_t value;
    int straddled;
    int finish_cycle;
    int writes_before;
    logic [63:0] finish_seen;

    write_register(4'b0001, REG_PROG_WIDTH, 32'h0000_0123);
    straddled = 0;

    // The stream of control accesses starts later in every run, so the end of
    // the element sweeps across the phase of one access
    for (int run = 0; run < 8; run++) begin
      element = make_element(8'(8'h40 + run), OP_READ1, 3'd0, 1, 0);
      start_element(4'b0001, element);
      writes_before = config_writes;
      finish_cycle  = -1;

      fork
        begin
          while (!finish[0]) @(negedge clk);
          finish_cycle = int'(cycle);
          if (!req_ready) straddled++;
        end
        begin
          wait_cycles(5 * run);
          while (finish_cycle < 0) begin
            if ($urandom_range(1)) control_write(4'b0001, 6'd0, REG_STATUS);
            else control_capture(0, value);
            wait_cycles($urandom_range(3));
          end
          control_write(4'b0001, 6'd0, REG_STATUS);
        end
      join

      finish_seen = 64'(finish[0]);
      expect_value("finish after the element", finish_seen, 1);
      expect_value("configuration writes during control accesses", config_writes - writes_before,
                   0);
      check_control(0, REG_STATUS, status_word(1, 0, 0, 0, 0, 0, END_OK, 0));
    end

    $display("%0d of 8 element ends fell inside a control access", straddled);
    if (straddled == 0) fail("no element end met a control access");
    check_register(0, REG_PROG_WIDTH, 32'h0000_0123);
  endtask

  // ---------------------------------------------------------------------------
  // Test: link reset in the middle of an element
  // ---------------------------------------------------------------------------
  task automatic test_link_reset();
    element_t element;
    reg_data_t value;
    logic [31:0] read_data;

    write_register(4'b0011, REG_PROG_WIDTH, 32'h0000_0077);
    write_register(4'b0011, REG_SIZE, SECTORS);
    flash_macros[1].clear_counters();
    element = make_element(8'h61, OP_READ1, 3'd0, 1, 0);
    start_element(4'b0011, element);
    wait_cycles(100);
    expect_value("link 0 locked", locked[0], 1);

    // Pulse in cycle p, reset low in p+1 and p+2, request accepted at edge p+2
    // so that its first enable falls in p+3
    @(negedge clk);
    link_reset_req = 4'b0001;
    @(negedge clk);
    link_reset_req = 4'b0000;
    expect_value("link reset low", link_rst_n, 4'b1110);
    expect_value("master ready for the first cycle", req_ready, 1);
    req_valid = 1'b1;
    req_kind  = KIND_WIR_UPDATE;
    req_mask  = 4'b0001;
    req_data  = {OPCODE_SELECT, 32'(REG_PROG_WIDTH)};
    @(negedge clk);
    req_valid = 1'b0;
    expect_value("link reset still low", link_rst_n, 4'b1110);
    expect_value("locked cleared", locked[0], 0);
    expect_value("read strobe low", flash[0].read, 0);
    @(negedge clk);
    expect_value("link reset released", link_rst_n, 4'b1111);
    expect_value("first enable after the reset", shift[0], 1);
    while (!rsp_valid) @(negedge clk);

    expect_value("finish after link reset", finish[0], 0);
    data_read(0, value);
    expect_value("PROG_WIDTH back to reset", value, 512);
    check_control(1, REG_PROG_WIDTH, 32'h0000_0077);
    expect_value("link 1 still locked", locked[1], 1);

    // Capture as the first enable after a second reset
    @(negedge clk);
    link_reset_req = 4'b0001;
    @(negedge clk);
    link_reset_req = 4'b0000;
    req_valid = 1'b1;
    req_kind = KIND_WIR_READ;
    req_mask = 4'b0001;
    @(negedge clk);
    req_valid = 1'b0;
    @(negedge clk);
    expect_value("capture after the reset", capture[0] & link_rst_n[0], 1);
    while (!rsp_valid) @(negedge clk);
    read_data = rsp_data;
    expect_value("WIR after link reset", read_data, 0);

    // Link 1 runs on, and link 0 runs a new element
    wait_end(4'b0010);
    expect_value("link 1 error", error[1], 0);
    expect_value("link 1 reads", flash_macros[1].reads_by_margin[0], SECTORS * SECTOR_WORDS);
    check_register(1, REG_STATUS, status_word(1, 0, 0, 0, 0, 0, END_OK, 0));

    start_element(4'b0001, make_element(8'h62, OP_READ1, 3'd0, 1, 0));
    wait_end(4'b0001);
    expect_value("link 0 error after restart", error[0], 0);
    check_register(0, REG_STATUS, status_word(1, 0, 0, 0, 0, 0, END_OK, 0));
  endtask

  // ---------------------------------------------------------------------------
  // Test: link reset during an erase pulse
  // ---------------------------------------------------------------------------
  task automatic test_link_reset_pulse();
    int waited;

    spare_map = '1;
    write_register(4'b0001, REG_ERASE_WIDTH, 200);
    write_register(4'b0001, REG_ERASE_PRESCALE, 0);
    flash_macros[0].set_widths(512, 128, 200);
    flash_macros[0].clear_counters();

    start_element(4'b0001, make_element(8'h91, OP_ERASE, 3'd0, 1, 0));
    waited = 0;
    while (!flash[0].erase) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) fail("no erase pulse");
    end
    wait_cycles(20);

    @(negedge clk);
    link_reset_req = 4'b0001;
    @(negedge clk);
    link_reset_req = 4'b0000;
    @(negedge clk);
    expect_value("erase low after the first reset edge", flash[0].erase, 0);
    expect_value("prog low", flash[0].prog, 0);
    wait_cycles(4);
    flash_macros[0].close_pending();
    expect_value("aborted pulses", flash_macros[0].aborted_ops, 1);

    // The wrapper starts again from reset values and runs a read element
    check_register(0, REG_ERASE_WIDTH, 256);
    start_element(4'b0001, make_element(8'h92, OP_READ1, 3'd0, 1, 0));
    wait_end(4'b0001);
    expect_value("error after restart", error[0], 0);
    expect_value("protocol errors", flash_macros[0].protocol_errors, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Test: enables in random order with random gaps
  // ---------------------------------------------------------------------------
  // Model of one idle wrapper after reset: the data path is selected on
  // PROG_WIDTH, and every other word reads its reset value. Random control
  // pulses are harmless here, because continue and abort need a lock and the
  // log and histogram are empty.
  task automatic test_random_enables(int accesses);
    logic      [35:0] wir_shift;
    logic      [31:0] data_shift;
    logic      [31:0] control_shift;
    logic      [15:0] prog_width;
    reg_addr_t        read_addr;
    logic             wso;
    logic             data_bit;
    int               path;
    int               steps;
    int               action;
    int               shifts;

    select_register(4'b0001, REG_PROG_WIDTH);
    prog_width = 16'd512;

    // Start every register from a known value
    control_write(4'b0001, 6'd0, REG_STATUS);
    control_shift = {18'd0, REG_STATUS, 8'd0};
    read_addr     = REG_STATUS;
    wir_update(4'b0001, 4'd0, 32'd0);
    wir_shift = '0;
    link_request(KIND_DATA_READ, 4'b0001, '0, data_shift);
    data_shift = '0;

    direct = 1'b1;
    shifts = 0;
    for (int access = 0; access < accesses; access ++) begin
      path = $urandom_range(2);
      direct_path(path == 1, path == 2);
      direct_idle($urandom_range(2));
      steps = $urandom_range(1, 48);

      for (int step = 0; step < steps; step++) begin
        action   = $urandom_range(9);
        data_bit = 1'($urandom());
        if (action == 0) begin
          direct_cycle(1'b1, 1'b0, 1'b0, 1'b0, wso);
          case (path)
            1:       wir_shift = {4'd0, 32'd0};
            2: begin
              control_shift = (read_addr == REG_PROG_WIDTH) ? 32'(prog_width) :
                  config_reset(read_addr);
            end
            default: data_shift = 32'(prog_width);
          endcase
        end else begin
          direct_cycle(1'b0, 1'b1, 1'b0, data_bit, wso);
          shifts++;
          case (path)
            1: begin
              expect_value("WIR path output", wso, wir_shift[0]);
              wir_shift = {data_bit, wir_shift[35:1]};
            end
            2: begin
              expect_value("control path output", wso, control_shift[0]);
              control_shift = {data_bit, control_shift[31:1]};
            end
            default: begin
              expect_value("data path output", wso, data_shift[0]);
              data_shift = {data_bit, data_shift[31:1]};
            end
          endcase
        end
        direct_idle($urandom_range(3));
      end

      // Close the access, the WIR path with a harmless capture first
      if (path == 1) begin
        direct_cycle(1'b1, 1'b0, 1'b0, 1'b0, wso);
        wir_shift = '0;
        direct_idle($urandom_range(2));
      end
      direct_cycle(1'b0, 1'b0, 1'b1, 1'b0, wso);
      case (path)
        2:       read_addr = control_shift[13:8];
        1:       ;
        default: prog_width = data_shift[15:0];
      endcase
      direct_idle($urandom_range(3));
    end
    direct_path(1'b0, 1'b0);
    direct_idle(1);
    direct = 1'b0;
    $display("%0d accesses, %0d shifts", accesses, shifts);

    check_register(0, REG_PROG_WIDTH, 32'(prog_width));
    check_control(0, REG_STATUS, 0);
    expect_value("locked after random enables", locked[0], 0);
  endtask

  // ---------------------------------------------------------------------------
  // Test: one element broadcast to four links
  // ---------------------------------------------------------------------------
  task automatic test_broadcast();
    data_t        expected;
    addr_t        addr;
    logic  [31:0] read_data;
    int           lowest;

    spare_map = '1;
    write_register(4'b1111, REG_START_ADDR, 32'(SECTOR_WORDS));
    write_register(4'b1111, REG_PROG_WIDTH, 8);
    write_register(4'b1111, REG_SOFT_WIDTH, 4);
    write_register(4'b1111, REG_ERASE_WIDTH, 4);
    write_register(4'b1111, REG_ERASE_PRESCALE, 0);
    for (int link = 0; link < N_LINKS; link++) begin
      flash_macros[link].set_widths(8, 4, 4);
      flash_macros[link].clear_counters();
    end

    start_element(4'b1111, make_element(8'h71, OP_ERASE, 3'd0, 1, 0));
    expect_value("all links locked", locked, 4'b1111);
    wait_end(4'b1111);
    expect_value("erase errors", error, 0);

    start_element(4'b1111, make_element(8'h72, OP_PROGRAM, OP_READ0, 2, 2));
    wait_end(4'b1111);
    expect_value("program errors", error, 0);
    expect_value("finish lines", finish, 4'b1111);

    expected = background_word(2, 1'b0);
    for (int link = 0; link < N_LINKS; link++) begin
      expect_value($sformatf("link %0d erase pulses", link), flash_macros[link].erase_pulses, 1);
      for (int word = 0; word < SECTOR_WORDS; word++) begin
        addr = addr_t'(SECTOR_WORDS + word);
        expect_value($sformatf("macro %0d word 0x%0h", link, addr), flash_macros[link].peek(addr),
                     expected);
      end
      expect_value($sformatf("macro %0d sector 0", link), flash_macros[link].peek(0), '1);
      check_register(link, REG_STATUS, status_word(1, 0, 0, 0, 0, 0, END_OK, 0));
    end

    // A read of several links returns the lowest one
    for (int link = 0; link < N_LINKS; link++) begin
      write_register(N_LINKS'(1) << link, REG_PROG_WIDTH, 32'(16'h1000 + link));
    end
    select_register(4'b1111, REG_PROG_WIDTH);
    for (int mask = 1; mask < (1 << N_LINKS); mask++) begin
      link_request(KIND_DATA_READ, N_LINKS'(mask), '0, read_data);
      for (int link = N_LINKS - 1; link >= 0; link--) begin
        if (mask[link]) lowest = link;
      end
      expect_value($sformatf("read of links 0x%0h", mask), read_data, 32'(16'h1000 + lowest));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: fail records carry the wrapper's macro index
  // ---------------------------------------------------------------------------
  task automatic test_macro_index();
    write_register(4'b0100, REG_MODE, 1);
    start_element(4'b0100, make_element(8'h81, OP_READ0, 3'd0, 1, 0));
    wait_end(4'b0100);
    expect_value("halted line", halted[2], 1);
    check_control(2, REG_ERR_ADDR, 32'h8000_0000 | (32'd2 << 17));
    control_write(4'b0100, 6'b00_0010, REG_STATUS);
    wait_halted_low(2);
    wait_end(4'b0100);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    checks = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "wir";
    apply_reset();

    case (test_name)
      "wir":               test_wir();
      "element":           test_element();
      "locked_refusal":    test_locked_refusal();
      "data_access":       test_data_access();
      "control_locked":    test_control_locked();
      "control_meets_end": test_control_meets_end();
      "link_reset":        test_link_reset();
      "link_reset_pulse":  test_link_reset_pulse();
      "random_enables":    test_random_enables(200);
      "broadcast":         test_broadcast();
      "macro_index":       test_macro_index();
      default:             fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(4);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
