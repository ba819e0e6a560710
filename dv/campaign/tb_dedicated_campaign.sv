// =============================================================================
// tb_dedicated_campaign.sv: ROM March campaign and run time, dedicated top
// =============================================================================

module tb_dedicated_campaign;

  import zmb_pkg::*;
  import zmb_flash_pkg::*;
  import tb_campaign_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry and timing
  // ---------------------------------------------------------------------------
  localparam int N_MACROS = 4;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int T_ACC = 2;
  localparam int T_HV = 2;
  localparam int WATCHDOG_LIMIT = 1024;
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int WORDS = 1 << (SECTOR_BITS + ROW_BITS + COL_BITS);
  localparam int PROGRAM_WORDS = 64;

  // Scaled widths of the campaign, as in the shared-top campaign
  localparam int SCALED_PROG_WIDTH = 8;
  localparam int SCALED_SOFT_WIDTH = 4;
  localparam int SCALED_ERASE_WIDTH = 4;
  localparam int SCALED_ERASE_PRESCALE = 1;

  // System port commands
  localparam logic [3:0] SYS_STATUS = 4'd0;
  localparam logic [3:0] SYS_LOAD_RAM = 4'd1;
  localparam logic [3:0] SYS_WRITE_SPARE = 4'd2;
  localparam logic [3:0] SYS_START = 4'd4;
  localparam logic [3:0] SYS_WRAPPER_READ = 4'd6;
  localparam logic [3:0] SYS_WRAPPER_WRITE = 4'd7;

  localparam int OPCODE_END = 0;
  localparam int OPCODE_ELEMENT = 3;
  localparam int OPCODE_NOMINAL = 8;

  // Word of the in-word disturb test
  localparam logic [16:0] PAIR_WORD = 17'h2B;

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  longint unsigned cycle_limit;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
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

  zmb_dedicated_top #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_dut (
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
      .i_hsel            (1'b0),
      .i_haddr           (32'd0),
      .i_htrans          (2'd0),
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
      .o_halted          (halted)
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
  // Reference copy of the ROM
  // ---------------------------------------------------------------------------
  // Read apart from the DUT's own ROM, so the op counts come from the same
  // constant table
  logic        rom_read;
  logic [ 5:0] rom_addr;
  logic [31:0] rom_data;

  zmb_instr_rom #(
      .SECTOR_BITS(SECTOR_BITS)
  ) u_rom (
      .i_clk (clk),
      .i_read(rom_read),
      .i_addr(rom_addr),
      .o_data(rom_data)
  );

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  zmb_flash_array cells[N_MACROS];
  string kind_names[KINDS] = '{"GPD", "GED", "DPD", "DED", "RD", "OE", "SA"};
  int errors;
  int checks;
  bit [31:0] rom_words[PROGRAM_WORDS];
  bit rom_fetched = 1'b0;

  function automatic void error(string text);
    errors++;
    $display("ERROR: %s", text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  // ---------------------------------------------------------------------------
  // System port master
  // ---------------------------------------------------------------------------
  task automatic sys_access(input logic [3:0] cmd, input int wrapper, input int addr,
                            input bit [31:0] wdata, output bit rsp_error, output bit [31:0] rdata);
    @(negedge clk);
    sys_valid   = 1'b1;
    sys_cmd     = cmd;
    sys_wrapper = 2'(wrapper);
    sys_addr    = 8'(addr);
    sys_wdata   = wdata;
    do @(posedge clk); while (sys_ready !== 1'b1);
    #1;
    sys_valid = 1'b0;
    while (sys_rsp_valid !== 1'b1) @(posedge clk);
    rsp_error = sys_rsp_error;
    rdata     = sys_rdata;
    @(negedge clk);
  endtask

  task automatic sys_command(logic [3:0] cmd, int wrapper, int addr, bit [31:0] wdata);
    bit        rsp_error;
    bit [31:0] rdata;
    sys_access(cmd, wrapper, addr, wdata, rsp_error, rdata);
    if (rsp_error) error($sformatf("system command %0d to wrapper %0d refused", cmd, wrapper));
  endtask

  task automatic wrapper_read(int wrapper, reg_addr_t register, output bit [31:0] data);
    bit rsp_error;
    sys_access(SYS_WRAPPER_READ, wrapper, int'(register), 32'd0, rsp_error, data);
    if (rsp_error) error($sformatf("wrapper %0d read of %02h refused", wrapper, register));
  endtask

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  task automatic fetch_rom();
    for (int pc = 0; pc < PROGRAM_WORDS; pc++) begin
      @(negedge clk);
      rom_read = 1'b1;
      rom_addr = 6'(pc);
      @(negedge clk);
      rom_read    = 1'b0;
      rom_words[pc] = rom_data;
    end
    rom_fetched = 1'b1;
  endtask

  // The ROM's words without its NOMINAL word, which would restore the nominal
  // widths, run from the RAM at the scaled widths written before START
  task automatic load_scaled_program();
    int ram_pc = 0;
    int dropped = 0;
    if (!rom_fetched) fetch_rom();
    for (int pc = 0; pc < PROGRAM_WORDS; pc++) begin
      if (int'(rom_words[pc][31:28]) == OPCODE_NOMINAL) begin
        dropped++;
        continue;
      end
      sys_command(SYS_LOAD_RAM, 0, ram_pc, rom_words[pc]);
      ram_pc++;
      if (int'(rom_words[pc][31:28]) == OPCODE_ELEMENT && pc + 1 < PROGRAM_WORDS) begin
        pc++;
        sys_command(SYS_LOAD_RAM, 0, ram_pc, rom_words[pc]);
        ram_pc++;
      end
    end
    for (; ram_pc < PROGRAM_WORDS; ram_pc++) sys_command(SYS_LOAD_RAM, 0, ram_pc, OPCODE_END);
    check(dropped == 1, $sformatf("the ROM holds %0d NOMINAL words, expected 1", dropped));
  endtask

  task automatic write_scaled_widths();
    for (int m = 0; m < N_MACROS; m++) begin
      sys_command(SYS_WRAPPER_WRITE, m, int'(REG_PROG_WIDTH), SCALED_PROG_WIDTH);
      sys_command(SYS_WRAPPER_WRITE, m, int'(REG_SOFT_WIDTH), SCALED_SOFT_WIDTH);
      sys_command(SYS_WRAPPER_WRITE, m, int'(REG_ERASE_WIDTH), SCALED_ERASE_WIDTH);
      sys_command(SYS_WRAPPER_WRITE, m, int'(REG_ERASE_PRESCALE), SCALED_ERASE_PRESCALE);
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (T_HV + 2) @(negedge clk);
  endtask

  task automatic prepare_run(bit scaled_widths);
    foreach (cells[m]) begin
      cells[m].clear_faults();
      cells[m].erase_all();
      cells[m].clear_counters();
      cells[m].op_log.delete();
      if (scaled_widths)
        cells[m].set_widths(SCALED_PROG_WIDTH, SCALED_SOFT_WIDTH,
                            SCALED_ERASE_WIDTH * (SCALED_ERASE_PRESCALE + 1));
      else
        cells[m].set_widths(PROG_WIDTH_RESET, SOFT_WIDTH_RESET,
                            ERASE_WIDTH_RESET * (ERASE_PRESCALE_RESET + 1));
    end
    reset_dut();
    for (int m = 0; m < N_MACROS; m++) begin
      sys_command(SYS_WRITE_SPARE, m, 0, 32'((64'd1 << SECTORS) - 1));
      sys_command(SYS_WRITE_SPARE, m, 1, 32'd0);
    end
    if (scaled_widths) begin
      write_scaled_widths();
      load_scaled_program();
    end
  endtask

  // START accepted to the rise of done, in cycles. Scaled runs start the RAM.
  task automatic run_program(input bit scaled_widths, output longint unsigned run_cycles);
    longint unsigned start_cycle;
    sys_command(SYS_START, 0, scaled_widths ? 1 : 0, 32'd0);
    start_cycle = cycle;
    do @(posedge clk); while (done !== 1'b1);
    run_cycles = cycle - start_cycle;
    sys_command(SYS_STATUS, 0, 0, 32'd0);
    check(halted !== 1'b1, "controller halted in continue mode");
  endtask

  // Records logged or counted by a wrapper over the whole program
  task automatic logged(int wrapper, output int count);
    bit [31:0] status;
    bit [31:0] overflow;
    wrapper_read(wrapper, REG_STATUS, status);
    wrapper_read(wrapper, REG_OVERFLOW, overflow);
    count = int'(status[STATUS_LOG_COUNT+:5]) + int'(overflow[23:0]);
    check(status[STATUS_END_CODE+:4] == END_OK, $sformatf(
          "wrapper %0d: last element ended with code %0d", wrapper, status[STATUS_END_CODE+:4]));
  endtask

  // ---------------------------------------------------------------------------
  // Op counts per element, fault-free
  // ---------------------------------------------------------------------------
  function automatic int element_ops(element_t element);
    int reads = 0;
    int programs = 0;
    if (element.op[0] == OP_ERASE) return element.mass_erase ? 1 + 2 * WORDS : SECTORS + 2 * WORDS;
    for (int i = 0; i <= int'(element.op_count_m1); i++) begin
      if (element.op[i] == OP_PROGRAM) programs++;
      else reads++;
    end
    return WORDS * (reads + 2 * programs);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // ROM March from START ROM at nominal widths on four macros. Each element is
  // charged with its slowest macro.
  task automatic test_run_time();
    element_t        elements    [       $];
    longint unsigned run_cycles;
    longint unsigned model_total;
    longint unsigned macro_time;
    longint unsigned slowest;
    int              position    [N_MACROS];
    int              count;
    real             ratio;

    cycle_limit = cycle + 40_000_000;
    fetch_rom();
    for (int pc = 0; pc < PROGRAM_WORDS - 1; pc++)
      if (int'(rom_words[pc][31:28]) == OPCODE_ELEMENT) begin
        elements.push_back(element_t'(rom_words[pc+1]));
        pc++;
      end

    prepare_run(1'b0);
    run_program(1'b0, run_cycles);
    check(fail === 1'b0, "fault-free run ended with fail");
    for (int m = 0; m < N_MACROS; m++) begin
      logged(m, count);
      check(count == 0, $sformatf("fault-free macro %0d logged %0d records", m, count));
      position[m] = 0;
    end

    model_total = 0;
    foreach (elements[e]) begin
      slowest = 0;
      for (int m = 0; m < N_MACROS; m++) begin
        macro_time = 0;
        for (int i = 0; i < element_ops(elements[e]); i++) begin
          zmb_flash_op op;
          if (position[m] >= cells[m].op_log.size()) begin
            error($sformatf("macro %0d: op log ends in element %0d", m, elements[e].elem_id));
            break;
          end
          op = cells[m].op_log[position[m]];
          position[m]++;
          if (op.kind == FLASH_READ) macro_time += T_ACC;
          else macro_time += op.pulse_cycles + T_HV;
        end
        if (macro_time > slowest) slowest = macro_time;
      end
      model_total += slowest;
    end
    for (int m = 0; m < N_MACROS; m++)
      check(position[m] == cells[m].op_log.size(), $sformatf(
            "macro %0d: %0d ops beyond the ROM's elements", m, cells[m].op_log.size() - position[m]
            ));

    ratio = real'(run_cycles) / real'(model_total);
    $display("geometry %0d sectors of %0d rows of %0d words, %0d macros, continue mode", SECTORS,
             1 << ROW_BITS, 1 << COL_BITS, N_MACROS);
    $display("run %0d cycles from START to done, slowest-macro model time %0d cycles", run_cycles,
             model_total);
    $display("TARGET rom_run_time ratio=%.4f limit=1.02 %s", ratio,
             ratio <= 1.02 ? "PASS" : "FAIL");
    check(ratio <= 1.02, "ROM March run time over 1.02");
  endtask

  // The ROM's elements from the RAM at scaled widths, one fault per macro a run
  task automatic test_campaign();
    int              campaign_seed;
    int              first;
    int              count;
    int              detected       [   KINDS];
    int              drawn          [   KINDS];
    int              total_detected;
    int              records;
    real             percent;
    longint unsigned run_cycles;
    zmb_flash_fault  faults         [N_MACROS];
    string           misses         [       $];

    if (!$value$plusargs("CAMPAIGN_SEED=%d", campaign_seed)) campaign_seed = 1;
    if (!$value$plusargs("FIRST=%d", first)) first = 0;
    if (!$value$plusargs("COUNT=%d", count)) count = 2000;
    cycle_limit = cycle + 100_000 * longint'(count + N_MACROS);
    foreach (cells[m]) cells[m].log_enable = 1'b0;
    foreach (detected[k]) begin
      detected[k] = 0;
      drawn[k]    = 0;
    end
    total_detected = 0;

    for (int index = first; index < first + count; index += N_MACROS) begin
      prepare_run(1'b1);
      for (int m = 0; m < N_MACROS && index + m < first + count; m++) begin
        faults[m] = campaign_fault(campaign_seed, index + m, SECTOR_BITS, ROW_BITS, COL_BITS);
        if (faults[m] == null) $fatal(1, "TEST FAILED: fault %0d could not be drawn", index + m);
        cells[m].add_fault(faults[m]);
      end
      run_program(1'b1, run_cycles);

      for (int m = 0; m < N_MACROS && index + m < first + count; m++) begin
        int kind = (index + m) % KINDS;
        logged(m, records);
        drawn[kind]++;
        checks++;
        if (records != 0) begin
          detected[kind]++;
          total_detected++;
          $display("FAULT %0d %s detected, %0d records: %s", index + m, kind_names[kind], records,
                   faults[m].to_string());
        end else begin
          $display("FAULT %0d %s missed: %s", index + m, kind_names[kind], faults[m].to_string());
          misses.push_back(
              $sformatf("MISS %s fault %0d: %s", kind_names[kind], index + m, faults[m].to_string()
              ));
        end
      end
    end

    percent = 100.0 * total_detected / count;
    $display("campaign seed %0d, faults %0d to %0d, %0d macros a run", campaign_seed, first,
             first + count - 1, N_MACROS);
    foreach (drawn[k])
      $display(
          "CLASS %s detected %0d of %0d percent=%.2f",
          kind_names[k],
          detected[k],
          drawn[k],
          drawn[k] == 0 ? 0.0 : 100.0 * detected[k] / drawn[k]
      );
    foreach (misses[i]) $display("%s", misses[i]);
    $display("TARGET fault_detection percent=%.2f limit=98 %s", percent,
             percent >= 98.0 ? "PASS" : "FAIL");
    check(percent >= 98.0, "fault detection below 98%");
  endtask

  // Gate program disturb inside one word, one pair a macro, at the smallest
  // shift of the model's range. The bit positions of each pair differ only in
  // index bit 6, index bit 5, or both.
  task automatic test_gpd_pairs();
    int                     aggressors    [N_MACROS] = '{68, 4, 36, 70};
    int                     victims       [N_MACROS] = '{4, 68, 4, 38};
    zmb_flash_fault         faults        [N_MACROS];
    longint unsigned        run_cycles;
    bit              [31:0] head;
    bit              [31:0] data          [       3];
    bit              [31:0] expected      [       3];
    data_t                  read_word;
    data_t                  expected_word;

    cycle_limit = cycle + 2_000_000;
    prepare_run(1'b1);
    for (int m = 0; m < N_MACROS; m++) begin
      faults[m]                = new(FAULT_GPD);
      faults[m].aggressor_addr = PAIR_WORD;
      faults[m].aggressor_bit  = aggressors[m];
      faults[m].victim_addr    = PAIR_WORD;
      faults[m].victim_bit     = victims[m];
      faults[m].amount         = PROGRAM_DISTURB_MIN;
      cells[m].add_fault(faults[m]);
    end
    run_program(1'b1, run_cycles);
    check(fail === 1'b1, "the program ended without fail");

    // The log head is the first record of each wrapper
    for (int m = 0; m < N_MACROS; m++) begin
      wrapper_read(m, REG_LOG_ADDR, head);
      for (int i = 0; i < 3; i++) wrapper_read(m, reg_addr_t'(REG_LOG_DATA0 + i), data[i]);
      for (int i = 0; i < 3; i++) wrapper_read(m, reg_addr_t'(REG_LOG_EXP0 + i), expected[i]);
      read_word     = {data[2][7:0], data[1], data[0]};
      expected_word = {expected[2][7:0], expected[1], expected[0]};
      $display("macro %0d, %s: element %0d type %0d at %05h", m, faults[m].to_string(),
               data[2][15:8], head[23:21], head[16:0]);
      check(head[31] && head[16:0] == PAIR_WORD && fail_type_e'(head[23:21]) == FAIL_READ,
            $sformatf("macro %0d: first record %08h", m, head));
      check(read_word[victims[m]] == 1'b0 && expected_word[victims[m]] == 1'b1, $sformatf(
            "macro %0d: victim bit not the failing bit", m));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test;

    errors      = 0;
    checks      = 0;
    cycle_limit = 1_000_000;
    rst_n       = 1'b0;
    sys_valid   = 1'b0;
    sys_cmd     = '0;
    sys_wrapper = '0;
    sys_addr    = '0;
    sys_wdata   = '0;
    rom_read    = 1'b0;
    rom_addr    = '0;
    #1;
    foreach (cells[m]) cells[m] = flash_macros[m];

    if (!$value$plusargs("TEST=%s", test)) test = "run_time";
    case (test)
      "campaign":  test_campaign();
      "run_time":  test_run_time();
      "gpd_pairs": test_gpd_pairs();
      default:     error($sformatf("unknown test %s", test));
    endcase

    foreach (cells[m])
    check(cells[m].protocol_errors == 0, $sformatf(
          "macro %0d: %0d protocol violations", m, cells[m].protocol_errors));
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
