// =============================================================================
// tb_flash_model.sv: directed pin-level tests of the flash model
// =============================================================================

module tb_flash_model;

  import zmb_pkg::*;
  import zmb_flash_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int MACROS = 2;
  localparam int WATCHDOG = 2_000_000;
  localparam int ACCESS[MACROS] = '{2, 3};
  localparam int HOLD[MACROS] = '{2, 3};

  // ---------------------------------------------------------------------------
  // Clock and pins
  // ---------------------------------------------------------------------------
  logic       clk;
  flash_req_t req   [MACROS];
  flash_rsp_t rsp   [MACROS];
  longint     cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog");
  end

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    zmb_flash_model #(
        .SECTOR_BITS(SECTOR_BITS),
        .ROW_BITS   (ROW_BITS),
        .COL_BITS   (COL_BITS),
        .T_ACC      (ACCESS[m]),
        .T_HV       (HOLD[m]),
        .MACRO_ID   (m)
    ) u_flash (
        .i_clk       (clk),
        .i_addr      (req[m].addr),
        .i_wdata     (req[m].wdata),
        .i_read      (req[m].read),
        .i_margin    (req[m].margin),
        .i_prog      (req[m].prog),
        .i_erase     (req[m].erase),
        .i_erase_mass(req[m].erase_mass),
        .i_suspend   (req[m].suspend),
        .o_rdata     (rsp[m].rdata),
        .o_busy      (rsp[m].busy)
    );
  end

  zmb_flash_array cells[MACROS];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  task automatic expect_int(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endtask

  task automatic expect_data(string what, data_t seen, data_t expected);
    checks++;
    if (seen !== expected)
      fail($sformatf("%s: expected 0x%018h, seen 0x%018h", what, expected, seen));
  endtask

  // Two-state simulators turn X into a value, so the idle check needs four states
  task automatic expect_idle(int m, string what);
`ifndef VERILATOR
    checks++;
    if (!$isunknown(rsp[m].rdata)) fail($sformatf("rdata known %s", what));
`endif
  endtask

  // ---------------------------------------------------------------------------
  // Pin driving
  // ---------------------------------------------------------------------------
  function automatic addr_t word_addr(int sector, int row, int column);
    return addr_t'((sector << (ROW_BITS + COL_BITS)) | (row << COL_BITS) | column);
  endfunction

  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_ready(int m);
    while (rsp[m].busy) @(posedge clk);
  endtask

  task automatic read_word(int m, addr_t addr, margin_e margin, output data_t data);
    wait_ready(m);
    req[m].read   <= 1'b1;
    req[m].addr   <= addr;
    req[m].margin <= margin;
    step(ACCESS[m]);
    data = rsp[m].rdata;
    req[m].read <= 1'b0;
  endtask

  task automatic program_word(int m, addr_t addr, data_t data, int cycles);
    wait_ready(m);
    req[m].prog  <= 1'b1;
    req[m].addr  <= addr;
    req[m].wdata <= data;
    step(cycles);
    req[m].prog <= 1'b0;
    step();
    wait_ready(m);
  endtask

  task automatic erase_sector(int m, addr_t addr, bit mass, int cycles);
    wait_ready(m);
    req[m].erase      <= 1'b1;
    req[m].erase_mass <= mass;
    req[m].addr       <= addr;
    step(cycles);
    req[m].erase      <= 1'b0;
    req[m].erase_mass <= 1'b0;
    step();
    wait_ready(m);
  endtask

  task automatic settle(int m);
    req[m].read       <= 1'b0;
    req[m].prog       <= 1'b0;
    req[m].erase      <= 1'b0;
    req[m].erase_mass <= 1'b0;
    step();
    req[m].suspend <= 1'b0;
    wait_ready(m);
    step(2);
  endtask

  function automatic zmb_flash_op next_op(int m);
    if (cells[m].op_log.size() == 0) return null;
    return cells[m].op_log.pop_front();
  endfunction

  task automatic expect_op(int m, flash_op_kind_e kind, addr_t addr, int pulse, int splits,
                           bit aborted);
    zmb_flash_op op = next_op(m);
    if (op == null) fail($sformatf("macro %0d: no %s in the log", m, kind.name()));
    checks++;
    if (op.kind != kind || op.addr != addr || op.pulse_cycles != pulse || op.splits != splits ||
        op.aborted != aborted)
      fail($sformatf(
           "log entry %s, expected %s addr 0x%05h pulse %0d splits %0d aborted %0d",
           op.to_string(),
           kind.name(),
           addr,
           pulse,
           splits,
           aborted
           ));
  endtask

  function automatic void drop_reads(int m);
    zmb_flash_op kept[$];
    foreach (cells[m].op_log[i])
    if (cells[m].op_log[i].kind != FLASH_READ) kept.push_back(cells[m].op_log[i]);
    cells[m].op_log = kept;
  endfunction

  // ---------------------------------------------------------------------------
  // Read timing
  // ---------------------------------------------------------------------------
  // Read held high over four addresses: one access every T_ACC cycles, data
  // only in the last cycle of each access, idle value elsewhere.
  task automatic test_read_timing();
    for (int m = 0; m < MACROS; m++) begin
      addr_t addr[4];
      data_t word[4];
      foreach (addr[i]) begin
        addr[i] = word_addr(i, i + 1, i);
        word[i] = {$urandom(), $urandom(), $urandom()};
        cells[m].load_word(addr[i], word[i]);
      end

      // isolated read
      req[m].read   <= 1'b1;
      req[m].addr   <= addr[0];
      req[m].margin <= MARGIN_NORMAL;
      for (int c = 0; c < ACCESS[m]; c++) begin
        step();
        if (c < ACCESS[m] - 1) expect_idle(m, "before the last access cycle");
      end
      req[m].read <= 1'b0;
      expect_data("isolated read", rsp[m].rdata, word[0]);

      // back to back
      step(3);
      req[m].read <= 1'b1;
      for (int i = 0; i < 4; i++) begin
        req[m].addr <= addr[i];
        for (int c = 0; c < ACCESS[m]; c++) begin
          step();
          if (c == ACCESS[m] - 1)
            expect_data($sformatf("back-to-back read %0d", i), rsp[m].rdata, word[i]);
          else if (i > 0 || c > 0) expect_idle(m, "outside the valid cycle");
        end
      end
      req[m].read <= 1'b0;
      step(2);
      expect_idle(m, "after the last access");

      // scrambled idle value
      cells[m].idle_x = 1'b0;
      req[m].read <= 1'b1;
      req[m].addr <= addr[1];
      step(ACCESS[m]);
      expect_data("read with scrambled idle", rsp[m].rdata, word[1]);
      req[m].read <= 1'b0;
      step();
      checks++;
      if ($isunknown(rsp[m].rdata) || rsp[m].rdata == word[1]) fail("idle rdata not scrambled");
      cells[m].idle_x = 1'b1;

      // one access per read in the log
      expect_int("reads counted", cells[m].reads, 6);
      expect_int("read cycles counted", cells[m].read_cycles, 6 * ACCESS[m]);
      foreach (cells[m].op_log[i]) begin
        zmb_flash_op op = cells[m].op_log[i];
        expect_int("log read length", op.end_cycle - op.start_cycle + 1, ACCESS[m]);
      end
      expect_int("log reads", cells[m].op_log.size(), 6);
      expect_int("back-to-back spacing",
                 cells[m].op_log[2].start_cycle - cells[m].op_log[1].start_cycle, ACCESS[m]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Busy timing
  // ---------------------------------------------------------------------------
  task automatic test_busy_timing();
    for (int m = 0; m < MACROS; m++) begin
      cells[m].set_widths(16, 4, 64);

      // program: high with prog, then exactly T_HV cycles
      req[m].prog  <= 1'b1;
      req[m].addr  <= word_addr(0, 0, 0);
      req[m].wdata <= '0;
      step();
      for (int c = 0; c < 16; c++) begin
        step();
        expect_int("busy during program", rsp[m].busy, 1);
        if (c == 15) req[m].prog <= 1'b0;
      end
      for (int c = 0; c < HOLD[m]; c++) begin
        step();
        expect_int("busy in program recovery", rsp[m].busy, 1);
      end
      step();
      expect_int("busy after program recovery", rsp[m].busy, 0);

      // read: busy stays low
      req[m].read <= 1'b1;
      repeat (2 * ACCESS[m]) begin
        step();
        expect_int("busy during read", rsp[m].busy, 0);
      end
      req[m].read <= 1'b0;
      step();

      // erase with suspend: recovery after the suspend, low while parked
      req[m].erase <= 1'b1;
      step(10);
      expect_int("busy during erase", rsp[m].busy, 1);
      req[m].suspend <= 1'b1;
      for (int c = 0; c < HOLD[m]; c++) begin
        step();
        expect_int("busy in suspend recovery", rsp[m].busy, 1);
      end
      step();
      expect_int("busy while parked", rsp[m].busy, 0);
      step(5);
      expect_int("busy while parked", rsp[m].busy, 0);
      req[m].suspend <= 1'b0;
      step();
      step();
      expect_int("busy after resume", rsp[m].busy, 1);
      step(5);
      req[m].erase <= 1'b0;
      for (int c = 0; c < HOLD[m]; c++) begin
        step();
        expect_int("busy in erase recovery", rsp[m].busy, 1);
      end
      step();
      expect_int("busy after erase recovery", rsp[m].busy, 0);

      // a parked erase lowered still takes its recovery
      req[m].erase <= 1'b1;
      step(4);
      req[m].suspend <= 1'b1;
      step();
      wait_ready(m);
      step();
      expect_int("busy while parked", rsp[m].busy, 0);
      req[m].erase <= 1'b0;
      for (int c = 0; c < HOLD[m]; c++) begin
        step();
        expect_int("busy after a parked erase ends", rsp[m].busy, 1);
      end
      step();
      expect_int("busy after parked recovery", rsp[m].busy, 0);
      req[m].suspend <= 1'b0;
      step();
      expect_int("busy recovery counted", cells[m].recovery_cycles, 5 * HOLD[m]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Margins
  // ---------------------------------------------------------------------------
  // One cell per threshold band: each margin must read the band's bit
  task automatic test_margins();
    int    level                     [6] = '{-5, 15, 40, 60, 75, 90};
    bit    normal                    [6] = '{1, 1, 1, 0, 0, 0};
    bit    verify                    [6] = '{1, 1, 1, 1, 0, 0};
    bit    erased                    [6] = '{1, 1, 0, 0, 0, 0};
    bit    over                      [6] = '{0, 1, 1, 1, 1, 1};
    addr_t addr = word_addr(1, 2, 3);
    data_t expected                  [4];
    data_t data;

    foreach (expected[k]) expected[k] = '1;
    foreach (level[i]) begin
      cells[0].set_vt(addr, 10 * i + 1, level[i]);
      expected[MARGIN_NORMAL][10*i+1]         = normal[i];
      expected[MARGIN_PROGRAM_VERIFY][10*i+1] = verify[i];
      expected[MARGIN_ERASE_VERIFY][10*i+1]   = erased[i];
      expected[MARGIN_OVER_ERASE][10*i+1]     = over[i];
    end
    for (int k = 0; k < 4; k++) begin
      read_word(0, addr, margin_e'(k), data);
      expect_data($sformatf("margin %0d read", k), data, expected[k]);
      expect_data($sformatf("margin %0d peek", k), cells[0].peek(addr, margin_e'(k)), expected[k]);
    end
    expect_int("reads by margin", cells[0].reads_by_margin[MARGIN_ERASE_VERIFY], 1);

    // reference edges
    cells[0].set_vt(addr, 0, REF_READ - 1);
    expect_int("below read reference", cells[0].peek(addr) [0], 1);
    cells[0].set_vt(addr, 0, REF_READ);
    expect_int("at read reference", cells[0].peek(addr) [0], 0);
  endtask

  // ---------------------------------------------------------------------------
  // Program, erase and soft program
  // ---------------------------------------------------------------------------
  task automatic test_physics();
    addr_t addr = word_addr(2, 5, 1);
    addr_t other = word_addr(2, 0, 0);
    data_t pattern = {36{2'b01}};
    data_t data;

    // full program width
    cells[0].set_widths(512, 128, 65536);
    program_word(0, addr, pattern, 512);
    expect_int("programmed level", cells[0].get_vt(addr, 1), VT_ERASED + PROGRAM_STEP);
    expect_int("inhibited level", cells[0].get_vt(addr, 0), VT_ERASED);
    read_word(0, addr, MARGIN_PROGRAM_VERIFY, data);
    expect_data("program verify", data, pattern);
    expect_op(0, FLASH_PROGRAM, addr, 512, 0, 0);

    // second pulse saturates
    program_word(0, addr, pattern, 512);
    expect_int("saturated level", cells[0].get_vt(addr, 1), VT_MAX);

    // half program width on another word
    program_word(0, other, '0, 256);
    expect_int("half programmed", cells[0].get_vt(other, 7), VT_ERASED + PROGRAM_STEP / 2);
    read_word(0, other, MARGIN_PROGRAM_VERIFY, data);
    expect_data("half program fails verify", data, '1);
    read_word(0, other, MARGIN_NORMAL, data);
    expect_data("half program reads 0", data, '0);

    // erase of the sector, full width
    erase_sector(0, word_addr(2, 0, 0), 1'b0, 65536);
    expect_int("erased level", cells[0].get_vt(addr, 1), VT_ERASED);
    read_word(0, addr, MARGIN_ERASE_VERIFY, data);
    expect_data("erase verify", data, '1);
    read_word(0, addr, MARGIN_OVER_ERASE, data);
    expect_data("no over-erase", data, '1);
    drop_reads(0);
    expect_op(0, FLASH_PROGRAM, addr, 512, 0, 0);
    expect_op(0, FLASH_PROGRAM, other, 256, 0, 1);
    expect_op(0, FLASH_ERASE, word_addr(2, 0, 0), 65536, 0, 0);

    // erase of one sector leaves the others
    cells[0].load_word(word_addr(1, 0, 0), '0);
    program_word(0, addr, '0, 512);
    erase_sector(0, word_addr(1, 3, 2), 1'b0, 65536);
    expect_data("erased sector", cells[0].peek(word_addr(1, 0, 0)), '1);
    expect_data("other sector kept", cells[0].peek(addr), '0);

    // mass erase
    erase_sector(0, '0, 1'b1, 65536);
    expect_data("mass erased", cells[0].peek(addr), '1);
    drop_reads(0);
    expect_op(0, FLASH_PROGRAM, addr, 512, 0, 0);
    expect_op(0, FLASH_ERASE, word_addr(1, 3, 2), 65536, 0, 0);
    expect_op(0, FLASH_MASS_ERASE, '0, 65536, 0, 0);

    // partial erase stops above the erase verify reference
    program_word(0, addr, '0, 512);
    erase_sector(0, addr, 1'b0, 32768);
    expect_int("half erased", cells[0].get_vt(addr, 3), VT_PROGRAMMED - ERASE_STEP / 2);
    read_word(0, addr, MARGIN_ERASE_VERIFY, data);
    expect_data("half erase fails verify", data, '0);
    erase_sector(0, addr, 1'b0, 65536);

    // soft program after an over-erase check read
    cells[0].set_vt(addr, 4, 0);
    cells[0].set_vt(addr, 9, -10);
    read_word(0, addr, MARGIN_OVER_ERASE, data);
    expect_data("over-erase check", data, ~(data_t'(1) << 4 | data_t'(1) << 9));
    program_word(0, addr, data, 128);
    expect_int("soft programmed", cells[0].get_vt(addr, 4), SOFT_STEP);
    expect_int("soft programmed", cells[0].get_vt(addr, 9), -10 + SOFT_STEP);
    expect_int("soft leaves others", cells[0].get_vt(addr, 5), VT_ERASED);
    read_word(0, addr, MARGIN_OVER_ERASE, data);
    expect_data("first recheck", data, ~(data_t'(1) << 9));
    program_word(0, addr, data, 128);
    read_word(0, addr, MARGIN_OVER_ERASE, data);
    expect_data("second recheck", data, '1);

    // a program with the same data after a clean check is not soft
    program_word(0, addr, data, 512);
    drop_reads(0);
    void'(next_op(0));
    expect_op(0, FLASH_ERASE, addr, 32768, 0, 1);
    expect_op(0, FLASH_ERASE, addr, 65536, 0, 0);
    expect_op(0, FLASH_SOFT_PROGRAM, addr, 128, 0, 0);
    expect_op(0, FLASH_SOFT_PROGRAM, addr, 128, 0, 0);
    expect_op(0, FLASH_PROGRAM, addr, 512, 0, 0);
    expect_int("soft pulses", cells[0].soft_pulses, 2);
    expect_int("soft cycles", cells[0].soft_cycles, 256);
    expect_int("aborted ops", cells[0].aborted_ops, 2);
  endtask

  // ---------------------------------------------------------------------------
  // Pulse splitting, suspend and abort
  // ---------------------------------------------------------------------------
  task automatic test_pulse_accounting();
    addr_t addr = word_addr(3, 1, 2);
    addr_t other = word_addr(0, 4, 1);
    data_t data;

    cells[0].set_widths(512, 128, 65536);
    cells[0].load_word(other, 72'h5A);

    // program split in three, a read between the parts
    program_word(0, addr, '0, 200);
    expect_int("first part", cells[0].get_vt(addr, 0), VT_ERASED + (PROGRAM_STEP * 200) / 512);
    read_word(0, other, MARGIN_NORMAL, data);
    expect_data("read inside a split program", data, 72'h5A);
    program_word(0, addr, '0, 100);
    program_word(0, addr, '0, 212);
    expect_int("split program level", cells[0].get_vt(addr, 0), VT_PROGRAMMED);
    drop_reads(0);
    expect_op(0, FLASH_PROGRAM, addr, 512, 2, 0);
    expect_int("program cycles", cells[0].program_cycles, 512);
    expect_int("program pulses", cells[0].program_pulses, 1);

    // erase suspended twice, reads while parked
    req[0].erase <= 1'b1;
    req[0].addr  <= addr;
    step(30000);
    req[0].suspend <= 1'b1;
    step();
    wait_ready(0);
    expect_int("erase part one", cells[0].get_vt(addr, 0),
               VT_PROGRAMMED - (ERASE_STEP * 30000) / 65536);
    read_word(0, other, MARGIN_NORMAL, data);
    expect_data("read while parked", data, 72'h5A);
    read_word(0, addr, MARGIN_ERASE_VERIFY, data);
    expect_data("parked erase not verified", data, '0);
    req[0].addr    <= addr;
    req[0].suspend <= 1'b0;
    step(30000);
    req[0].suspend <= 1'b1;
    step();
    wait_ready(0);
    req[0].suspend <= 1'b0;
    step(5536);
    req[0].erase <= 1'b0;
    step();
    req[0].suspend <= 1'b0;
    wait_ready(0);
    expect_int("resumed erase level", cells[0].get_vt(addr, 0), VT_ERASED);
    drop_reads(0);
    expect_op(0, FLASH_ERASE, addr, 65536, 2, 0);

    // program lowered early, then an erase: the program is aborted
    program_word(0, addr, '0, 300);
    erase_sector(0, addr, 1'b0, 65536);
    drop_reads(0);
    expect_op(0, FLASH_PROGRAM, addr, 300, 0, 1);
    expect_op(0, FLASH_ERASE, addr, 65536, 0, 0);

    // a different word ends a split program too
    program_word(0, addr, '0, 300);
    program_word(0, other, '0, 512);
    expect_op(0, FLASH_PROGRAM, addr, 300, 0, 1);
    expect_op(0, FLASH_PROGRAM, other, 512, 0, 0);

    // erase lowered early while suspended, never resumed
    req[0].erase <= 1'b1;
    req[0].addr  <= addr;
    step(1000);
    req[0].suspend <= 1'b1;
    step();
    req[0].erase <= 1'b0;
    step();
    wait_ready(0);
    req[0].suspend <= 1'b0;
    step();
    expect_op(0, FLASH_ERASE, addr, 1000, 1, 1);

    // pending program closed by a read of its word
    program_word(0, addr, '0, 60);
    read_word(0, addr, MARGIN_NORMAL, data);
    expect_op(0, FLASH_PROGRAM, addr, 60, 0, 1);
    drop_reads(0);

    // pending program closed by the testbench
    program_word(0, addr, '0, 50);
    cells[0].close_pending();
    expect_op(0, FLASH_PROGRAM, addr, 50, 0, 1);
    expect_int("aborted ops", cells[0].aborted_ops, 5);
  endtask

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // The same fractions of the widths at nominal and at 1/64 widths must
  // leave the same thresholds
  task automatic test_width_scaling();
    int    scale[2] = '{1, 64};
    addr_t addr = word_addr(1, 6, 3);
    zmb_flash_fault fault[2];

    for (int m = 0; m < 2; m++) begin
      cells[m].set_widths(512 / scale[m], 128 / scale[m], 65536 / scale[m]);
      fault[m]                = new(FAULT_DPD);
      fault[m].aggressor_addr = addr;
      fault[m].aggressor_bit  = 3;
      fault[m].victim_addr    = word_addr(1, 0, 3);
      fault[m].victim_bit     = 3;
      fault[m].amount         = 45;
      cells[m].add_fault(fault[m]);
      program_word(m, addr, '0, 192 / scale[m]);
      program_word(m, addr, '0, 320 / scale[m]);
      erase_sector(m, addr, 1'b0, 16384 / scale[m]);
    end
    for (int i = 0; i < DATA_W; i++) begin
      expect_int($sformatf("scaled level bit %0d", i), cells[1].get_vt(addr, i), cells[0].get_vt(
                 addr, i));
      expect_int("scaled victim", cells[1].get_vt(word_addr(1, 0, 3), i), cells[0].get_vt(
                 word_addr(1, 0, 3), i));
    end
    expect_int("scaled victim moved", cells[0].get_vt(word_addr(1, 0, 3), 3),
               VT_ERASED + 45 - ERASE_STEP / 4);
    expect_int("scaled split", cells[1].op_log[0].splits, 1);
    expect_int("scaled pulse", cells[1].op_log[0].pulse_cycles, 8);
  endtask

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  function automatic zmb_flash_fault make_fault(fault_kind_e kind, addr_t aggressor,
                                                int aggressor_bit, addr_t victim, int victim_bit,
                                                int amount);
    zmb_flash_fault fault = new(kind);
    fault.aggressor_addr = aggressor;
    fault.aggressor_bit  = aggressor_bit;
    fault.victim_addr    = victim;
    fault.victim_bit     = victim_bit;
    fault.amount         = amount;
    return fault;
  endfunction

  task automatic test_faults();
    addr_t aggressor = word_addr(1, 3, 1);
    data_t data;
    data_t all_but_5 = ~(data_t'(1) << 5);
    zmb_flash_fault fault;

    cells[0].set_widths(512, 128, 65536);

    // GPD, victim in another word of the word line
    cells[0].add_fault(make_fault(
                       FAULT_GPD, aggressor, 5, word_addr(1, 3, 2), 9, PROGRAM_DISTURB_MIN));
    program_word(0, aggressor, ~(data_t'(1) << 6), 512);
    expect_data("GPD quiet when the aggressor bit stays 1", cells[0].peek(word_addr(1, 3, 2)), '1);
    program_word(0, aggressor, all_but_5 & ~(data_t'(1) << 6), 512);
    read_word(0, word_addr(1, 3, 2), MARGIN_NORMAL, data);
    expect_data("GPD victim programmed", data, ~(data_t'(1) << 9));
    expect_data("GPD other row clean", cells[0].peek(word_addr(1, 4, 2)), '1);
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // GPD, victim in the aggressor word left at 1 by the data
    cells[0].add_fault(make_fault(FAULT_GPD, aggressor, 5, aggressor, 40, PROGRAM_DISTURB_MAX));
    program_word(0, aggressor, all_but_5, 512);
    read_word(0, aggressor, MARGIN_PROGRAM_VERIFY, data);
    expect_int("GPD same word, programmed bit verifies", data[5], 0);
    read_word(0, aggressor, MARGIN_NORMAL, data);
    expect_data("GPD same word victim", data, all_but_5 & ~(data_t'(1) << 40));
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // GED, programmed victim on the word line loses charge
    cells[0].load_word(word_addr(1, 3, 0), '0);
    cells[0].add_fault(make_fault(FAULT_GED, aggressor, 5, word_addr(1, 3, 0), 70, ERASE_DISTURB_MIN
                       ));
    cells[0].set_vt(word_addr(1, 3, 0), 70, VT_MAX);
    program_word(0, aggressor, all_but_5, 512);
    read_word(0, word_addr(1, 3, 0), MARGIN_NORMAL, data);
    expect_data("GED victim erased", data, data_t'(1) << 70);
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // GED floor: the deepest disturb stops at the erase floor
    cells[0].load_word(word_addr(1, 3, 0), '0);
    cells[0].add_fault(make_fault(FAULT_GED, aggressor, 5, word_addr(1, 3, 0), 2, ERASE_DISTURB_MAX
                       ));
    program_word(0, aggressor, all_but_5, 512);
    expect_int("GED stops at the floor", cells[0].get_vt(word_addr(1, 3, 0), 2), VT_ERASED);
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // DPD, same bit line in another row, half a pulse gives half the shift
    cells[0].add_fault(make_fault(FAULT_DPD, aggressor, 5, word_addr(1, 7, 1), 5, 40));
    program_word(0, aggressor, all_but_5, 256);
    expect_int("DPD half pulse", cells[0].get_vt(word_addr(1, 7, 1), 5), VT_ERASED + 20);
    program_word(0, aggressor, all_but_5, 256);
    read_word(0, word_addr(1, 7, 1), MARGIN_NORMAL, data);
    expect_data("DPD victim programmed", data, all_but_5);
    expect_data("DPD other bit line clean", cells[0].peek(word_addr(1, 7, 0)), '1);
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // DED
    cells[0].load_word(word_addr(1, 0, 1), '0);
    cells[0].add_fault(make_fault(FAULT_DED, aggressor, 5, word_addr(1, 0, 1), 5, 50));
    program_word(0, aggressor, all_but_5, 512);
    read_word(0, word_addr(1, 0, 1), MARGIN_NORMAL, data);
    expect_data("DED victim erased", data, data_t'(1) << 5);
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // soft program does not disturb
    cells[0].add_fault(make_fault(FAULT_DPD, aggressor, 5, word_addr(1, 7, 1), 5, 60));
    cells[0].set_vt(aggressor, 5, 0);
    read_word(0, aggressor, MARGIN_OVER_ERASE, data);
    program_word(0, aggressor, data, 128);
    expect_int("soft program does not disturb", cells[0].get_vt(word_addr(1, 7, 1), 5), VT_ERASED);
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // read disturb: the read that sees 0 is the first one past the reference
    cells[0].add_fault(make_fault(FAULT_RD, aggressor, 11, aggressor, 11, READ_DISTURB_MIN));
    for (int i = 0; i < 5; i++) begin
      read_word(0, aggressor, margin_e'(i % 2 == 0 ? MARGIN_NORMAL : MARGIN_OVER_ERASE), data);
      if (i < 4) expect_int($sformatf("RD read %0d", i), data[11], 1);
    end
    expect_int("RD fifth read", data[11], 0);
    expect_int("RD only the victim", data[12], 1);
    cells[0].clear_faults();
    erase_sector(0, aggressor, 1'b0, 65536);

    // over-erase: found by the check, repaired by soft program
    fault             = new(FAULT_OE);
    fault.victim_addr = aggressor;
    fault.victim_bit  = 17;
    fault.floor       = OVER_ERASE_MIN;
    cells[0].add_fault(fault);
    program_word(0, aggressor, '0, 512);
    erase_sector(0, aggressor, 1'b0, 65536);
    expect_int("OE erase from programmed", cells[0].get_vt(aggressor, 17),
               VT_PROGRAMMED - ERASE_STEP);
    erase_sector(0, aggressor, 1'b0, 65536);
    expect_int("OE erase down to the floor", cells[0].get_vt(aggressor, 17), OVER_ERASE_MIN);
    read_word(0, aggressor, MARGIN_ERASE_VERIFY, data);
    expect_data("OE passes erase verify", data, '1);
    read_word(0, aggressor, MARGIN_NORMAL, data);
    expect_data("OE reads erased", data, '1);
    for (int i = 0; i < 4; i++) begin
      read_word(0, aggressor, MARGIN_OVER_ERASE, data);
      expect_data($sformatf("OE check %0d", i), data, ~(data_t'(1) << 17));
      program_word(0, aggressor, data, 128);
    end
    read_word(0, aggressor, MARGIN_OVER_ERASE, data);
    expect_data("OE repaired by four soft pulses", data, '1);
    erase_sector(0, aggressor, 1'b0, 65536);
    expect_int("OE again after erase", cells[0].get_vt(aggressor, 17), OVER_ERASE_MIN);
    cells[0].clear_faults();
    expect_int("erase never raises a cell", cells[0].get_vt(aggressor, 17), OVER_ERASE_MIN);
    cells[0].erase_all();
    expect_int("OE cleared", cells[0].get_vt(aggressor, 17), VT_ERASED);

    // stuck-at 0 and 1
    fault             = new(FAULT_SA);
    fault.victim_addr = aggressor;
    fault.victim_bit  = 30;
    fault.stuck_value = 1'b0;
    cells[0].add_fault(fault);
    fault             = new(FAULT_SA);
    fault.victim_addr = aggressor;
    fault.victim_bit  = 31;
    fault.stuck_value = 1'b1;
    cells[0].add_fault(fault);
    erase_sector(0, aggressor, 1'b0, 65536);
    read_word(0, aggressor, MARGIN_ERASE_VERIFY, data);
    expect_data("SA0 fails erase verify", data, ~(data_t'(1) << 30));
    program_word(0, aggressor, '0, 512);
    read_word(0, aggressor, MARGIN_PROGRAM_VERIFY, data);
    expect_data("SA1 fails program verify", data, data_t'(1) << 31);
    cells[0].load_word(aggressor, '1);
    expect_data("SA0 survives the backdoor", cells[0].peek(aggressor), ~(data_t'(1) << 30));
    expect_int("two faults active", cells[0].fault_count(), 2);
    cells[0].clear_faults();
  endtask

  // ---------------------------------------------------------------------------
  // Fault draws
  // ---------------------------------------------------------------------------
  task automatic test_fault_draw();
    int draws = 500;
    int same_word;
    for (int k = 0; k <= FAULT_SA; k++) begin
      fault_kind_e kind = fault_kind_e'(k);
      same_word = 0;
      for (int i = 0; i < draws; i++) begin
        zmb_flash_fault fault = cells[0].draw_fault(kind, 1, 2);
        int victim_sector = cells[0].sector_of(fault.victim_addr);
        checks++;
        if (victim_sector < 1 || victim_sector > 2 || !cells[0].in_range(fault.victim_addr))
          fail($sformatf("drawn fault outside the sectors: %s", fault.to_string()));
        if (fault.is_disturb()) begin
          if (cells[0].sector_of(fault.aggressor_addr) != victim_sector)
            fail($sformatf("disturb across sectors: %s", fault.to_string()));
          if (fault.victim_addr == fault.aggressor_addr && fault.victim_bit == fault.aggressor_bit)
            fail($sformatf("victim is the aggressor: %s", fault.to_string()));
        end
        case (kind)
          FAULT_GPD, FAULT_GED: begin
            if (cells[0].row_of(fault.victim_addr) != cells[0].row_of(fault.aggressor_addr))
              fail($sformatf("gate disturb off the word line: %s", fault.to_string()));
            if (fault.victim_addr == fault.aggressor_addr) same_word++;
          end
          FAULT_DPD, FAULT_DED:
          if (cells[0].column_of(
                  fault.victim_addr
              ) != cells[0].column_of(
                  fault.aggressor_addr
              ) || fault.victim_bit != fault.aggressor_bit ||
                  fault.victim_addr == fault.aggressor_addr)
            fail($sformatf("drain disturb off the bit line: %s", fault.to_string()));
          default: ;
        endcase
        case (kind)
          FAULT_GPD, FAULT_DPD:
          if (fault.amount < PROGRAM_DISTURB_MIN || fault.amount > PROGRAM_DISTURB_MAX)
            fail($sformatf("program disturb amount: %s", fault.to_string()));
          FAULT_GED, FAULT_DED:
          if (fault.amount < ERASE_DISTURB_MIN || fault.amount > ERASE_DISTURB_MAX)
            fail($sformatf("erase disturb amount: %s", fault.to_string()));
          FAULT_RD:
          if (fault.amount < READ_DISTURB_MIN || fault.amount > READ_DISTURB_MAX)
            fail($sformatf("read disturb amount: %s", fault.to_string()));
          FAULT_OE:
          if (fault.floor < OVER_ERASE_MIN || fault.floor > OVER_ERASE_MAX)
            fail($sformatf("over-erase floor: %s", fault.to_string()));
          default: ;
        endcase
      end
      if (kind == FAULT_GED) expect_int("GED victims in the aggressor word", same_word, 0);
      if (kind == FAULT_GPD) begin
        checks++;
        if (same_word == 0) fail("GPD never drew a victim in the aggressor word");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Protocol violations
  // ---------------------------------------------------------------------------
  // Every case must add its own message to the violations of the model
  task automatic expect_violation(string text, int count_before);
    bit found = 1'b0;
    checks++;
    for (int i = count_before; i < cells[0].violations.size(); i++)
      if (cells[0].violations[i].substr(0, text.len() - 1) == text) found = 1'b1;
    if (!found) fail($sformatf("violation not detected: %s", text));
    $display("detected: %s (%0d reports)", text, cells[0].protocol_errors - count_before);
  endtask

  task automatic test_protocol();
    int    count_before;
    addr_t addr = word_addr(0, 1, 1);
    data_t data;

    cells[0].set_widths(8, 4, 32);
    cells[0].expect_violations = 1'b1;

    // legal: read while an erase is parked, then resume
    req[0].erase <= 1'b1;
    req[0].addr  <= addr;
    step(5);
    req[0].suspend <= 1'b1;
    step();
    wait_ready(0);
    read_word(0, word_addr(3, 0, 0), MARGIN_NORMAL, data);
    req[0].addr    <= addr;
    req[0].suspend <= 1'b0;
    step(40);
    settle(0);
    expect_int("legal sequence without violations", cells[0].protocol_errors, 0);

    // read starts right after the last busy cycle
    count_before = cells[0].protocol_errors;
    program_word(0, addr, '0, 8);
    req[0].prog <= 1'b1;
    step(8);
    req[0].prog <= 1'b0;
    step(HOLD[0]);
    req[0].read <= 1'b1;
    step();
    settle(0);
    expect_violation("read started with busy high", count_before);

    // read during recovery
    count_before = cells[0].protocol_errors;
    req[0].prog <= 1'b1;
    step(8);
    req[0].prog <= 1'b0;
    req[0].read <= 1'b1;
    step();
    settle(0);
    expect_violation("read high during a pulse", count_before);

    // prog raised in the recovery of the previous pulse
    count_before = cells[0].protocol_errors;
    req[0].prog <= 1'b1;
    step(8);
    req[0].prog <= 1'b0;
    step();
    req[0].prog <= 1'b1;
    step();
    settle(0);
    expect_violation("prog raised with busy high", count_before);

    // erase raised in the recovery of a program
    count_before = cells[0].protocol_errors;
    req[0].prog <= 1'b1;
    step(8);
    req[0].prog <= 1'b0;
    step(HOLD[0]);
    req[0].erase <= 1'b1;
    step();
    settle(0);
    expect_violation("erase raised with busy high", count_before);

    // program raised on a parked erase
    count_before = cells[0].protocol_errors;
    req[0].erase <= 1'b1;
    step(3);
    req[0].suspend <= 1'b1;
    step();
    wait_ready(0);
    req[0].prog <= 1'b1;
    step();
    settle(0);
    expect_violation("prog and erase high together", count_before);

    // suspend lowered during its recovery
    count_before = cells[0].protocol_errors;
    req[0].erase <= 1'b1;
    step(3);
    req[0].suspend <= 1'b1;
    step();
    req[0].suspend <= 1'b0;
    step();
    settle(0);
    expect_violation("suspend lowered with busy high", count_before);

    // resume at another address
    count_before = cells[0].protocol_errors;
    req[0].erase <= 1'b1;
    step(3);
    req[0].suspend <= 1'b1;
    step();
    wait_ready(0);
    req[0].addr    <= word_addr(2, 0, 0);
    req[0].suspend <= 1'b0;
    step();
    settle(0);
    expect_violation("erase resumed at", count_before);
    req[0].addr <= addr;

    // address and margin change inside a read access (macro 0 has T_ACC 2)
    count_before = cells[0].protocol_errors;
    req[0].read <= 1'b1;
    step();
    req[0].addr <= word_addr(0, 1, 2);
    step();
    settle(0);
    expect_violation("addr or margin changed during a read", count_before);
    count_before = cells[0].protocol_errors;
    req[0].read <= 1'b1;
    step();
    req[0].margin <= MARGIN_ERASE_VERIFY;
    step();
    settle(0);
    expect_violation("addr or margin changed during a read", count_before);
    req[0].margin <= MARGIN_NORMAL;

    // address and data change inside a program pulse
    count_before = cells[0].protocol_errors;
    req[0].prog <= 1'b1;
    step(3);
    req[0].wdata <= '1;
    step();
    settle(0);
    expect_violation("addr, wdata or margin changed during a program", count_before);
    count_before = cells[0].protocol_errors;
    req[0].prog <= 1'b1;
    step(3);
    req[0].addr <= req[0].addr ^ addr_t'(1);
    step();
    settle(0);
    expect_violation("addr, wdata or margin changed during a program", count_before);

    // margin and erase_mass change inside an erase
    count_before = cells[0].protocol_errors;
    req[0].erase <= 1'b1;
    step(3);
    req[0].margin <= MARGIN_OVER_ERASE;
    step();
    settle(0);
    expect_violation("addr or margin changed during an erase", count_before);
    req[0].margin <= MARGIN_NORMAL;
    count_before = cells[0].protocol_errors;
    req[0].erase <= 1'b1;
    step(3);
    req[0].suspend <= 1'b1;
    step();
    wait_ready(0);
    req[0].erase_mass <= 1'b1;
    step();
    settle(0);
    expect_violation("erase_mass changed while erase is high", count_before);

    // pins held through the recovery of a pulse
    count_before = cells[0].protocol_errors;
    req[0].prog <= 1'b1;
    step(8);
    req[0].prog <= 1'b0;
    step();
    req[0].margin <= MARGIN_PROGRAM_VERIFY;
    step();
    settle(0);
    expect_violation("addr, wdata or margin changed after a busy cycle", count_before);
    req[0].margin <= MARGIN_NORMAL;
    wait_ready(0);
    count_before = cells[0].protocol_errors;
    req[0].erase <= 1'b1;
    step(3);
    req[0].suspend <= 1'b1;
    step();
    req[0].wdata <= ~req[0].wdata;
    step();
    settle(0);
    expect_violation("addr, wdata or margin changed after a busy cycle", count_before);

    // write data inside a read access
    count_before = cells[0].protocol_errors;
    req[0].read <= 1'b1;
    step();
    req[0].wdata <= ~req[0].wdata;
    step();
    settle(0);
    expect_violation("wdata changed during a read access", count_before);

    // stuck busy after a program pulse, released by the testbench
    count_before = cells[0].protocol_errors;
    cells[0].stuck_busy_after_program = 1'b1;
    req[0].prog <= 1'b1;
    step(8);
    req[0].prog <= 1'b0;
    step(40);
    expect_int("busy stuck after the program", rsp[0].busy, 1);
    cells[0].busy_stuck = 1'b0;
    step(2);
    expect_int("busy after the stuck busy is released", rsp[0].busy, 0);
    expect_int("stuck busy without violations", cells[0].protocol_errors, count_before);

    // address outside the macro
    count_before = cells[0].protocol_errors;
    req[0].read <= 1'b1;
    req[0].addr <= addr_t'(1) << (SECTOR_BITS + ROW_BITS + COL_BITS);
    step();
    settle(0);
    expect_violation("address 0x", count_before);
    req[0].addr <= addr;

    // unknown strobe
    count_before = cells[0].protocol_errors;
    req[0].suspend <= 1'bx;
    step();
    req[0].suspend <= 1'b0;
    step();
`ifndef VERILATOR
    expect_violation("read, prog, erase or suspend is X", count_before);
`endif
    settle(0);
    cells[0].expect_violations = 1'b0;
    cells[0].protocol_errors   = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;

    for (int m = 0; m < MACROS; m++) begin
      req[m] <= '0;
    end
    checks = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_timing";
    step(3);
    for (int m = 0; m < MACROS; m++) begin
      cells[m] = flash_macros[m];
      if (cells[m] == null) fail("model not registered");
      if (cells[m] != g_macro[0].u_flash.cells && m == 0) fail("registered handle differs");
    end

    case (test_name)
      "read_timing":      test_read_timing();
      "busy_timing":      test_busy_timing();
      "margins":          test_margins();
      "physics":          test_physics();
      "pulse_accounting": test_pulse_accounting();
      "width_scaling":    test_width_scaling();
      "faults":           test_faults();
      "fault_draw":       test_fault_draw();
      "protocol":         test_protocol();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase

    step(5);
    for (int m = 0; m < MACROS; m++)
    expect_int($sformatf("macro %0d protocol errors", m), cells[m].protocol_errors, 0);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
