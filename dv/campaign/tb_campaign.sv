// =============================================================================
// tb_campaign.sv: ROM March fault campaign and run time, shared top
// =============================================================================

module tb_campaign;

  import zmb_pkg::*;
  import zmb_flash_pkg::*;
  import tb_campaign_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry and timing
  // ---------------------------------------------------------------------------
  localparam int N_MACROS = 1;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int T_ACC = 2;
  localparam int T_HV = 2;
  localparam int WATCHDOG_LIMIT = 1024;

  // Elements of the ROM March
  localparam int ROM_ELEMENTS = 28;

  // Words of the in-word disturb test, one pair each in a run, in
  // different sectors and rows
  localparam int PAIR_WORDS = 4;
  localparam logic [16:0] PAIR_WORD[PAIR_WORDS] = '{17'h2B, 17'h05, 17'h4E, 17'h72};

  // Scaled widths of the campaign: program 8, soft 4, erase 4 ticks of 2
  localparam int SCALED_PROG_WIDTH = 8;
  localparam int SCALED_SOFT_WIDTH = 4;
  localparam int SCALED_ERASE_WIDTH = 4;
  localparam int SCALED_ERASE_PRESCALE = 1;

  // APB word indices outside the wrapper map
  localparam int APB_ELEMENT_STAGE = 'h30;
  localparam int APB_COMMAND = 'h31;
  localparam int APB_IRQ_ENABLE = 'h32;
  localparam int APB_SPARE = 'h38;

  // Controller instruction codes
  localparam int OPCODE_END = 0;
  localparam int OPCODE_SELECT = 1;
  localparam int OPCODE_WRITE_REG = 2;
  localparam int OPCODE_ELEMENT = 3;
  localparam int OPCODE_LOAD_COUNT = 4;
  localparam int OPCODE_LOOP = 5;
  localparam int OPCODE_JUMP = 6;
  localparam int OPCODE_BRANCH_FAIL = 7;
  localparam int OPCODE_NOMINAL = 8;

  // Pulse maximums that NOMINAL writes: 8 program, 8 erase, 4 soft program
  localparam int NOMINAL_MAX_PULSES = 'h488;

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
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [        11:0]       paddr;
  logic [        31:0]       pwdata;
  logic [        31:0]       prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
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

  zmb_shared_top #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (4'hF),
      .i_pprot           (3'd0),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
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
      .i_flash_busy      (flash_busy)
  );

  zmb_flash_model #(
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS),
      .T_ACC      (T_ACC),
      .T_HV       (T_HV),
      .MACRO_ID   (0)
  ) u_flash (
      .i_clk       (clk),
      .i_addr      (flash_addr[0]),
      .i_wdata     (flash_wdata[0]),
      .i_read      (flash_read[0]),
      .i_margin    (flash_margin[0]),
      .i_prog      (flash_prog[0]),
      .i_erase     (flash_erase[0]),
      .i_erase_mass(flash_erase_mass[0]),
      .i_suspend   (flash_suspend[0]),
      .o_rdata     (flash_rdata[0]),
      .o_busy      (flash_busy[0])
  );

  // ---------------------------------------------------------------------------
  // ROM under test
  // ---------------------------------------------------------------------------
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
  zmb_flash_array  cells;
  string           kind_names     [KINDS] = '{"GPD", "GED", "DPD", "DED", "RD", "OE", "SA"};
  int              errors;
  int              checks;

  // Widths in use, also given to the model
  int unsigned     prog_width;
  int unsigned     soft_width;
  int unsigned     erase_width;
  int unsigned     erase_prescale;

  // Result of the last program run
  string           records        [    $];
  fail_record_t    record_fields  [    $];
  int unsigned     overflow_count;
  int              detect_element;

  // A run that stops on a record waits for one at each of these words, or
  // for the first record when there are none
  addr_t           watched_words  [    $];
  int              elements_run;
  longint unsigned element_start  [    $];
  longint unsigned element_end    [    $];
  int              element_ids    [    $];

  function automatic void error(string text);
    errors++;
    $display("ERROR: %s", text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // Transfers run back to back with no idle cycle between them, which APB allows
  task automatic apb_access(input bit write, input int index, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit slverr);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(index << 2);
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    rdata  = prdata;
    slverr = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(int index, bit [31:0] data);
    bit [31:0] unused;
    bit        slverr;
    apb_access(1'b1, index, data, unused, slverr);
    if (slverr) error($sformatf("APB write of %08h to word %02h refused", data, index));
  endtask

  task automatic apb_read(int index, output bit [31:0] data);
    bit slverr;
    apb_access(1'b0, index, 32'd0, data, slverr);
  endtask

  // ---------------------------------------------------------------------------
  // Model and DUT set-up
  // ---------------------------------------------------------------------------
  function automatic void apply_widths();
    int unsigned ticks = (erase_width == 0) ? 1 : erase_width;
    cells.set_widths(prog_width, soft_width, ticks * (erase_prescale + 1));
  endfunction

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (T_HV + 2) @(negedge clk);
  endtask

  // Fresh array and DUT for each run; every sector is spare
  task automatic prepare_run();
    cells.clear_faults();
    cells.erase_all();
    cells.clear_counters();
    cells.op_log.delete();
    reset_dut();
    apb_write(APB_SPARE, 32'((64'd1 << (1 << SECTOR_BITS)) - 1));
    apb_write(APB_IRQ_ENABLE, 32'h5);
  endtask

  // ---------------------------------------------------------------------------
  // Fail log
  // ---------------------------------------------------------------------------
  task automatic drain_log(int element_id);
    bit [31:0] status;
    bit [31:0] head;
    bit [31:0] data[3];
    bit [31:0] expected[3];
    bit [31:0] overflow;
    fail_type_e fail_type;
    fail_record_t fields;

    apb_read(REG_STATUS, status);
    if (status[STATUS_END_CODE+:4] != END_OK)
      error($sformatf("element %0d ended with code %0d", element_id, status[STATUS_END_CODE+:4]));
    if (status[STATUS_HALTED]) error($sformatf("element %0d halted in continue mode", element_id));
    if (status[STATUS_LOG_COUNT+:5] == 0) return;

    if (status[STATUS_LOG_COUNT+:5] == LOG_DEPTH) begin
      apb_read(REG_OVERFLOW, overflow);
      overflow_count += overflow[23:0];
    end

    forever begin
      apb_read(REG_LOG_ADDR, head);
      if (!head[31]) break;
      for (int i = 0; i < 3; i++) apb_read(REG_LOG_DATA0 + i, data[i]);
      for (int i = 0; i < 3; i++) apb_read(REG_LOG_EXP0 + i, expected[i]);
      fail_type        = fail_type_e'(head[23:21]);
      fields           = '0;
      fields.macro     = macro_t'(head[18:17]);
      fields.addr      = addr_t'(head[16:0]);
      fields.elem_id   = data[2][15:8];
      fields.op_index  = head[20:19];
      fields.fail_type = fail_type;
      fields.pulses    = head[27:24];
      fields.rdata     = {data[2][7:0], data[1], data[0]};
      fields.expected  = {expected[2][7:0], expected[1], expected[0]};
      record_fields.push_back(fields);
      records.push_back($sformatf(
                        "element %0d %s addr %05h op %0d pulses %0d rdata %02h%08h%08h expected %02h%08h%08h",
                        data[2][15:8],
                        fail_type.name(),
                        head[16:0],
                        head[20:19],
                        head[27:24],
                        data[2][7:0],
                        data[1],
                        data[0],
                        expected[2][7:0],
                        expected[1],
                        expected[0]
                        ));
      apb_write(REG_CONTROL, 32'(1 << CONTROL_LOG_POP));
    end
    if (overflow_count != 0) apb_write(REG_CONTROL, 32'(1 << CONTROL_LOG_CLEAR));
  endtask

  // ---------------------------------------------------------------------------
  // ROM interpreter
  // ---------------------------------------------------------------------------
  task automatic fetch(int pc, output bit [31:0] word);
    @(negedge clk);
    rom_read = 1'b1;
    rom_addr = 6'(pc);
    @(negedge clk);
    rom_read = 1'b0;
    word     = rom_data;
  endtask

  // The widths of a run: the nominal values, or the campaign's scaled ones
  task automatic write_widths(bit scaled);
    prog_width     = scaled ? SCALED_PROG_WIDTH : PROG_WIDTH_RESET;
    soft_width     = scaled ? SCALED_SOFT_WIDTH : SOFT_WIDTH_RESET;
    erase_width    = scaled ? SCALED_ERASE_WIDTH : ERASE_WIDTH_RESET;
    erase_prescale = scaled ? SCALED_ERASE_PRESCALE : ERASE_PRESCALE_RESET;
    apb_write(REG_PROG_WIDTH, prog_width);
    apb_write(REG_SOFT_WIDTH, soft_width);
    apb_write(REG_ERASE_WIDTH, erase_width);
    apb_write(REG_ERASE_PRESCALE, erase_prescale);
    apply_widths();
  endtask

  task automatic run_element(bit [31:0] element);
    element_t payload = element_t'(element);

    element_ids.push_back(payload.elem_id);
    element_start.push_back(cycle);
    apb_write(APB_ELEMENT_STAGE, element);
    apb_write(APB_COMMAND, 32'd1);

    // The interrupt flop still shows the last finish in the cycle after the load
    do @(posedge clk); while (irq === 1'b1);
    do @(posedge clk); while (irq !== 1'b1);
    element_end.push_back(cycle);
    elements_run++;
  endtask

  function automatic bit watched_found();
    foreach (watched_words[w]) begin
      fail_record_t hits[$] = record_fields.find_first with (item.addr == watched_words[w]);
      if (hits.size() == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_rom(bit scaled, bit stop_on_record);
    bit [31:0] word;
    bit [31:0] status;
    int        pc;
    int        loop_count;
    bit        last_error;
    bit [ 3:0] mask;
    bit        nominal_seen;

    records.delete();
    record_fields.delete();
    element_start.delete();
    element_end.delete();
    element_ids.delete();
    overflow_count = 0;
    detect_element = 0;
    elements_run   = 0;
    pc             = 0;
    loop_count     = 0;
    last_error     = 1'b0;
    mask           = 4'h0;
    nominal_seen   = 1'b0;

    // The program is replayed as the controller would issue it
    forever begin
      fetch(pc, word);
      pc = (pc + 1) % 64;
      case (int'(word[31:28]))
        OPCODE_END: break;

        OPCODE_SELECT: mask = word[3:0];

        OPCODE_WRITE_REG: begin
          reg_addr_t register = word[27:22];
          bit [21:0] value = word[21:0];
          if (mask[0]) apb_write(int'(register), 32'(value));
          case (register)
            REG_PROG_WIDTH:     prog_width = value;
            REG_SOFT_WIDTH:     soft_width = value;
            REG_ERASE_WIDTH:    erase_width = value;
            REG_ERASE_PRESCALE: erase_prescale = value;
            default:            ;
          endcase
          apply_widths();
        end

        // Replayed as writes of the run's widths, which the model counts in
        // units of the configured width, so scaled runs stay short
        OPCODE_NOMINAL: begin
          if (mask[0]) begin
            write_widths(scaled);
            apb_write(REG_MAX_PULSES, NOMINAL_MAX_PULSES);
          end
          nominal_seen = 1'b1;
        end

        OPCODE_ELEMENT: begin
          bit [31:0] element;
          fetch(pc, element);
          pc = (pc + 1) % 64;
          if (elements_run == 0) check(nominal_seen, "the ROM runs an element before NOMINAL");
          if (mask[0]) begin
            run_element(element);
            apb_read(REG_STATUS, status);
            last_error = status[STATUS_ERROR];
            drain_log(element[31:24]);
            if (detect_element == 0 && (records.size() != 0 || overflow_count != 0))
              detect_element = element[31:24];
            if (stop_on_record && detect_element != 0 && watched_found()) break;
          end
        end

        OPCODE_LOAD_COUNT: loop_count = int'(word[15:0]);

        OPCODE_LOOP:
        if (loop_count != 0) begin
          loop_count--;
          pc = int'(word[5:0]);
        end

        OPCODE_JUMP: pc = int'(word[5:0]);

        OPCODE_BRANCH_FAIL: if (last_error) pc = int'(word[5:0]);

        default: begin
          error($sformatf("illegal instruction %08h at %0d", word, (pc + 63) % 64));
          break;
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Fault-free run at scaled widths: no record, no error
  task automatic test_control();
    prepare_run();
    run_rom(1'b1, 1'b0);
    $display("control run: %0d elements, %0d records, overflow %0d, %0d cycles", elements_run,
             records.size(), overflow_count, element_end[$] - element_start[0]);
    foreach (records[i]) $display("fault-free run logged: %s", records[i]);
    check(records.size() == 0 && overflow_count == 0, "fault-free run logged records");
    check(elements_run == ROM_ELEMENTS, $sformatf(
          "%0d elements run, the ROM March has %0d", elements_run, ROM_ELEMENTS));
  endtask

  function automatic zmb_flash_fault draw(int campaign_seed, int index);
    zmb_flash_fault fault = campaign_fault(campaign_seed, index, SECTOR_BITS, ROW_BITS, COL_BITS);
    if (fault == null) $fatal(1, "TEST FAILED: fault %0d could not be drawn", index);
    return fault;
  endfunction

  task automatic test_campaign();
    int             campaign_seed;
    int             first;
    int             count;
    int             detected       [KINDS];
    int             drawn          [KINDS];
    int             total_detected;
    real            percent;
    zmb_flash_fault fault;
    string          misses         [    $];

    if (!$value$plusargs("CAMPAIGN_SEED=%d", campaign_seed)) campaign_seed = 1;
    if (!$value$plusargs("FIRST=%d", first)) first = 0;
    if (!$value$plusargs("COUNT=%d", count)) count = 2000;
    cells.log_enable = 1'b0;
    cycle_limit = cycle + 200_000 * longint'(count + 1);

    foreach (detected[k]) begin
      detected[k] = 0;
      drawn[k]    = 0;
    end
    total_detected = 0;

    // A run stops after the first element that logs a record
    for (int index = first; index < first + count; index++) begin
      prepare_run();
      fault = draw(campaign_seed, index);
      cells.add_fault(fault);
      run_rom(1'b1, 1'b1);
      drawn[index%KINDS]++;
      checks++;
      if (detect_element != 0) begin
        detected[index%KINDS]++;
        total_detected++;
        $display("FAULT %0d %s detected element %0d: %s", index, kind_names[index%KINDS],
                 detect_element, fault.to_string());
      end else begin
        $display("FAULT %0d %s missed: %s", index, kind_names[index%KINDS], fault.to_string());
        misses.push_back(
            $sformatf("MISS %s fault %0d: %s", kind_names[index%KINDS], index, fault.to_string()));
      end
    end

    percent = 100.0 * total_detected / count;
    $display("campaign seed %0d, faults %0d to %0d", campaign_seed, first, first + count - 1);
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

  // Same fault at nominal and at scaled widths: the records must agree
  task automatic test_width_scaling();
    string          scaled_records [$];
    string          nominal_records[$];
    zmb_flash_fault fault;
    int             index;

    if (!$value$plusargs("FAULT=%d", index)) index = 5;
    cycle_limit = cycle + 40_000_000;
    cells.log_enable = 1'b0;

    prepare_run();
    fault = draw(1, index);
    cells.add_fault(fault);
    run_rom(1'b1, 1'b0);
    scaled_records = records;

    prepare_run();
    fault = draw(1, index);
    cells.add_fault(fault);
    run_rom(1'b0, 1'b0);
    nominal_records = records;

    $display("fault %0d: %s", index, fault.to_string());
    $display("%0d records at scaled widths, %0d at nominal widths", scaled_records.size(),
             nominal_records.size());
    check(scaled_records.size() != 0, "the fault logged no record");
    check(scaled_records.size() == nominal_records.size(), "record counts differ");
    foreach (scaled_records[i]) begin
      $display("  %s", scaled_records[i]);
      if (i < nominal_records.size())
        check(scaled_records[i] == nominal_records[i], $sformatf(
              "record %0d differs, nominal: %s", i, nominal_records[i]));
    end
  endtask

  // ROM March at nominal widths against the model's pulse, recovery and read time
  task automatic test_run_time();
    longint unsigned element_model[$];
    longint unsigned model_total;
    longint unsigned run_cycles;
    real             ratio;
    int              element;

    cycle_limit = cycle + 40_000_000;
    prepare_run();
    run_rom(1'b0, 1'b0);
    foreach (records[i]) $display("fault-free run logged: %s", records[i]);
    check(records.size() == 0 && overflow_count == 0, "fault-free run logged records");

    // Each macro operation is charged to the element whose window holds its start
    foreach (element_start[e]) element_model.push_back(0);
    element = 0;
    foreach (cells.op_log[i]) begin
      zmb_flash_op op = cells.op_log[i];
      while (element + 1 < element_start.size() && op.start_cycle >= element_start[element+1])
      element++;
      if (op.kind == FLASH_READ) element_model[element] += T_ACC;
      else element_model[element] += op.pulse_cycles + T_HV;
    end

    model_total = 0;
    foreach (element_model[e]) begin
      model_total += element_model[e];
      $display("element %2d: %9d cycles, model %9d", element_ids[e],
               element_end[e] - element_start[e], element_model[e]);
    end
    run_cycles = element_end[$] - element_start[0];
    ratio = real'(run_cycles) / real'(model_total);
    $display("geometry %0d sectors of %0d rows of %0d words, one macro, continue mode",
             1 << SECTOR_BITS, 1 << ROW_BITS, 1 << COL_BITS);
    $display("model: %0d reads, %0d program, %0d soft, %0d erase pulses", cells.reads,
             cells.program_pulses, cells.soft_pulses, cells.erase_pulses);
    $display("run %0d cycles, model pulse + recovery + read %0d cycles", run_cycles, model_total);
    $display("TARGET rom_run_time ratio=%.4f limit=1.02 %s", ratio,
             ratio <= 1.02 ? "PASS" : "FAIL");
    check(ratio <= 1.02, "ROM March run time over 1.02");
  endtask

  // Gate program disturb inside one word at every ordered pair of bit
  // positions, at the smallest shift of the model's range. Victim bit 4 with
  // aggressor bit 68 comes first, a pair that differs only in index bit 6.
  // A run holds one pair in each of the pair words.
  task automatic test_gpd_pairs();
    int             aggressors  [$];
    int             victims     [$];
    int             missed;
    zmb_flash_fault fault;
    fail_record_t   first_record[$];

    aggressors.push_back(68);
    victims.push_back(4);
    for (int victim = 0; victim < DATA_W; victim++) begin
      for (int aggressor = 0; aggressor < DATA_W; aggressor++) begin
        if (victim != aggressor && !(victim == 4 && aggressor == 68)) begin
          aggressors.push_back(aggressor);
          victims.push_back(victim);
        end
      end
    end

    cells.log_enable = 1'b0;
    cycle_limit = cycle + 200_000 * longint'(victims.size() / PAIR_WORDS + 1);
    missed = 0;
    for (int first = 0; first < victims.size(); first += PAIR_WORDS) begin
      prepare_run();
      watched_words.delete();
      for (int i = first; i < first + PAIR_WORDS && i < victims.size(); i++) begin
        fault                = new(FAULT_GPD);
        fault.aggressor_addr = PAIR_WORD[i-first];
        fault.aggressor_bit  = aggressors[i];
        fault.victim_addr    = PAIR_WORD[i-first];
        fault.victim_bit     = victims[i];
        fault.amount         = PROGRAM_DISTURB_MIN;
        cells.add_fault(fault);
        watched_words.push_back(PAIR_WORD[i-first]);
      end
      run_rom(1'b1, 1'b1);

      for (int i = first; i < first + PAIR_WORDS && i < victims.size(); i++) begin
        addr_t word = PAIR_WORD[i-first];
        string pair = $sformatf("aggressor bit %0d, victim bit %0d", aggressors[i], victims[i]);
        first_record = record_fields.find_first with (item.addr == word);
        check(first_record.size() != 0, $sformatf("missed: %s", pair));
        if (first_record.size() == 0) begin
          missed++;
          continue;
        end
        $display("%s: element %0d %s at %05h", pair, first_record[0].elem_id,
                 first_record[0].fail_type.name(), word);
        check(first_record[0].fail_type == FAIL_READ, $sformatf(
              "%s: first record is %s", pair, first_record[0].fail_type.name()));
        check(
            first_record[0].rdata[victims[i]] == 1'b0 &&
                  first_record[0].expected[victims[i]] == 1'b1,
            $sformatf("%s: victim bit not the failing bit", pair));
      end
    end
    watched_words.delete();
    $display("in-word pairs: %0d detected of %0d", victims.size() - missed, victims.size());
  endtask

  // Back-to-back APB: a LOG_ADDR read right after the pop write
  task automatic test_log_pop();
    zmb_flash_fault        fault = new(FAULT_SA);
    bit             [31:0] word;
    bit             [31:0] element;
    element_t              first_element;
    bit             [31:0] status;
    bit             [31:0] head                  [4];
    bit             [31:0] data                  [4];
    int                    pc;

    prepare_run();
    fault.victim_addr = 17'h26;
    fault.victim_bit  = 36;
    fault.stuck_value = 1'b1;
    cells.add_fault(fault);
    write_widths(1'b1);
    apb_write(REG_SIZE, 1 << SECTOR_BITS);

    // erase with the ROM's first element, then program D0 and read it: a
    // program fail and a read fail at 0x26
    pc = 0;
    do begin
      fetch(pc, word);
      pc++;
    end while (int'(word[31:28]) != OPCODE_ELEMENT && pc < 64);
    fetch(pc, element);
    first_element = element_t'(element);
    check(first_element.op[0] == OP_ERASE, "the ROM's first element is not an erase");
    run_element(element);
    run_element(
        {8'd40, 1'b0, 1'b0, COUNT_BINARY, 1'b0, 4'd0, 3'd0, 3'd0, OP_READ0, OP_PROGRAM, 2'd1, 1'b0
        });
    apb_read(REG_STATUS, status);
    $display("log count %0d", status[STATUS_LOG_COUNT+:5]);

    apb_read(REG_LOG_ADDR, head[0]);
    apb_read(REG_LOG_DATA2, data[0]);
    apb_write(REG_CONTROL, 32'(1 << CONTROL_LOG_POP));
    apb_read(REG_LOG_ADDR, head[1]);
    apb_read(REG_LOG_DATA2, data[1]);
    apb_read(REG_STATUS, status);
    $display("first head  %08h data2 %08h", head[0], data[0]);
    $display("second head %08h data2 %08h, log count %0d", head[1], data[1],
             status[STATUS_LOG_COUNT+:5]);
    check(status[STATUS_LOG_COUNT+:5] == 1, "one pop removed more than one record");
    check(head[1] != head[0], "LOG_ADDR read after the pop write still shows the popped record");

    // configuration read right after its write
    apb_write(REG_SOFT_WIDTH, 32'd7);
    apb_read(REG_SOFT_WIDTH, data[2]);
    $display("SOFT_WIDTH read right after a write of 7: %0d", data[2]);
    check(data[2] == 7, "configuration read after its write returns the old value");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test;

    errors         = 0;
    checks         = 0;
    cycle_limit    = 1_000_000;
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    rom_read       = 1'b0;
    rom_addr       = '0;
    prog_width     = PROG_WIDTH_RESET;
    soft_width     = SOFT_WIDTH_RESET;
    erase_width    = ERASE_WIDTH_RESET;
    erase_prescale = ERASE_PRESCALE_RESET;
    #1;
    cells = flash_macros[0];
    apply_widths();

    if (!$value$plusargs("TEST=%s", test)) test = "control";
    case (test)
      "control":       test_control();
      "campaign":      test_campaign();
      "width_scaling": test_width_scaling();
      "run_time":      test_run_time();
      "gpd_pairs":     test_gpd_pairs();
      "log_pop":       test_log_pop();
      default:         error($sformatf("unknown test %s", test));
    endcase

    check(cells.protocol_errors == 0, $sformatf(
          "%0d macro protocol violations", cells.protocol_errors));
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
