// =============================================================================
// tb_dedicated_top.sv: top-level tests of the dedicated variant
// =============================================================================

module tb_dedicated_top #(
    parameter int T_ACC = 2
);

  import zmb_pkg::*;
  import zmb_flash_pkg::*;
  import zmb_stim_pkg::*;
  import tb_dedicated_pkg::*;

  localparam int L_IDLE = T_ACC + 1;

  // ---------------------------------------------------------------------------
  // Scaled widths of the RAM programs
  // ---------------------------------------------------------------------------
  localparam int PROG_WIDTH = 8;
  localparam int SOFT_WIDTH = 4;
  localparam int ERASE_WIDTH = 4;
  localparam int ERASE_PRESCALE = 1;
  localparam int MAX_PULSES = 'h488;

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
  always @(cycle) tb_dedicated_pkg::cycle = cycle;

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
      .i_hsel            (hsel),
      .i_haddr           (haddr),
      .i_htrans          (htrans),
      .i_hwrite          (hwrite),
      .i_hsize           (3'd3),
      .i_hburst          (3'd0),
      .i_hprot           (4'd0),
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

  bind zmb_wrapper tb_dedicated_probe #(
      .INDEX(MACRO_OFFSET)
  ) u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wir_write  (i_wir_write),
      .i_wir_data   (i_wir_data),
      .o_wir_refused(o_wir_refused),
      .i_reg_read   (i_reg_read),
      .i_reg_addr   (i_reg_read_addr),
      .o_reg_rdata  (o_reg_rdata),
      .o_locked     (o_locked),
      .o_finish     (o_finish)
  );

  // Outputs known outside reset
  bind zmb_dedicated_top tb_known_outputs #(
      .N_MACROS(N_MACROS),
      .SHARED  (1'b0)
  ) u_known_outputs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .apb_access      (1'b0),
      .apb_read        (1'b0),
      .prdata          (32'd0),
      .apb_lines       (3'd0),
      .hreadyout       (o_hreadyout),
      .hresp           (o_hresp),
      .flash_addr      (o_flash_addr),
      .flash_wdata     (o_flash_wdata),
      .flash_read      (o_flash_read),
      .flash_margin    (o_flash_margin),
      .flash_prog      (o_flash_prog),
      .flash_erase     (o_flash_erase),
      .flash_erase_mass(o_flash_erase_mass),
      .flash_suspend   (o_flash_suspend),
      .system_lines    ({o_sys_ready, o_sys_rsp_valid, o_done, o_fail, o_halted}),
      .rsp_valid       (o_sys_rsp_valid),
      .response        ({o_sys_rsp_error, o_sys_rdata})
  );

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  zmb_flash_array        cells             [N_MACROS];
  bit             [63:0] spare             [N_MACROS];
  int                    errors;
  int                    checks;
  int                    sys_accepted;
  longint unsigned       sys_accept_cycle;
  int                    sys_responses;
  int                    worst_latency;
  int                    ahb_reads;
  int                    ahb_errors;
  int                    ahb_served_locked;
  int                    locked_reads;
  bit                    traffic_on;

  function automatic void error(string text);
    errors++;
    $display("ERROR: %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  // Stimulus
  zmb_geometry                      geometry;
  zmb_ahb_mix                       traffic_mix;
  zmb_ahb_item                      traffic_item;

  // ---------------------------------------------------------------------------
  // Invariant monitors
  // ---------------------------------------------------------------------------
  logic                             rst_sampled;
  logic                             reset_seen;
  logic        [N_MACROS-1:0]       busy_last;
  logic        [N_MACROS-1:0][16:0] addr_last;
  logic        [N_MACROS-1:0][71:0] wdata_last;
  logic        [N_MACROS-1:0][ 1:0] margin_last;
  logic        [N_MACROS-1:0]       suspend_last;

  // The design may start from random state, so its outputs are checked from
  // the edge after the first reset edge
  always @(posedge clk) begin
    if (reset_seen === 1'b1) begin
      if (!rst_n && sys_ready === 1'b1) error("system port ready while i_rst_n is low");
      if (sys_valid && sys_ready && rst_n) begin
        sys_accepted++;
        sys_accept_cycle = cycle;
      end
      if (sys_rsp_valid === 1'b1) begin
        sys_responses++;
        if (sys_responses > sys_accepted) error("system port response without a command");
      end

      for (int m = 0; m < N_MACROS; m++) begin
        automatic bit in_reset = (rst_sampled === 1'b0) || !wrapper_rst_n[m];
        automatic bit link_reset = (rst_sampled === 1'b1) && !wrapper_rst_n[m];

        // one op outstanding
        if (flash_read[m] && (flash_prog[m] || (flash_erase[m] && !flash_suspend[m])))
          error($sformatf("macro %0d: read during a pulse", m));
        if (flash_prog[m] && flash_erase[m])
          error($sformatf("macro %0d: program and erase together", m));

        // pins in reset
        // The functional port may keep a parked erase through a link reset, so
        // only an applied pulse counts there.
        if (rst_sampled === 1'b0 && (flash_prog[m] || flash_erase[m] || flash_erase_mass[m]))
          error($sformatf("macro %0d: strobe high after a reset edge", m));
        if (link_reset && (flash_prog[m] || (flash_erase[m] && !flash_suspend[m])))
          error($sformatf("macro %0d: pulse applied after a link reset edge", m));
        if ((rst_sampled === 1'b0) && flash_read[m])
          error($sformatf("macro %0d: read high after a reset edge", m));
        if (in_reset && busy_last[m] &&
            (flash_addr[m] !== addr_last[m] || flash_wdata[m] !== wdata_last[m] ||
             flash_margin[m] !== margin_last[m] || flash_suspend[m] !== suspend_last[m]))
          error($sformatf("macro %0d: address, data, margin or suspend moved in reset while busy", m
                ));
      end
    end

    rst_sampled  <= rst_n;
    busy_last    <= flash_busy;
    addr_last    <= flash_addr;
    wdata_last   <= flash_wdata;
    margin_last  <= flash_margin;
    suspend_last <= flash_suspend;
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // System port master
  // ---------------------------------------------------------------------------
  task automatic sys_access(input logic [3:0] cmd, input int wrapper, input int addr,
                            input bit [31:0] wdata, output bit rsp_error, output bit [31:0] rdata);
    longint unsigned limit = cycle + 20_000;
    @(negedge clk);
    sys_valid   = 1'b1;
    sys_cmd     = cmd;
    sys_wrapper = 2'(wrapper);
    sys_addr    = 8'(addr);
    sys_wdata   = wdata;
    do begin
      @(posedge clk);
      if (cycle > limit) error($sformatf("system command %0d never accepted", cmd));
    end while (!(sys_ready === 1'b1 && rst_n === 1'b1));
    #1;
    sys_valid = 1'b0;
    while (sys_rsp_valid !== 1'b1) @(posedge clk);
    rsp_error = sys_rsp_error;
    rdata     = sys_rdata;
    @(negedge clk);
  endtask

  task automatic sys_ok(logic [3:0] cmd, int wrapper, int addr, bit [31:0] wdata,
                        output bit [31:0] rdata);
    bit rsp_error;
    sys_access(cmd, wrapper, addr, wdata, rsp_error, rdata);
    check(!rsp_error, $sformatf(
          "system command %0d to wrapper %0d addr %02h refused", cmd, wrapper, addr));
  endtask

  task automatic sys_command(logic [3:0] cmd, int wrapper, int addr, bit [31:0] wdata);
    bit [31:0] rdata;
    sys_ok(cmd, wrapper, addr, wdata, rdata);
  endtask

  task automatic sys_refused(logic [3:0] cmd, int wrapper, int addr, bit [31:0] wdata, string what);
    bit        rsp_error;
    bit [31:0] rdata;
    sys_access(cmd, wrapper, addr, wdata, rsp_error, rdata);
    check(rsp_error, {what, ": no error response"});
  endtask

  // START held valid at every edge until one is accepted. Each response must
  // follow the lock lines of the wrappers at its edge.
  task automatic start_when_unlocked(int source, output int refusals);
    bit [N_MACROS-1:0] locked_at_edge;
    bit                ready_at_edge;
    longint unsigned   limit = cycle + 200_000;
    refusals = 0;
    @(negedge clk);
    sys_valid   = 1'b1;
    sys_cmd     = SYS_START;
    sys_wrapper = 2'd0;
    sys_addr    = 8'(source);
    sys_wdata   = 32'd0;
    forever begin
      locked_at_edge = u_dut.locked;
      ready_at_edge  = sys_ready === 1'b1;
      @(negedge clk);
      if (ready_at_edge) begin
        check(sys_rsp_valid === 1'b1, "no response to START");
        check(sys_rsp_error === (|locked_at_edge), $sformatf(
              "START error response %b with lock lines %04b at its edge", sys_rsp_error,
              locked_at_edge));
        if (sys_rsp_error !== 1'b1) break;
        refusals++;
      end
      if (cycle > limit) begin
        error("START never accepted");
        break;
      end
    end
    sys_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic sys_status(output bit [31:0] status);
    sys_ok(SYS_STATUS, 0, 0, 32'd0, status);
  endtask

  task automatic wrapper_read(int wrapper, reg_addr_t register, output bit [31:0] data);
    sys_ok(SYS_WRAPPER_READ, wrapper, int'(register), 32'd0, data);
  endtask

  task automatic wrapper_control(int wrapper, int bits);
    sys_command(SYS_WRAPPER_CONTROL, wrapper, 0, 32'(bits));
  endtask

  // ---------------------------------------------------------------------------
  // AHB read master
  // ---------------------------------------------------------------------------
  task automatic ahb_read(int macro, addr_t word, bit now, output bit okay, output bit [71:0] data,
                          output int latency, output bit locked_window);
    ahb_transfer({10'd0, 2'(macro), word, 3'd0}, 1'b0, now, okay, data, latency, locked_window);
  endtask

  task automatic ahb_transfer(bit [31:0] address, bit write, bit now, output bit okay,
                              output bit [71:0] data, output int latency, output bit locked_window);
    int macro = int'(address[21:20]);
    // Drive just after the edge, never in the timestep of the edge itself
    if (!now) @(negedge clk);
    else #1;
    hsel = 1'b1;
    htrans = 2'b10;
    hwrite = write;
    haddr = address;
    locked_window = wrapper_locked[macro];
    do @(posedge clk); while (hreadyout !== 1'b1);
    #1;
    locked_window |= wrapper_locked[macro];
    hsel    = 1'b0;
    htrans  = 2'b00;
    hwrite  = 1'b0;
    latency = 0;
    do begin
      @(posedge clk);
      latency++;
      if (latency == 1) locked_window |= wrapper_locked[macro];
    end while (hreadyout !== 1'b1);
    okay = (hresp === 1'b0);
    data = {hrdata_check, hrdata};
    if (!okay && latency < 2) error("AHB ERROR response shorter than two cycles");
    ahb_reads++;
    if (latency > worst_latency) worst_latency = latency;
  endtask

  // One read with its expected response, from the model and the spare maps
  task automatic ahb_checked_read(int macro, addr_t word, bit now = 1'b0);
    bit        okay;
    bit [71:0] data;
    bit [71:0] expected;
    int        latency;
    bit        locked_window;
    bit        spare_sector;
    ahb_read(macro, word, now, okay, data, latency, locked_window);
    spare_sector = spare[macro][int'(word)>>OFFSET_BITS];
    if (okay) begin
      if (locked_window) ahb_served_locked++;
      expected = cells[macro].peek(word, MARGIN_NORMAL);
      check(data === expected, $sformatf(
            "AHB read macro %0d word %05h: %018h, model %018h", macro, word, data, expected));
    end else begin
      ahb_errors++;
      check(spare_sector && locked_window, $sformatf(
            "AHB read macro %0d word %05h: ERROR on a non-spare sector or an unlocked macro",
            macro,
            word
            ));
    end
  endtask

  // One drawn transfer. Writes and words above the address width end with
  // ERROR, reads follow the rules of ahb_checked_read.
  task automatic ahb_checked_transfer(zmb_ahb_item item);
    bit        okay;
    bit [71:0] data;
    int        latency;
    bit        locked_window;
    if (!item.write && item.word < WORDS) begin
      ahb_checked_read(int'(item.macro), addr_t'(item.word));
      return;
    end
    ahb_transfer(item.haddr, item.write, 1'b0, okay, data, latency, locked_window);
    check(!okay, $sformatf("AHB %s: OKAY where ERROR is due", item.sprint()));
    if (!okay) ahb_errors++;
  endtask

  // Three transfers in four go to the sector named, when one is
  task automatic ahb_traffic(int sector_bias, int idle_max);
    traffic_mix.back_to_back_pct = 3;
    traffic_mix.legal_weight     = 96;
    traffic_mix.write_weight     = 2;
    traffic_mix.bad_word_weight  = 2;
    traffic_mix.listed_pct       = (sector_bias >= 0) ? 75 : 0;
    traffic_item.idle_max        = idle_max;
    traffic_item.words.delete();
    if (sector_bias >= 0)
      for (int w = 0; w < SECTOR_WORDS; w++)
        traffic_item.words.push_back((sector_bias << OFFSET_BITS) | w);
    while (traffic_on) begin
      if (!traffic_mix.randomize()) error("AHB mix: randomize() failed");
      traffic_item.apply(traffic_mix);
      if (!traffic_item.randomize()) error("AHB transfer: randomize() failed");
      repeat (traffic_item.idle) @(negedge clk);
      ahb_checked_transfer(traffic_item);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Set-up and programs
  // ---------------------------------------------------------------------------
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (T_HV + 2) @(negedge clk);
  endtask

  task automatic write_spare(int wrapper, bit [63:0] map);
    sys_command(SYS_WRITE_SPARE, wrapper, 0, map[31:0]);
    sys_command(SYS_WRITE_SPARE, wrapper, 1, map[63:32]);
    spare[wrapper] = map;
  endtask

  task automatic prepare(bit nominal);
    foreach (cells[m]) begin
      cells[m].clear_faults();
      cells[m].erase_all();
      cells[m].clear_counters();
      cells[m].op_log.delete();
      if (nominal)
        cells[m].set_widths(PROG_WIDTH_RESET, SOFT_WIDTH_RESET,
                            ERASE_WIDTH_RESET * (ERASE_PRESCALE_RESET + 1));
      else cells[m].set_widths(PROG_WIDTH, SOFT_WIDTH, ERASE_WIDTH * (ERASE_PRESCALE + 1));
    end
    reset_dut();
    for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'((1 << SECTORS) - 1));
  endtask

  function automatic void config_words(ref bit [31:0] words[$], input int mask, bit halt_mode,
                                       int size, int prog_width, int erase_width);
    words.push_back(ins_select(mask));
    words.push_back(ins_write_reg(REG_START_ADDR, 0));
    words.push_back(ins_write_reg(REG_SIZE, size));
    words.push_back(ins_write_reg(REG_MACRO, 0));
    words.push_back(ins_write_reg(REG_MODE, halt_mode));
    words.push_back(ins_write_reg(REG_PROG_WIDTH, prog_width));
    words.push_back(ins_write_reg(REG_SOFT_WIDTH, SOFT_WIDTH));
    words.push_back(ins_write_reg(REG_ERASE_WIDTH, erase_width));
    words.push_back(ins_write_reg(REG_ERASE_PRESCALE, ERASE_PRESCALE));
    words.push_back(ins_write_reg(REG_MAX_PULSES, MAX_PULSES));
  endfunction

  function automatic void add_element(ref bit [31:0] words[$], input element_t e);
    words.push_back(ins_element());
    words.push_back(32'(e));
  endfunction

  task automatic load_program(bit [31:0] words[$]);
    check(words.size() <= PROGRAM_WORDS, "program too long");
    for (int pc = 0; pc < PROGRAM_WORDS; pc++)
      sys_command(SYS_LOAD_RAM, 0, pc, (pc < words.size()) ? words[pc] : ins_end());
  endtask

  task automatic wait_done_or_halted(longint unsigned budget);
    longint unsigned limit = cycle + budget;
    while (done !== 1'b1 && halted !== 1'b1) begin
      @(posedge clk);
      if (cycle > limit) begin
        error("controller neither done nor halted");
        return;
      end
    end
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Checks on the op stream
  // ---------------------------------------------------------------------------
  task automatic check_ops(int macro, pin_op_t expected[$], int first = 0);
    int count = cells[macro].op_log.size() - first;
    if (count != expected.size())
      error($sformatf("macro %0d: %0d ops at the pins, %0d predicted", macro, count, expected.size()
            ));
    for (int i = 0; i < count && i < expected.size(); i++) begin
      zmb_flash_op op = cells[macro].op_log[first+i];
      bit same = op.kind == expected[i].kind && op.addr == expected[i].addr;
      if (op.kind == FLASH_READ) same &= op.margin == expected[i].margin;
      if (op.kind == FLASH_PROGRAM) same &= op.data == expected[i].data && !op.aborted;
      checks++;
      if (!same) begin
        error($sformatf(
              "macro %0d op %0d: %s at %05h margin %0d data %018h, predicted %s at %05h margin %0d data %018h",
              macro,
              i,
              kind_name(
                  op.kind
              ),
              op.addr,
              op.margin,
              op.data,
              kind_name(
                  expected[i].kind
              ),
              expected[i].addr,
              expected[i].margin,
              expected[i].data
              ));
        break;
      end
    end
  endtask

  function automatic bit [31:0] err_word(addr_t addr, int macro, int op_index, fail_type_e kind,
                                         int pulses);
    return {1'b1, 3'd0, 4'(pulses), 3'(kind), 2'(op_index), 2'(macro), addr};
  endfunction

  // ---------------------------------------------------------------------------
  // Test: ROM program with one fault per macro
  // ---------------------------------------------------------------------------
  task automatic test_rom_faults();
    zmb_flash_fault        faults        [N_MACROS];
    int                    mask;
    bit                    fail_expected;
    bit             [31:0] status;
    bit             [31:0] word;
    bit             [31:0] overflow;

    if (!$value$plusargs("FAULT_MASK=%d", mask)) mask = 'hF;
    cycle_limit = cycle + 14_000_000;
    prepare(1'b1);

    faults[0]             = new(FAULT_SA);
    faults[0].victim_addr = 17'h25;
    faults[0].victim_bit  = 7;
    faults[0].stuck_value = 1'b0;
    faults[1]             = new(FAULT_SA);
    faults[1].victim_addr = 17'h4A;
    faults[1].victim_bit  = 70;
    faults[1].stuck_value = 1'b1;
    faults[2]             = new(FAULT_OE);
    faults[2].victim_addr = 17'h13;
    faults[2].victim_bit  = 33;
    faults[2].floor       = -10;
    faults[3]             = new(FAULT_RD);
    faults[3].victim_addr = 17'h66;
    faults[3].victim_bit  = 12;
    faults[3].amount      = 12;
    fail_expected         = 1'b0;
    for (int m = 0; m < N_MACROS; m++)
      if (mask[m]) begin
        cells[m].add_fault(faults[m]);
        if (faults[m].kind != FAULT_OE) fail_expected = 1'b1;
        $display("macro %0d: %s", m, faults[m].to_string());
      end

    sys_command(SYS_START, 0, 0, 32'd0);
    wait_done_or_halted(12_000_000);
    check(done === 1'b1 && halted === 1'b0, "ROM program did not end done");
    check(fail === fail_expected, $sformatf("o_fail %b, expected %b", fail, fail_expected));
    sys_status(status);
    check(status[SYS_DONE] && !status[SYS_BUSY] && status[SYS_FAIL] == fail_expected, $sformatf(
          "system STATUS %08h", status));

    for (int m = 0; m < N_MACROS; m++) begin
      int count;
      bit found = 1'b0;
      wrapper_read(m, REG_STATUS, status);
      wrapper_read(m, REG_OVERFLOW, overflow);
      count = int'(status[STATUS_LOG_COUNT+:5]);
      $display("wrapper %0d: STATUS %08h, %0d logged, %0d counted", m, status, count,
               overflow[23:0]);
      check(status[STATUS_FINISH] && !status[STATUS_BUSY] && status[STATUS_END_CODE+:4] == END_OK,
            $sformatf("wrapper %0d: STATUS %08h after the ROM program", m, status));
      wrapper_read(m, REG_ELEMENT, word);
      check(word[31:24] == 8'd28, $sformatf("wrapper %0d: last element %08h", m, word));
      if (!mask[m]) begin
        check(count == 0 && overflow[23:0] == 0, $sformatf(
              "fault-free wrapper %0d logged records", m));
        wrapper_read(m, REG_ERR_ADDR, word);
        check(!word[31], $sformatf("fault-free wrapper %0d: ERR valid", m));
        continue;
      end
      check(count > 0, $sformatf("wrapper %0d: fault not logged", m));
      wrapper_read(m, REG_ERR_ADDR, word);
      check(word[31] && word[18:17] == 2'(m), $sformatf("wrapper %0d: ERR_ADDR %08h", m, word));
      for (int i = 0; i < count; i++) begin
        wrapper_read(m, REG_LOG_ADDR, word);
        check(word[31] && word[18:17] == 2'(m), $sformatf(
              "wrapper %0d: record %0d LOG_ADDR %08h names another macro", m, i, word));
        if (addr_t'(word[16:0]) == faults[m].victim_addr) found = 1'b1;
        wrapper_control(m, 1 << CONTROL_LOG_POP);
      end
      wrapper_read(m, REG_LOG_ADDR, word);
      check(word == 0, $sformatf("wrapper %0d: log not empty after %0d pops", m, count));
      check(found, $sformatf("wrapper %0d: no record at the victim %05h", m, faults[m].victim_addr
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests: the ROM program sets the nominal pulse settings
  // ---------------------------------------------------------------------------
  // Nominal settings of the specification, in the order NOMINAL writes them
  localparam reg_addr_t NOMINAL_REGISTER[5] = '{
      REG_PROG_WIDTH, REG_SOFT_WIDTH, REG_ERASE_WIDTH, REG_ERASE_PRESCALE, REG_MAX_PULSES
  };
  localparam int NOMINAL_VALUE[5] = '{512, 128, 256, 255, 'h488};
  localparam int NOMINAL_PROGRAM_CYCLES = 512;
  localparam int NOMINAL_SOFT_CYCLES = 128;
  localparam int NOMINAL_ERASE_CYCLES = 256 * 256;

  // ROM March pulses of a fault-free run, per macro
  localparam int ROM_PROGRAM_PULSES = 16 * WORDS;
  localparam int ROM_SECTOR_ERASES = SECTORS;
  localparam int ROM_MASS_ERASES = 11;

  task automatic check_settings(int wrapper, int values[5], string what);
    bit [31:0] word;
    for (int i = 0; i < 5; i++) begin
      wrapper_read(wrapper, NOMINAL_REGISTER[i], word);
      check(word == 32'(values[i]), $sformatf(
            "wrapper %0d %s: register %02h holds %0h, expected %0h", wrapper, what,
            NOMINAL_REGISTER[i], word, values[i]));
    end
  endtask

  // A RAM program leaves other settings in wrappers 0 and 1, system writes in
  // wrappers 2 and 3. The ROM program that follows pulses at nominal widths.
  task automatic test_rom_nominal();
    int        ram_values   [5] = '{8, 4, 4, 1, 'h111};
    int        system_values[5] = '{16, 6, 3, 2, 'h222};
    bit [31:0] words        [$];
    bit [31:0] status;
    int        programs;
    int        erases;
    int        mass_erases;

    cycle_limit = cycle + 4_000_000;
    prepare(1'b1);

    words.push_back(ins_select('h3));
    for (int i = 0; i < 5; i++) words.push_back(ins_write_reg(NOMINAL_REGISTER[i], ram_values[i]));
    words.push_back(ins_end());
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(10_000);
    check(done === 1'b1 && fail === 1'b0, "settings program did not end done and clean");
    for (int m = 2; m < N_MACROS; m++)
      for (int i = 0; i < 5; i++)
        sys_command(SYS_WRAPPER_WRITE, m, int'(NOMINAL_REGISTER[i]), 32'(system_values[i]));
    for (int m = 0; m < N_MACROS; m++) begin
      if (m < 2) check_settings(m, ram_values, "before the ROM program");
      else check_settings(m, system_values, "before the ROM program");
    end

    sys_command(SYS_START, 0, 0, 32'd0);
    wait_done_or_halted(3_000_000);
    check(done === 1'b1 && halted === 1'b0 && fail === 1'b0,
          "ROM program did not end done and clean");

    for (int m = 0; m < N_MACROS; m++) begin
      check_settings(m, NOMINAL_VALUE, "after the ROM program");
      wrapper_read(m, REG_STATUS, status);
      check(status[STATUS_END_CODE+:4] == END_OK && status[STATUS_LOG_COUNT+:5] == 0, $sformatf(
            "wrapper %0d: STATUS %08h after the ROM program", m, status));
      programs    = 0;
      erases      = 0;
      mass_erases = 0;
      foreach (cells[m].op_log[i]) begin
        zmb_flash_op op = cells[m].op_log[i];
        case (op.kind)
          FLASH_PROGRAM: begin
            programs++;
            check(op.pulse_cycles == NOMINAL_PROGRAM_CYCLES && !op.aborted, $sformatf(
                  "macro %0d: %s", m, op.to_string()));
          end
          FLASH_SOFT_PROGRAM:
          check(op.pulse_cycles == NOMINAL_SOFT_CYCLES, $sformatf("macro %0d: %s", m,
                                                                  op.to_string()));
          FLASH_ERASE, FLASH_MASS_ERASE: begin
            if (op.kind == FLASH_ERASE) erases++;
            else mass_erases++;
            check(op.pulse_cycles == NOMINAL_ERASE_CYCLES && !op.aborted, $sformatf(
                  "macro %0d: %s", m, op.to_string()));
          end
          default: ;
        endcase
      end
      $display("macro %0d: %0d program pulses, %0d sector and %0d mass erase pulses", m, programs,
               erases, mass_erases);
      check(programs == ROM_PROGRAM_PULSES && erases == ROM_SECTOR_ERASES &&
            mass_erases == ROM_MASS_ERASES, $sformatf("macro %0d: pulse counts", m));
    end
  endtask

  // A wrapper halted with CONTROL as its selected register keeps its halt,
  // log and settings, because START ROM is refused while it is locked. Once
  // it is aborted and unlocked, START ROM runs at the nominal settings.
  task automatic test_rom_nominal_locked();
    bit       [31:0] words      [$];
    bit       [31:0] word;
    bit              rsp_error;
    element_t        read_zeros;
    int              other_values[5] = '{8, 4, 4, 1, 'h111};
    int              first_op    [N_MACROS];
    int              refusals;

    cycle_limit = cycle + 5_000_000;
    prepare(1'b0);

    // read-0 of D0 on the erased macro fails at its first word
    read_zeros = element(1'b0, 1, OP_READ0, 3'd0, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 7);
    words.push_back(ins_select('h1));
    words.push_back(ins_write_reg(REG_START_ADDR, 0));
    words.push_back(ins_write_reg(REG_SIZE, 1));
    words.push_back(ins_write_reg(REG_MODE, 1));
    for (int i = 0; i < 5; i++)
      words.push_back(ins_write_reg(NOMINAL_REGISTER[i], other_values[i]));
    words.push_back(ins_write_reg(REG_CONTROL, 0));
    add_element(words, read_zeros);
    words.push_back(ins_end());
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(10_000);
    check(halted === 1'b1, "read-0 element did not halt");
    wrapper_read(0, REG_STATUS, word);
    check(word[STATUS_HALTED] && word[STATUS_BUSY] && word[STATUS_LOG_COUNT+:5] == 1 &&
          !word[STATUS_REFUSED], $sformatf("wrapper 0: STATUS %08h when halted", word));

    // START ROM is refused, and no write of the ROM program reaches wrapper 0
    sys_access(SYS_START, 0, 0, 32'd0, rsp_error, word);
    check(rsp_error, "START ROM accepted while wrapper 0 is halted");
    repeat (100) @(negedge clk);
    check(halted === 1'b1 && done !== 1'b1, "controller left HALTED by a refused START");
    wrapper_read(0, REG_STATUS, word);
    check(word[STATUS_HALTED] && word[STATUS_BUSY] && !word[STATUS_REFUSED] &&
          !word[STATUS_ABORTED] && word[STATUS_LOG_COUNT+:5] == 1, $sformatf(
          "wrapper 0: STATUS %08h after the refused START", word));
    wrapper_read(0, REG_ELEMENT, word);
    check(word == 32'(read_zeros), $sformatf("wrapper 0: ELEMENT %08h", word));
    wrapper_read(0, REG_LOG_ADDR, word);
    check(word == err_word(17'h0, 0, 0, FAIL_READ, 0), $sformatf("wrapper 0: LOG_ADDR %08h", word));
    check_settings(0, other_values, "locked");

    // abort the halted wrapper, then START ROM once it is unlocked
    wrapper_control(0, 1 << CONTROL_ABORT);
    foreach (cells[m]) begin
      cells[m].set_widths(PROG_WIDTH_RESET, SOFT_WIDTH_RESET,
                          ERASE_WIDTH_RESET * (ERASE_PRESCALE_RESET + 1));
      first_op[m] = cells[m].op_log.size();
    end
    start_when_unlocked(0, refusals);
    $display("START ROM refused %0d times after the abort", refusals);
    wait_done_or_halted(4_000_000);
    check(done === 1'b1 && halted === 1'b0 && fail === 1'b0,
          "ROM program after the abort did not end done and clean");
    // the ROM program adds no record to the one of the read-0 halt
    wrapper_read(0, REG_STATUS, word);
    check(word[STATUS_END_CODE+:4] == END_OK && word[STATUS_LOG_COUNT+:5] == 1, $sformatf(
          "wrapper 0: STATUS %08h after the ROM program", word));
    wrapper_read(0, REG_LOG_ADDR, word);
    check(word == err_word(17'h0, 0, 0, FAIL_READ, 0), $sformatf(
          "wrapper 0: LOG_ADDR %08h after the ROM program", word));
    check_rom_pulses(first_op);
  endtask

  // ---------------------------------------------------------------------------
  // Test: RAM program with every control instruction
  // ---------------------------------------------------------------------------
  task automatic test_ram_program();
    bit       [31:0] words          [       $];
    pin_op_t         expected       [N_MACROS] [$];
    element_t        erase_sectors;
    element_t        program_d3;
    element_t        read_ones_lfsr;
    element_t        read_ones;
    element_t        skipped_a;
    element_t        skipped_b;
    bit       [31:0] status;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);

    erase_sectors = erase_element(1'b0, 1);
    program_d3 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 3, 1'b0, COUNT_GRAY, 1'b1, 1'b0, 2);
    read_ones_lfsr = element(1'b1, 1, OP_READ1, 3'd0, 3'd0, 0, 1'b0, COUNT_LFSR, 1'b0, 1'b0, 3);
    read_ones = element(1'b0, 1, OP_READ1, 3'd0, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 4);
    skipped_a = erase_element(1'b1, 9);
    skipped_b = erase_element(1'b1, 10);

    config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);  // 0..9
    add_element(words, erase_sectors);  // 10
    words.push_back(ins_select('h5));  // 12
    add_element(words, program_d3);  // 13
    words.push_back(ins_branch_fail(24));  // 15
    words.push_back(ins_select('hF));  // 16
    words.push_back(ins_load_count(1));  // 17
    add_element(words, read_ones_lfsr);  // 18
    words.push_back(ins_loop(18));  // 20
    words.push_back(ins_branch_fail(25));  // 21
    add_element(words, skipped_a);  // 22
    words.push_back(ins_end());  // 24
    words.push_back(ins_jump(28));  // 25
    add_element(words, skipped_b);  // 26
    words.push_back(ins_select('hA));  // 28
    add_element(words, read_ones);  // 29
    words.push_back(ins_end());  // 31
    load_program(words);

    for (int m = 0; m < N_MACROS; m++) begin
      predict_element(erase_sectors, 0, SECTORS, expected[m]);
      if (m % 2 == 0) predict_element(program_d3, 0, SECTORS, expected[m]);
      predict_element(read_ones_lfsr, 0, SECTORS, expected[m]);
      predict_element(read_ones_lfsr, 0, SECTORS, expected[m]);
      if (m % 2 == 1) predict_element(read_ones, 0, SECTORS, expected[m]);
    end

    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(300_000);
    check(done === 1'b1 && halted === 1'b0, "RAM program did not end done");
    check(fail === 1'b1, "o_fail low after failing reads on macros 0 and 2");
    sys_status(status);
    check(status[SYS_DONE] && status[SYS_FAIL] && status[SYS_INCOMPLETE+:4] == 0, $sformatf(
          "system STATUS %08h", status));
    for (int m = 0; m < N_MACROS; m++) begin
      check_ops(m, expected[m]);
      wrapper_read(m, REG_STATUS, status);
      check(status[STATUS_FINISH] && status[STATUS_ERROR] == (m % 2 == 0), $sformatf(
            "wrapper %0d: STATUS %08h", m, status));
      wrapper_read(m, REG_ELEMENT, status);
      check(status == 32'((m % 2 == 0) ? read_ones_lfsr : read_ones), $sformatf(
            "wrapper %0d: last element %08h", m, status));
    end
    foreach (cells[m])
      foreach (cells[m].op_log[i])
        if (cells[m].op_log[i].kind == FLASH_PROGRAM)
          check(cells[m].op_log[i].pulse_cycles == PROG_WIDTH, $sformatf(
                "macro %0d: program pulse of %0d cycles", m, cells[m].op_log[i].pulse_cycles));
  endtask

  // ---------------------------------------------------------------------------
  // Test: halt on one of four wrappers, then continue or abort
  // ---------------------------------------------------------------------------
  localparam addr_t HALT_VICTIM = 17'h05;
  localparam int HALT_BIT = 9;
  localparam int HALT_WRAPPER = 2;

  task automatic start_halt_program(int mask, int erase_width);
    bit             [31:0] words [$];
    zmb_flash_fault        fault;
    config_words(words, mask, 1'b1, SECTORS, PROG_WIDTH, erase_width);
    add_element(words, erase_element(1'b0, 5));
    words.push_back(ins_end());
    load_program(words);
    fault             = new(FAULT_SA);
    fault.victim_addr = HALT_VICTIM;
    fault.victim_bit  = HALT_BIT;
    fault.stuck_value = 1'b0;
    cells[HALT_WRAPPER].add_fault(fault);
    sys_command(SYS_START, 0, 1, 32'd0);
  endtask

  // ELEMENT reads at random while the wrappers run on or stay halted
  task automatic random_element_reads(int count, element_t loaded);
    bit [31:0] word;
    zmb_sys_item item = new(N_MACROS);
    item.only(SYS_ITEM_WRAPPER_READ);
    item.gap_max = 20;
    for (int i = 0; i < count; i++) begin
      int wrapper;
      bit locked;
      if (!item.randomize() with {addr == 8'(REG_ELEMENT);})
        error("system command: randomize() failed");
      wrapper = int'(item.wrapper);
      locked  = wrapper_locked[wrapper];
      wrapper_read(wrapper, REG_ELEMENT, word);
      check(word == 32'(loaded), $sformatf(
            "wrapper %0d ELEMENT %08h, loaded %08h", wrapper, word, 32'(loaded)));
      if (locked) locked_reads++;
      repeat (item.gap) @(negedge clk);
    end
  endtask

  // Drawn system commands with the response the controller state calls for
  task automatic sys_random(zmb_sys_item item, int count, bit running, bit halted);
    for (int i = 0; i < count; i++) begin
      bit        rsp_error;
      bit [31:0] rdata;
      bit        expected;
      if (!item.randomize()) begin
        error("system command: randomize() failed");
        return;
      end
      expected = item.refused(running, halted, 1'b0, |u_dut.locked);
      sys_access(item.cmd, int'(item.wrapper), int'(item.addr), item.wdata, rsp_error, rdata);
      check(rsp_error == expected, $sformatf(
            "%s: error response %0d, expected %0d", item.sprint(), rsp_error, expected));
      repeat (item.gap) @(negedge clk);
    end
  endtask

  task automatic check_halted_wrapper();
    bit [31:0] word;
    bit [71:0] rdata = ALL_ONES & ~(72'd1 << HALT_BIT);
    bit [31:0] err_addr = err_word(HALT_VICTIM, HALT_WRAPPER, 0, FAIL_ERASE, 8);
    int        ops;

    check(halted === 1'b1, "controller not halted");
    sys_status(word);
    check(word[SYS_HALTED] && word[SYS_HALTED_SET+:4] == 4'(1 << HALT_WRAPPER), $sformatf(
          "system STATUS %08h while halted", word));

    wrapper_read(HALT_WRAPPER, REG_STATUS, word);
    check(word[STATUS_HALTED] && word[STATUS_BUSY] && !word[STATUS_FINISH] && word[STATUS_ERROR],
          $sformatf("halted wrapper STATUS %08h", word));
    wrapper_read(HALT_WRAPPER, REG_ELEMENT, word);
    check(word == 32'(erase_element(1'b0, 5)), $sformatf("halted wrapper ELEMENT %08h", word));
    wrapper_read(HALT_WRAPPER, REG_ERR_ADDR, word);
    check(word == err_addr, $sformatf("ERR_ADDR %08h, expected %08h", word, err_addr));
    wrapper_read(HALT_WRAPPER, REG_ERR_DATA0, word);
    check(word == rdata[31:0], $sformatf("ERR_DATA0 %08h", word));
    wrapper_read(HALT_WRAPPER, REG_ERR_DATA1, word);
    check(word == rdata[63:32], $sformatf("ERR_DATA1 %08h", word));
    wrapper_read(HALT_WRAPPER, REG_ERR_DATA2, word);
    check(word == {16'd0, 8'd5, rdata[71:64]}, $sformatf("ERR_DATA2 %08h", word));
    wrapper_read(HALT_WRAPPER, REG_LOG_ADDR, word);
    check(word == err_addr, $sformatf("LOG_ADDR %08h, expected %08h", word, err_addr));
    wrapper_read(HALT_WRAPPER, REG_LOG_DATA0, word);
    check(word == rdata[31:0], $sformatf("LOG_DATA0 %08h", word));
    wrapper_read(HALT_WRAPPER, REG_LOG_EXP0, word);
    check(word == 32'hFFFF_FFFF, $sformatf("LOG_EXP0 %08h", word));
    wrapper_read(HALT_WRAPPER, REG_LOG_EXP2, word);
    check(word == 32'h0000_00FF, $sformatf("LOG_EXP2 %08h", word));

    // the halted macro stays quiet
    ops = cells[HALT_WRAPPER].op_log.size();
    repeat (300) @(negedge clk);
    check(cells[HALT_WRAPPER].op_log.size() == ops, "halted macro kept operating");
    wrapper_read(HALT_WRAPPER, REG_STATUS, word);
    check(word[STATUS_HALTED], "wrapper left halted by itself");
    wrapper_read(HALT_WRAPPER, REG_ELEMENT, word);
    check(word == 32'(erase_element(1'b0, 5)), $sformatf("halted wrapper ELEMENT %08h", word));
  endtask

  task automatic test_halt(bit abort);
    zmb_sys_item        item;
    bit          [31:0] word;
    addr_t              last_sector = addr_t'((SECTORS - 1) << OFFSET_BITS);
    bit                 last_erased;
    bit                 rsp_error;
    bit                 okay;
    bit          [71:0] data;
    int                 latency;
    bit                 locked_window;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);
    start_halt_program('hF, ERASE_WIDTH);
    wait_done_or_halted(100_000);
    locked_reads = 0;
    random_element_reads(8, erase_element(1'b0, 5));
    $display("%0d of 8 ELEMENT reads found the wrapper locked", locked_reads);
    check_halted_wrapper();

    // spare sectors of the halted macro stay closed to functional reads
    ahb_read(HALT_WRAPPER, HALT_VICTIM + 1, 1'b0, okay, data, latency, locked_window);
    check(!okay, "AHB read of a spare sector of the halted macro served");

    // the other wrappers are reachable while the controller is halted
    for (int m = 0; m < N_MACROS; m++)
      if (m != HALT_WRAPPER) begin
        wrapper_read(m, REG_ELEMENT, word);
        check(word == 32'(erase_element(1'b0, 5)), $sformatf("wrapper %0d ELEMENT %08h", m, word));
      end

    // a configuration write to the locked wrapper has no effect
    sys_access(SYS_WRAPPER_WRITE, HALT_WRAPPER, REG_SIZE, 32'd1, rsp_error, word);
    wrapper_read(HALT_WRAPPER, REG_SIZE, word);
    check(word == SECTORS, $sformatf("locked wrapper SIZE %0d after a write", word));
    wrapper_read(HALT_WRAPPER, REG_STATUS, word);
    check(word[STATUS_REFUSED] && word[STATUS_HALTED], $sformatf(
          "locked wrapper STATUS %08h after a write", word));
    wrapper_read(HALT_WRAPPER, REG_ELEMENT, word);
    check(word == 32'(erase_element(1'b0, 5)), $sformatf("halted wrapper ELEMENT %08h", word));

    // Drawn commands while halted, refused ones among them
    item                     = new(N_MACROS);
    item.load_ram_weight     = 1;
    item.wrapper_read_weight = 1;
    sys_random(item, 6, 1'b0, 1'b1);
    check(halted === 1'b1, "controller left halted by the drawn commands");

    wrapper_control(HALT_WRAPPER, 1 << (abort ? CONTROL_ABORT : CONTROL_CONTINUE));
    sys_command(SYS_RESUME, 0, 0, 32'd0);
    wait_done_or_halted(100_000);
    check(done === 1'b1 && halted === 1'b0, "program did not complete after RESUME");
    check(fail === 1'b1, "o_fail low after a halted fail");
    sys_status(word);
    check(word[SYS_DONE] && word[SYS_FAIL] && !word[SYS_HALTED] && word[SYS_INCOMPLETE+:4] == 0,
          $sformatf("system STATUS %08h at the end", word));

    wrapper_read(HALT_WRAPPER, REG_STATUS, word);
    check(
        word[STATUS_FINISH] && word[STATUS_ERROR] && !word[STATUS_HALTED] &&
          !word[STATUS_BUSY] && word[STATUS_ABORTED] == abort &&
          word[STATUS_END_CODE+:4] == (abort ? END_ABORTED : END_OK),
        $sformatf("wrapper %0d STATUS %08h at the end", HALT_WRAPPER, word));

    // the last sector is erased after continue and untouched after abort
    last_erased = 1'b0;
    foreach (cells[HALT_WRAPPER].op_log[i])
      if (cells[HALT_WRAPPER].op_log[i].kind == FLASH_ERASE &&
        cells[HALT_WRAPPER].op_log[i].addr == last_sector)
        last_erased = 1'b1;
    check(last_erased == !abort, $sformatf(
          "last sector erased %b after %s", last_erased, abort ? "abort" : "continue"));
    for (int m = 0; m < N_MACROS; m++)
      if (m != HALT_WRAPPER) begin
        pin_op_t expected[$];
        predict_element(erase_element(1'b0, 5), 0, SECTORS, expected);
        check_ops(m, expected);
      end
  endtask

  // ---------------------------------------------------------------------------
  // Test: broadcast element refused by one wrapper
  // ---------------------------------------------------------------------------
  task automatic test_refused_broadcast();
    bit      [31:0] words   [$];
    bit      [31:0] word;
    pin_op_t        expected[$];

    cycle_limit = cycle + 200_000;
    prepare(1'b0);
    write_spare(2, 64'h7);
    config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 7));
    words.push_back(ins_end());
    load_program(words);
    predict_element(erase_element(1'b0, 7), 0, SECTORS, expected);

    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(100_000);
    check(done === 1'b1 && halted === 1'b0, "controller did not end done");
    check(fail === 1'b1, "o_fail low after a refused element");
    sys_status(word);
    check(word[SYS_DONE] && word[SYS_FAIL] && word[SYS_ERROR_SET+:4] == 4'b0100, $sformatf(
          "system STATUS %08h", word));

    for (int m = 0; m < N_MACROS; m++) begin
      wrapper_read(m, REG_STATUS, word);
      if (m == 2) begin
        check(
            word[STATUS_FINISH] && word[STATUS_ERROR] && !word[STATUS_BUSY] &&
              word[STATUS_END_CODE+:4] == END_NOT_SPARE,
            $sformatf("refusing wrapper STATUS %08h", word));
        check(cells[m].op_log.size() == 0, $sformatf(
              "refusing macro: %0d ops at the pins", cells[m].op_log.size()));
      end else begin
        check(word[STATUS_FINISH] && !word[STATUS_ERROR] && word[STATUS_END_CODE+:4] == END_OK,
              $sformatf("wrapper %0d STATUS %08h", m, word));
        check_ops(m, expected);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: link reset of one wrapper mid-element
  // ---------------------------------------------------------------------------
  localparam int RESET_WRAPPER = 1;

  // Address phase in the first cycle with the wrapper out of its link reset
  task automatic read_after_link_reset(int wrapper, addr_t word);
    do @(negedge clk); while (wrapper_rst_live[wrapper] !== 1'b0);
    do @(negedge clk); while (wrapper_rst_live[wrapper] !== 1'b1);
    ahb_checked_read(wrapper, word, 1'b1);
  endtask

  task automatic test_link_reset();
    bit          [31:0] words      [$];
    bit          [31:0] word;
    pin_op_t            expected   [$];
    element_t           program_d0;
    int                 rises;
    bit                 prog_seen;
    int                 cut;
    zmb_flash_op        op;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);
    cells[RESET_WRAPPER].set_widths(64, SOFT_WIDTH, ERASE_WIDTH * (ERASE_PRESCALE + 1));
    for (int m = 0; m < N_MACROS; m++)
      if (m != RESET_WRAPPER)
        cells[m].set_widths(64, SOFT_WIDTH, ERASE_WIDTH * (ERASE_PRESCALE + 1));
    program_d0 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 2);
    config_words(words, 'hF, 1'b0, SECTORS, 64, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, program_d0);
    words.push_back(ins_end());
    load_program(words);
    predict_element(erase_element(1'b0, 1), 0, SECTORS, expected);
    predict_element(program_d0, 0, SECTORS, expected);

    sys_command(SYS_START, 0, 1, 32'd0);
    rises = 0;
    prog_seen = 1'b0;
    while (rises < 3) begin
      @(posedge clk);
      if (flash_prog[RESET_WRAPPER] && !prog_seen) rises++;
      prog_seen = flash_prog[RESET_WRAPPER];
    end
    repeat (20) @(negedge clk);
    check(flash_prog[RESET_WRAPPER] === 1'b1, "not in a program pulse at the link reset");
    cut = cells[RESET_WRAPPER].op_log.size();

    fork
      sys_command(SYS_LINK_RESET, RESET_WRAPPER, 0, 32'd0);
      read_after_link_reset(RESET_WRAPPER, addr_t'(((SECTORS - 1) << OFFSET_BITS) | 5));
    join

    wait_done_or_halted(100_000);
    check(done === 1'b1 && halted === 1'b0, "controller did not end done after a link reset");
    check(fail === 1'b1, "o_fail low after a link reset");
    sys_status(word);
    check(word[SYS_DONE] && word[SYS_FAIL] && word[SYS_INCOMPLETE+:4] == 4'(1 << RESET_WRAPPER),
          $sformatf("system STATUS %08h after a link reset", word));

    // the cut pulse, then only the functional read
    cells[RESET_WRAPPER].close_pending();
    check(cells[RESET_WRAPPER].op_log.size() == cut + 2, $sformatf(
          "reset macro: %0d ops after the link reset", cells[RESET_WRAPPER].op_log.size() - cut));
    for (int i = cut; i < cells[RESET_WRAPPER].op_log.size(); i++) begin
      op = cells[RESET_WRAPPER].op_log[i];
      check(
          (op.kind == FLASH_PROGRAM && op.aborted && op.pulse_cycles < 64) ||
            (op.kind == FLASH_READ && op.margin == MARGIN_NORMAL &&
             op.addr == addr_t'(((SECTORS - 1) << OFFSET_BITS) | 5)),
          $sformatf("reset macro: op after the link reset %s", op.to_string()));
    end
    for (int m = 0; m < N_MACROS; m++) if (m != RESET_WRAPPER) check_ops(m, expected);

    wrapper_read(RESET_WRAPPER, REG_STATUS, word);
    check(!word[STATUS_FINISH] && !word[STATUS_BUSY] && !word[STATUS_ERROR], $sformatf(
          "reset wrapper STATUS %08h", word));
    wrapper_read(RESET_WRAPPER, REG_PROG_WIDTH, word);
    check(word == PROG_WIDTH_RESET, $sformatf("reset wrapper PROG_WIDTH %08h", word));

    // idle link reset with a write queued behind it
    sys_command(SYS_WRAPPER_WRITE, RESET_WRAPPER, REG_SIZE, 32'd3);
    sys_command(SYS_LINK_RESET, RESET_WRAPPER, 0, 32'd0);
    sys_command(SYS_WRAPPER_WRITE, RESET_WRAPPER, REG_SIZE, 32'd2);
    wrapper_read(RESET_WRAPPER, REG_SIZE, word);
    check(word == 2, $sformatf("SIZE %0d after a write behind a link reset", word));

    // START clears fail and incomplete
    sys_command(SYS_START, 0, 1, 32'd0);
    sys_status(word);
    check(word[SYS_BUSY] && !word[SYS_DONE] && !word[SYS_FAIL] && word[SYS_INCOMPLETE+:4] == 0,
          $sformatf("system STATUS %08h after a new START", word));
    wait_done_or_halted(100_000);
    check(done === 1'b1 && fail === 1'b0, "second run did not end done and clean");
  endtask

  // ---------------------------------------------------------------------------
  // Test: link reset swept over the whole program
  // ---------------------------------------------------------------------------
  task automatic test_link_reset_sweep();
    bit       [31:0] words      [$];
    bit       [31:0] word;
    pin_op_t         expected   [$];
    element_t        program_d0;
    int              step;
    int              frozen;

    if (!$value$plusargs("STEP=%d", step)) step = 97;
    cycle_limit = cycle + 2_000_000;
    program_d0 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 2);
    config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, program_d0);
    words.push_back(ins_end());
    predict_element(erase_element(1'b0, 1), 0, SECTORS, expected);
    predict_element(program_d0, 0, SECTORS, expected);

    for (int delay = 0; delay < 4000; delay += step) begin
      prepare(1'b0);
      load_program(words);
      sys_command(SYS_START, 0, 1, 32'd0);
      repeat (delay) @(negedge clk);
      sys_command(SYS_LINK_RESET, RESET_WRAPPER, 0, 32'd0);
      repeat (4) @(negedge clk);
      cells[RESET_WRAPPER].close_pending();
      frozen = cells[RESET_WRAPPER].op_log.size();

      wait_done_or_halted(100_000);
      check(done === 1'b1 && halted === 1'b0, $sformatf(
            "link reset %0d cycles after START: controller not done", delay));
      sys_status(word);
      check(word[SYS_DONE] && word[SYS_FAIL] && word[SYS_INCOMPLETE+:4] == 4'(1 << RESET_WRAPPER),
            $sformatf("link reset %0d cycles after START: system STATUS %08h", delay, word));
      check(cells[RESET_WRAPPER].op_log.size() == frozen, $sformatf(
            "link reset %0d cycles after START: reset macro kept operating", delay));
      for (int m = 0; m < N_MACROS; m++) if (m != RESET_WRAPPER) check_ops(m, expected);
      if (errors != 0) break;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: block reset swept over the whole program
  // ---------------------------------------------------------------------------
  task automatic test_reset_sweep();
    bit       [31:0] words      [       $];
    bit       [31:0] word;
    bit              rsp_error;
    pin_op_t         expected   [       $];
    element_t        program_d0;
    int              step;
    int              first      [N_MACROS];

    if (!$value$plusargs("STEP=%d", step)) step = 97;
    cycle_limit = cycle + 4_000_000;
    program_d0 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 2);
    config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, program_d0);
    words.push_back(ins_end());
    predict_element(erase_element(1'b0, 1), 0, SECTORS, expected);
    predict_element(program_d0, 0, SECTORS, expected);

    for (int delay = 0; delay < 4000; delay += step) begin
      prepare(1'b0);
      load_program(words);
      sys_command(SYS_START, 0, 1, 32'd0);
      repeat (delay) @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      check(done === 1'b0 && fail === 1'b0 && halted === 1'b0, "level outputs high in reset");
      rst_n = 1'b1;

      // access in the first cycle out of reset
      sys_access(SYS_STATUS, 0, 0, 32'd0, rsp_error, word);
      check(!rsp_error && word[3:0] == 0, $sformatf(
            "reset %0d cycles after START: STATUS %08h", delay, word));
      check_spare(0, 64'd0);

      // a full run after the reset
      foreach (cells[m]) begin
        cells[m].close_pending();
        first[m] = cells[m].op_log.size();
      end
      for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'((1 << SECTORS) - 1));
      load_program(words);
      sys_command(SYS_START, 0, 1, 32'd0);
      wait_done_or_halted(100_000);
      check(done === 1'b1 && fail === 1'b0, $sformatf(
            "reset %0d cycles after START: next run not done and clean", delay));
      for (int m = 0; m < N_MACROS; m++) check_ops(m, expected, first[m]);
      if (errors != 0) break;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: link reset while functional reads park an erase
  // ---------------------------------------------------------------------------
  task automatic read_burst(int macro, int sector, int count);
    for (int i = 0; i < count; i++)
      ahb_checked_read(macro, addr_t'((sector << OFFSET_BITS) | (i % SECTOR_WORDS)), 1'b1);
  endtask

  task automatic test_link_reset_parked();
    bit [31:0] words[$];
    bit [31:0] word;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);
    foreach (cells[m]) cells[m].set_widths(PROG_WIDTH, SOFT_WIDTH, 64 * (ERASE_PRESCALE + 1));
    for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'h7);
    config_words(words, 'hF, 1'b0, SECTORS - 1, PROG_WIDTH, 64);
    add_element(words, erase_element(1'b0, 1));
    words.push_back(ins_end());
    load_program(words);

    sys_command(SYS_START, 0, 1, 32'd0);
    while (flash_erase[RESET_WRAPPER] !== 1'b1) @(posedge clk);
    repeat (20) @(negedge clk);

    // back-to-back reads keep the port on the macro across the link reset
    fork
      read_burst(RESET_WRAPPER, SECTORS - 1, 40);
      begin
        while (!(flash_suspend[RESET_WRAPPER] && flash_read[RESET_WRAPPER])) @(negedge clk);
        $display("cycle %0d: LINK_RESET %0d requested with the erase parked", cycle, RESET_WRAPPER);
        sys_command(SYS_LINK_RESET, RESET_WRAPPER, 0, 32'd0);
      end
    join

    wait_done_or_halted(100_000);
    check(done === 1'b1 && halted === 1'b0, "controller did not end done after a link reset");
    sys_status(word);
    check(word[SYS_DONE] && word[SYS_FAIL] && word[SYS_INCOMPLETE+:4] == 4'(1 << RESET_WRAPPER),
          $sformatf("system STATUS %08h after a link reset", word));
    repeat (20) @(negedge clk);
    check(
        !flash_erase[RESET_WRAPPER] && !flash_suspend[RESET_WRAPPER] && !flash_busy[RESET_WRAPPER],
        "reset macro left with erase, suspend or busy high");
    $display("cycle %0d: reads of sector 0 after the link reset", cycle);
    read_burst(RESET_WRAPPER, 0, 4);
  endtask

  // ---------------------------------------------------------------------------
  // Test: busy stuck high on one macro
  // ---------------------------------------------------------------------------
  task automatic test_stuck_busy();
    bit              [31:0] words      [$];
    bit              [31:0] word;
    pin_op_t                expected   [$];
    pin_op_t                stuck      [$];
    longint unsigned        prog_fall;
    element_t               program_d0;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);
    program_d0 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 2);
    config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, program_d0);
    words.push_back(ins_end());
    load_program(words);
    predict_element(erase_element(1'b0, 1), 0, SECTORS, expected);
    stuck = expected;
    predict_element(program_d0, 0, SECTORS, expected);
    stuck.push_back(pin_op(FLASH_READ, '0, ALL_ONES, MARGIN_NORMAL));
    stuck.push_back(pin_op(FLASH_PROGRAM, '0, '0, MARGIN_NORMAL));
    cells[3].stuck_busy_after_program = 1'b1;

    sys_command(SYS_START, 0, 1, 32'd0);
    while (!flash_prog[3]) @(posedge clk);
    while (flash_prog[3]) @(posedge clk);
    prog_fall = cycle;
    wait_done_or_halted(100_000);
    check(done === 1'b1 && halted === 1'b0, "controller did not end done with busy stuck");
    check(fail === 1'b1, "o_fail low after a timeout");
    sys_status(word);
    check(word[SYS_DONE] && word[SYS_FAIL] && word[SYS_INCOMPLETE+:4] == 0, $sformatf(
          "system STATUS %08h", word));

    wrapper_read(3, REG_STATUS, word);
    check(
        word[STATUS_FINISH] && word[STATUS_ERROR] && word[STATUS_TIMEOUT] &&
          word[STATUS_END_CODE+:4] == END_TIMEOUT && word[STATUS_LOG_COUNT+:5] == 1,
        $sformatf("stuck wrapper STATUS %08h", word));
    wrapper_read(3, REG_ERR_ADDR, word);
    check(word == err_word('0, 3, 1, FAIL_TIMEOUT, 0) || word == err_word('0, 3, 1, FAIL_TIMEOUT, 1
          ), $sformatf("stuck wrapper ERR_ADDR %08h", word));
    check_ops(3, stuck);
    for (int m = 0; m < 3; m++) check_ops(m, expected);
    $display("stuck macro: program pulse fell at %0d, finish rose at %0d", prog_fall,
             finish_cycle[3]);
    check(finish_cycle[3] > prog_fall && finish_cycle[3] <= prog_fall + WATCHDOG_LIMIT + 24,
          "stuck wrapper did not finish right after its watchdog");
  endtask

  // ---------------------------------------------------------------------------
  // Test: spare map writes against the lock
  // ---------------------------------------------------------------------------
  task automatic check_spare(int wrapper, bit [63:0] map);
    bit [31:0] word;
    sys_ok(SYS_READ_SPARE, wrapper, 0, 32'd0, word);
    check(word == map[31:0], $sformatf("wrapper %0d spare lo %08h", wrapper, word));
    sys_ok(SYS_READ_SPARE, wrapper, 1, 32'd0, word);
    check(word == map[63:32], $sformatf("wrapper %0d spare hi %08h", wrapper, word));
  endtask

  task automatic test_spare_lock();
    bit [31:0] word;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);
    foreach (cells[m]) cells[m].set_widths(PROG_WIDTH, SOFT_WIDTH, 64 * (ERASE_PRESCALE + 1));
    start_halt_program('h7, 64);

    // running and locked
    while (flash_erase[0] !== 1'b1) @(posedge clk);
    sys_refused(SYS_WRITE_SPARE, 0, 0, 32'h3, "spare write to a running wrapper");
    sys_refused(SYS_WRITE_SPARE, 0, 1, 32'h1, "spare write to a running wrapper");
    check(flash_erase[0] === 1'b1, "erase pulse ended before the spare writes");
    check_spare(0, 64'hF);

    // unselected and unlocked
    sys_command(SYS_WRITE_SPARE, 3, 0, 32'h5);
    sys_command(SYS_WRITE_SPARE, 3, 1, 32'h80);
    check_spare(3, 64'h80_0000_0005);

    // halted
    wait_done_or_halted(100_000);
    check(halted === 1'b1, "wrapper 2 did not halt");
    sys_refused(SYS_WRITE_SPARE, HALT_WRAPPER, 0, 32'h1, "spare write to a halted wrapper");
    sys_refused(SYS_WRITE_SPARE, HALT_WRAPPER, 1, 32'h1, "spare write to a halted wrapper");
    check_spare(HALT_WRAPPER, 64'hF);

    wrapper_control(HALT_WRAPPER, 1 << CONTROL_CONTINUE);
    sys_command(SYS_RESUME, 0, 0, 32'd0);
    wait_done_or_halted(100_000);
    check(done === 1'b1, "program did not complete");
    write_spare(HALT_WRAPPER, 64'h3);
    check_spare(HALT_WRAPPER, 64'h3);
  endtask

  // ---------------------------------------------------------------------------
  // Test: functional reads during the ROM program and a RAM program
  // ---------------------------------------------------------------------------
  task automatic test_ahb_traffic();
    bit       [31:0] words      [$];
    element_t        program_d0;
    bit              pass;

    cycle_limit = cycle + 4_000_000;
    prepare(1'b1);
    // The ROM program runs for about two million cycles and its spare sectors
    // refuse almost every read, so reads are spread out to keep the run short
    traffic_on = 1'b1;
    fork
      ahb_traffic(-1, 500);
    join_none
    sys_command(SYS_START, 0, 0, 32'd0);
    wait_done_or_halted(3_000_000);
    check(done === 1'b1 && fail === 1'b0, "ROM program under traffic did not end done and clean");
    traffic_on = 1'b0;
    wait fork;
    $display("ROM program: %0d AHB reads, %0d ERROR", ahb_reads, ahb_errors);

    // sector 3 stays out of the test, so reads there are served mid-pulse
    prepare(1'b0);
    foreach (cells[m]) cells[m].set_widths(64, SOFT_WIDTH, 32 * (ERASE_PRESCALE + 1));
    for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'h7);
    program_d0 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 2);
    config_words(words, 'hF, 1'b0, SECTORS - 1, 64, 32);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, program_d0);
    add_element(words, element(1'b1, 1, OP_READ0, 3'd0, 3'd0, 0, 1'b0, COUNT_GRAY, 1'b0, 1'b0, 3));
    words.push_back(ins_end());
    load_program(words);
    traffic_on = 1'b1;
    fork
      ahb_traffic(SECTORS - 1, 30);
    join_none
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(1_000_000);
    check(done === 1'b1 && fail === 1'b0, "RAM program under traffic did not end done and clean");
    traffic_on = 1'b0;
    wait fork;
    foreach (cells[m])
      foreach (cells[m].op_log[i])
        if (cells[m].op_log[i].kind == FLASH_PROGRAM)
          check(cells[m].op_log[i].pulse_cycles == 64 && !cells[m].op_log[i].aborted, $sformatf(
                "macro %0d: program pulse of %0d cycles", m, cells[m].op_log[i].pulse_cycles));

    pass = worst_latency <= L_IDLE + 4;
    $display("AHB reads %0d, ERROR responses %0d, %0d served to macros under test", ahb_reads,
             ahb_errors, ahb_served_locked);
    check(ahb_served_locked > 0, "no read was served to a macro under test");
    $display("TARGET dedicated_read_latency worst=%0d l_idle=%0d limit=%0d %s", worst_latency,
             L_IDLE, L_IDLE + 4, pass ? "PASS" : "FAIL");
    check(pass, "functional read latency over L_idle + 4");
  endtask

  // ---------------------------------------------------------------------------
  // Test: system port commands, errors and resets
  // ---------------------------------------------------------------------------
  task automatic test_system_port();
    bit              [31:0] words     [       $];
    bit              [31:0] word;
    bit                     rsp_error;
    pin_op_t                expected  [N_MACROS] [$];
    element_t               read_ones;
    longint unsigned        rise;
    longint unsigned        accept;
    zmb_sys_item            item;

    cycle_limit = cycle + 600_000;
    foreach (cells[m])
      cells[m].set_widths(PROG_WIDTH, SOFT_WIDTH, ERASE_WIDTH * (ERASE_PRESCALE + 1));

    // command held through reset, accepted once reset ends
    @(negedge clk);
    rst_n       = 1'b0;
    sys_valid   = 1'b1;
    sys_cmd     = SYS_STATUS;
    sys_wrapper = 2'd0;
    sys_addr    = 8'd0;
    sys_wdata   = 32'd0;
    repeat (5) @(negedge clk);
    check(sys_accepted == sys_responses, "command accepted in reset");
    rst_n = 1'b1;
    rise  = cycle;
    do @(posedge clk); while (sys_ready !== 1'b1 && cycle < rise + 32);
    accept = cycle;
    check(sys_ready === 1'b1, "system port not ready after reset");
    #1;
    sys_valid = 1'b0;
    while (sys_rsp_valid !== 1'b1) @(posedge clk);
    check(!sys_rsp_error && sys_rdata[3:0] == 0, $sformatf(
          "STATUS after reset: error %b data %08h", sys_rsp_error, sys_rdata));
    $display("first command after reset accepted %0d cycles after i_rst_n rose", accept - rise);
    @(negedge clk);

    // idle commands
    sys_status(word);
    check(word[3:0] == 0 && word[11:4] == 0, $sformatf("idle STATUS %08h", word));
    check_spare(1, 64'd0);
    write_spare(1, 64'hA5A5_0000_0000_0003);
    check_spare(1, 64'hA5A5_0000_0000_0003);
    check_spare(0, 64'd0);
    sys_refused(SYS_RESUME, 0, 0, 32'd0, "RESUME while idle");
    sys_command(SYS_WRAPPER_WRITE, 1, REG_SIZE, 32'd3);
    wrapper_read(1, REG_SIZE, word);
    check(word == 3, $sformatf("wrapper 1 SIZE %0d", word));
    wrapper_read(0, REG_SIZE, word);
    check(word == 1, $sformatf("wrapper 0 SIZE %0d", word));
    sys_command(SYS_WRAPPER_CONTROL, 1, 0, 32'h3F);
    sys_command(SYS_LINK_RESET, 1, 0, 32'd0);
    wrapper_read(1, REG_SIZE, word);
    check(word == 1, $sformatf("wrapper 1 SIZE %0d after a link reset", word));

    // program with commands refused while it runs
    prepare(1'b0);
    read_ones = element(1'b0, 1, OP_READ1, 3'd0, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 2);
    config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, read_ones);
    words.push_back(ins_end());
    load_program(words);
    for (int m = 0; m < N_MACROS; m++) begin
      predict_element(erase_element(1'b0, 1), 0, SECTORS, expected[m]);
      predict_element(read_ones, 0, SECTORS, expected[m]);
    end
    sys_command(SYS_START, 0, 1, 32'd0);

    // Drawn commands while the program runs, refused ones among them
    item                     = new(N_MACROS);
    item.reserved_weight     = 2;
    item.resume_weight       = 1;
    item.load_ram_weight     = 1;
    item.start_weight        = 1;
    item.access_weight       = 2;
    item.wrapper_read_weight = 1;
    sys_random(item, 8, 1'b1, 1'b0);
    sys_status(word);
    check(word[SYS_BUSY] && !word[SYS_DONE], $sformatf("STATUS %08h while running", word));
    sys_refused(SYS_LOAD_RAM, 0, 13, 32'(erase_element(1'b1, 9)), "LOAD_RAM while running");
    sys_refused(SYS_START, 0, 1, 32'd0, "START while running");
    sys_refused(SYS_RESUME, 0, 0, 32'd0, "RESUME while running");
    sys_refused(SYS_WRAPPER_READ, 0, REG_STATUS, 32'd0, "WRAPPER_READ while running");
    sys_refused(SYS_WRAPPER_WRITE, 0, REG_SIZE, 32'd2, "WRAPPER_WRITE while running");
    sys_refused(SYS_WRAPPER_CONTROL, 0, 0, 32'h2, "WRAPPER_CONTROL while running");
    check_spare(2, 64'hF);
    wait_done_or_halted(100_000);
    check(done === 1'b1 && fail === 1'b0, "program did not end done and clean");
    for (int m = 0; m < N_MACROS; m++) begin
      check_ops(m, expected[m]);
      wrapper_read(m, REG_SIZE, word);
      check(word == SECTORS, $sformatf("wrapper %0d SIZE %0d", m, word));
    end

    // Drawn commands once done, reserved codes among them
    item = new(N_MACROS);
    item.wrapper_read_weight = 1;
    sys_random(item, 8, 1'b0, 1'b0);

    // an illegal instruction ends with fail, and START clears done and fail
    load_program('{ins_select('hF), 32'hF000_0000});
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(10_000);
    check(done === 1'b1 && fail === 1'b1, "illegal instruction did not end with fail");
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);
    sys_status(word);
    check(word[SYS_BUSY] && !word[SYS_DONE] && !word[SYS_FAIL], $sformatf(
          "STATUS %08h after START", word));
    wait_done_or_halted(100_000);
    check(done === 1'b1 && fail === 1'b0, "second program did not end done and clean");

    // reset in mid-program
    write_spare(0, 64'hF);
    sys_command(SYS_START, 0, 1, 32'd0);
    while (flash_erase[0] !== 1'b1) @(posedge clk);
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    check(done === 1'b0 && fail === 1'b0 && halted === 1'b0, "level outputs set in reset");
    rst_n = 1'b1;
    sys_access(SYS_STATUS, 0, 0, 32'd0, rsp_error, word);
    check(!rsp_error && word[3:0] == 0, $sformatf("STATUS %08h after a mid-program reset", word));
    check_spare(0, 64'd0);
    cells[0].close_pending();
    check(cells[0].op_log[cells[0].op_log.size()-1].aborted,
          "erase cut by the reset not logged as aborted");
    wrapper_read(0, REG_STATUS, word);
    check(word == 0, $sformatf("wrapper 0 STATUS %08h after reset", word));
  endtask

  // ---------------------------------------------------------------------------
  // Test: each refusal class through the controller
  // ---------------------------------------------------------------------------
  typedef struct {
    string     name;
    end_code_e code;
    element_t  refused;
    reg_addr_t register;
    int        value;
    bit        no_spare;
  } refusal_case_t;

  task automatic test_refusal_classes();
    refusal_case_t        cases   [$];
    element_t             read_d0;
    element_t             read_ones;
    element_t             program_d3;

    cycle_limit = cycle + 800_000;
    read_d0 = element(1'b0, 1, OP_READ0, 3'd0, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 8'h70);
    read_ones = element(1'b0, 1, OP_READ1, 3'd0, 3'd0, 0, 1'b0, COUNT_GRAY, 1'b0, 1'b0, 8'h7F);
    program_d3 = element(1'b0, 1, OP_PROGRAM, 3'd0, 3'd0, 3, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 8'h77
                         );
    cases = '{
        '{"reserved op", END_RESERVED_OP,
          element(1'b0, 1, 3'd5, 3'd0, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 8'h71),
          REG_SIZE, -1, 1'b0},
        '{"erase mixed", END_ERASE_MIXED,
          element(1'b0, 2, OP_READ1, OP_ERASE, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 8'h72),
          REG_SIZE, -1, 1'b0},
        '{"background range", END_BACKGROUND_RANGE,
          element(1'b0, 1, OP_READ0, 3'd0, 3'd0, 8, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 8'h73),
          REG_SIZE, -1, 1'b0},
        '{"bad macro", END_BAD_MACRO, read_d0, REG_MACRO, 1, 1'b0},
        '{"bad range", END_BAD_RANGE, read_d0, REG_SIZE, 0, 1'b0},
        '{"not spare", END_NOT_SPARE, erase_element(1'b0, 8'h76), REG_SIZE, -1, 1'b1},
        '{"zero to one", END_ZERO_TO_ONE, program_d3, REG_SIZE, -1, 1'b0}
    };

    foreach (cases[i]) begin
      bit      [31:0] words   [$];
      bit      [31:0] word;
      pin_op_t        expected[$];
      int             target;

      $display("refusal class %0d: %s", i + 1, cases[i].name);
      prepare(1'b0);
      if (cases[i].no_spare) for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'd0);

      // A taken branch skips the erase, so any macro access is a fault
      config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);
      if (cases[i].value >= 0) words.push_back(ins_write_reg(cases[i].register, cases[i].value));
      add_element(words, cases[i].refused);
      target = words.size() + 4;
      words.push_back(ins_branch_fail(target));
      add_element(words, erase_element(1'b0, 8'h7E));
      words.push_back(ins_end());
      words.push_back(ins_end());
      load_program(words);

      sys_command(SYS_START, 0, 1, 32'd0);
      wait_done_or_halted(50_000);
      check(done === 1'b1 && halted === 1'b0, $sformatf("%s: controller not done", cases[i].name));
      check(fail === 1'b1, $sformatf("%s: o_fail low after a refused element", cases[i].name));
      sys_status(word);
      check(word[SYS_DONE] && word[SYS_FAIL] && word[SYS_ERROR_SET+:4] == 4'hF &&
              word[SYS_INCOMPLETE+:4] == 0, $sformatf(
            "%s: system STATUS %08h", cases[i].name, word));

      for (int m = 0; m < N_MACROS; m++) begin
        wrapper_read(m, REG_STATUS, word);
        check(
            word[STATUS_FINISH] && word[STATUS_ERROR] && !word[STATUS_BUSY] &&
              !word[STATUS_HALTED] && word[STATUS_END_CODE+:4] == cases[i].code,
            $sformatf("%s: wrapper %0d STATUS %08h, end code %0d expected", cases[i].name, m, word,
                      cases[i].code));
        wrapper_read(m, REG_ELEMENT, word);
        check(word == 32'(cases[i].refused), $sformatf(
              "%s: wrapper %0d ELEMENT %08h", cases[i].name, m, word));
        check(cells[m].op_log.size() == 0, $sformatf(
              "%s: macro %0d saw %0d ops", cases[i].name, m, cells[m].op_log.size()));
      end

      // The lock is released, so the next element runs
      words.delete();
      config_words(words, 'hF, 1'b0, SECTORS, PROG_WIDTH, ERASE_WIDTH);
      add_element(words, read_ones);
      words.push_back(ins_end());
      load_program(words);
      predict_element(read_ones, 0, SECTORS, expected);
      sys_command(SYS_START, 0, 1, 32'd0);
      wait_done_or_halted(50_000);
      check(done === 1'b1 && fail === 1'b0, $sformatf(
            "%s: next element did not end done and clean", cases[i].name));
      for (int m = 0; m < N_MACROS; m++) check_ops(m, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: block reset under functional reads, and accesses just after it
  // ---------------------------------------------------------------------------
  int reset_edges;
  int reset_reads;

  always @(posedge clk) if (rst_n === 1'b0) reset_edges++;

  // The count of reset edges is taken after the last edge, to avoid a race
  // with the counter
  task automatic ahb_read_at(int macro, addr_t word, output bit okay, output bit [71:0] data,
                             output bit met_reset, output bit locked_window);
    int edges;
    @(negedge clk);
    hsel          = 1'b1;
    htrans        = 2'b10;
    hwrite        = 1'b0;
    haddr         = {10'd0, 2'(macro), word, 3'd0};
    edges         = reset_edges;
    locked_window = wrapper_locked[macro];
    do @(posedge clk); while (hreadyout !== 1'b1);
    #1;
    locked_window |= wrapper_locked[macro];
    hsel   = 1'b0;
    htrans = 2'b00;
    do @(posedge clk); while (hreadyout !== 1'b1);
    okay = (hresp === 1'b0);
    data = {hrdata_check, hrdata};
    #1;
    met_reset = reset_edges != edges;
    ahb_reads++;
  endtask

  task automatic read_across_reset(int macro, addr_t word);
    bit        okay;
    bit [71:0] data;
    bit [71:0] expected;
    bit        met_reset;
    bit        locked_window;
    bit        spare_sector;
    ahb_read_at(macro, word, okay, data, met_reset, locked_window);
    if (met_reset) begin
      reset_reads++;
      check(!okay, $sformatf("AHB read macro %0d word %05h met reset and got OKAY", macro, word));
      return;
    end
    spare_sector = spare[macro][int'(word)>>OFFSET_BITS];
    if (okay) begin
      expected = cells[macro].peek(word, MARGIN_NORMAL);
      check(data === expected, $sformatf(
            "AHB read macro %0d word %05h: %018h, model %018h", macro, word, data, expected));
    end else begin
      ahb_errors++;
      check(spare_sector && locked_window, $sformatf(
            "AHB read macro %0d word %05h: ERROR on a non-spare sector or an unlocked macro",
            macro,
            word
            ));
    end
  endtask

  task automatic reset_traffic_loop();
    while (traffic_on) begin
      repeat ($urandom_range(3)) @(negedge clk);
      read_across_reset($urandom_range(N_MACROS - 1), addr_t'($urandom_range(WORDS - 1)));
    end
  endtask

  // Reset in cycles base .. base+length-1, address phase in cycle base+delta
  task automatic reset_with_read(int length, int delta, bit expect_error);
    longint unsigned base = cycle + 8;
    addr_t           word = addr_t'(((SECTORS - 1) << OFFSET_BITS) | (length + delta + 8));
    bit              okay;
    bit       [71:0] data;
    bit              met_reset;
    bit              locked_window;
    fork
      begin
        wait (cycle == base);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (length) @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        wait (cycle == base + longint'(delta));
        ahb_read_at(1, word, okay, data, met_reset, locked_window);
      end
    join
    check(okay == !expect_error, $sformatf(
          "reset of %0d cycles, address phase at %0d: %s, expected %s",
          length,
          delta,
          okay ? "OKAY" : "ERROR",
          expect_error ? "ERROR" : "OKAY"
          ));
    if (okay)
      check(data === cells[1].peek(word, MARGIN_NORMAL), $sformatf(
            "read at %0d around a reset of %0d cycles: data %018h", delta, length, data));
    foreach (spare[m]) spare[m] = '0;
    repeat (T_HV + 2) @(negedge clk);
  endtask

  // A command whose valid rises in the first cycle with i_rst_n high
  task automatic sys_after_reset(logic [3:0] cmd, int wrapper, int addr, output bit rsp_error,
                                 output bit [31:0] rdata);
    int edges;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n       = 1'b1;
    sys_valid   = 1'b1;
    sys_cmd     = cmd;
    sys_wrapper = 2'(wrapper);
    sys_addr    = 8'(addr);
    sys_wdata   = 32'd0;
    edges       = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (sys_ready !== 1'b1 && edges < 64);
    check(sys_ready === 1'b1, $sformatf("command %0d after reset never accepted", cmd));
    $display("command %0d, valid from the first cycle after reset, accepted at edge %0d after it",
             cmd, edges);
    #1;
    sys_valid = 1'b0;
    while (sys_rsp_valid !== 1'b1) @(posedge clk);
    rsp_error = sys_rsp_error;
    rdata     = sys_rdata;
    @(negedge clk);
    foreach (spare[m]) spare[m] = '0;
  endtask

  task automatic test_reset_traffic();
    bit       [31:0] words      [       $];
    bit       [31:0] word;
    bit              rsp_error;
    pin_op_t         expected   [       $];
    element_t        program_d0;
    int              frozen     [N_MACROS];
    int              resets;

    if (!$value$plusargs("RESETS=%d", resets)) resets = 4;
    cycle_limit = cycle + 1_000_000;
    program_d0 = element(1'b0, 2, OP_READ1, OP_PROGRAM, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, 1'b0, 2);
    config_words(words, 'hF, 1'b0, SECTORS - 1, 64, 32);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, program_d0);
    words.push_back(ins_end());

    // Resets at random points of a program with reads going on
    reset_reads = 0;
    for (int n = 0; n < resets; n++) begin
      int length = $urandom_range(5, 2);
      int delay = $urandom_range(4000, 150);
      prepare(1'b0);
      foreach (cells[m]) cells[m].set_widths(64, SOFT_WIDTH, 32 * (ERASE_PRESCALE + 1));
      for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'h7);
      load_program(words);
      traffic_on = 1'b1;
      fork
        reset_traffic_loop();
      join_none
      sys_command(SYS_START, 0, 1, 32'd0);
      repeat (delay) @(negedge clk);
      $display("reset %0d: %0d cycles, %0d cycles after START", n, length, delay);
      rst_n = 1'b0;
      repeat (length) @(negedge clk);
      check(done === 1'b0 && fail === 1'b0 && halted === 1'b0, "level outputs high in reset");
      rst_n = 1'b1;
      foreach (spare[m]) spare[m] = '0;
      repeat (T_HV + 2) @(negedge clk);
      foreach (cells[m]) begin
        cells[m].close_pending();
        frozen[m] = cells[m].op_log.size();
      end

      // Reads go on after the reset, and no test op reaches a macro
      repeat (300) @(negedge clk);
      traffic_on = 1'b0;
      wait fork;
      for (int m = 0; m < N_MACROS; m++)
        for (int i = frozen[m]; i < cells[m].op_log.size(); i++)
          check(cells[m].op_log[i].kind == FLASH_READ && cells[m].op_log[i].margin == MARGIN_NORMAL,
                $sformatf("macro %0d: test op after the reset: %s", m,
                          cells[m].op_log[i].to_string()));
      sys_status(word);
      check(word[3:0] == 0, $sformatf("system STATUS %08h after a reset in mid-program", word));
      check_spare(2, 64'd0);
    end
    $display("%0d of %0d AHB reads met a reset", reset_reads, ahb_reads);
    check(reset_reads > 0, "no AHB read met a reset");

    // Address phase and data phase against both edges of the reset
    for (int length = 2; length <= 4; length += 2) begin
      reset_with_read(length, -(L_IDLE + 1), 1'b0);
      reset_with_read(length, -L_IDLE, 1'b1);
      reset_with_read(length, -1, 1'b1);
      reset_with_read(length, 0, 1'b1);
      reset_with_read(length, length - 1, 1'b1);
      reset_with_read(length, length, 1'b0);
    end

    // System port commands in the first cycle after a reset
    sys_after_reset(SYS_READ_SPARE, 2, 0, rsp_error, word);
    check(!rsp_error && word == 0, $sformatf(
          "READ_SPARE after reset: error %0d data %08h", rsp_error, word));
    sys_after_reset(SYS_WRAPPER_READ, 1, int'(REG_PROG_WIDTH), rsp_error, word);
    check(!rsp_error && word == PROG_WIDTH_RESET, $sformatf(
          "WRAPPER_READ PROG_WIDTH after reset: error %0d data %08h", rsp_error, word));
    sys_after_reset(SYS_STATUS, 0, 0, rsp_error, word);
    check(!rsp_error && word[3:0] == 0, $sformatf(
          "STATUS after reset: error %0d data %08h", rsp_error, word));

    // A wrapper read right after a link reset
    sys_command(SYS_WRAPPER_WRITE, 3, REG_PROG_WIDTH, 32'd77);
    sys_command(SYS_LINK_RESET, 3, 0, 32'd0);
    wrapper_read(3, REG_PROG_WIDTH, word);
    check(word == PROG_WIDTH_RESET, $sformatf("PROG_WIDTH %0d right after a link reset", word));

    // A full program after all this
    prepare(1'b0);
    for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'h7);
    words.delete();
    config_words(words, 'hF, 1'b0, SECTORS - 1, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 1));
    add_element(words, program_d0);
    words.push_back(ins_end());
    load_program(words);
    predict_element(erase_element(1'b0, 1), 0, SECTORS - 1, expected);
    predict_element(program_d0, 0, SECTORS - 1, expected);
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(200_000);
    check(done === 1'b1 && fail === 1'b0, "program after the resets not done and clean");
    for (int m = 0; m < N_MACROS; m++) check_ops(m, expected);
  endtask

  // ---------------------------------------------------------------------------
  // Test: WRAPPER_WRITE to a halted wrapper
  // ---------------------------------------------------------------------------
  // A halted wrapper is locked and refuses SELECT, yet the write must act on
  // the register it names: CONTROL acts, a configuration register is refused.
  // Each half leaves the wrapper's last accepted SELECT on the other kind.
  task automatic halted_status(string what, output bit [31:0] status);
    check(halted === 1'b1, {what, ": controller not halted"});
    wrapper_read(HALT_WRAPPER, REG_STATUS, status);
    check(status[STATUS_HALTED], $sformatf("%s: wrapper STATUS %08h", what, status));
  endtask

  task automatic abort_and_resume();
    wrapper_control(HALT_WRAPPER, 1 << CONTROL_ABORT);
    sys_command(SYS_RESUME, 0, 0, 32'd0);
    wait_done_or_halted(100_000);
    check(done === 1'b1 && halted === 1'b0, "program did not complete after the abort");
  endtask

  task automatic test_halted_wrapper_write();
    bit             [31:0] words [$];
    bit             [31:0] word;
    zmb_flash_fault        fault;

    cycle_limit = cycle + 800_000;

    // CONTROL, last SELECT on MAX_PULSES
    prepare(1'b0);
    start_halt_program('hF, ERASE_WIDTH);
    wait_done_or_halted(100_000);
    halted_status("halt on MAX_PULSES", word);
    check(word[STATUS_LOG_COUNT+:5] == 5'd1, $sformatf("halted STATUS %08h, one record", word));
    sys_command(SYS_WRAPPER_WRITE, HALT_WRAPPER, int'(REG_CONTROL), 32'(1 << CONTROL_LOG_POP));
    wrapper_read(HALT_WRAPPER, REG_STATUS, word);
    check(word[STATUS_HALTED] && word[STATUS_LOG_COUNT+:5] == 5'd0, $sformatf(
          "STATUS %08h after WRAPPER_WRITE CONTROL log pop, expected an empty log", word));
    abort_and_resume();

    // PROG_WIDTH, last SELECT on CONTROL
    prepare(1'b0);
    config_words(words, 'hF, 1'b1, SECTORS, PROG_WIDTH, ERASE_WIDTH);
    words.push_back(ins_write_reg(REG_CONTROL, 0));
    add_element(words, erase_element(1'b0, 5));
    words.push_back(ins_end());
    load_program(words);
    fault             = new(FAULT_SA);
    fault.victim_addr = HALT_VICTIM;
    fault.victim_bit  = HALT_BIT;
    fault.stuck_value = 1'b0;
    cells[HALT_WRAPPER].add_fault(fault);
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(100_000);
    halted_status("halt on CONTROL", word);
    check(word[STATUS_LOG_COUNT+:5] == 5'd1, $sformatf("halted STATUS %08h, one record", word));

    // bit 3 of the value is the log clear bit of CONTROL
    sys_command(SYS_WRAPPER_WRITE, HALT_WRAPPER, int'(REG_PROG_WIDTH), 32'h8);
    wrapper_read(HALT_WRAPPER, REG_STATUS, word);
    check(word[STATUS_HALTED] && word[STATUS_REFUSED] && word[STATUS_LOG_COUNT+:5] == 5'd1,
          $sformatf("STATUS %08h after a PROG_WIDTH write, expected refused, one record", word));
    wrapper_read(HALT_WRAPPER, REG_PROG_WIDTH, word);
    check(word == 32'(PROG_WIDTH), $sformatf("PROG_WIDTH %0d after a refused write", word));
    abort_and_resume();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: register writes and START meeting a wrapper that is still running
  // ---------------------------------------------------------------------------
  // Wrapper 0 halts on its first read while wrapper 1 reads on in continue
  // mode. Wrapper 1 runs 4 reads a word over the whole macro, so it stays
  // locked for about 1,000 cycles after the controller halts.
  localparam int RUNNING_WRAPPER = 1;
  localparam int RUNNING_READS = 4 * WORDS;

  // Edges, counted in cycle, at which the running wrapper took a SELECT
  // update of the watched register and at which its lock fell. They only
  // place the stimulus, the checks compare against the specification.
  reg_addr_t       watch_register;
  longint unsigned watch_select_edge;
  longint unsigned watch_unlock_edge;
  bit              watch_locked_last;

  always @(posedge clk) begin
    if (u_dut.g_wrapper[RUNNING_WRAPPER].u_wrapper_serial.wir_update &&
        u_dut.g_wrapper[RUNNING_WRAPPER].u_wrapper_serial.opcode == 4'd2 &&
        u_dut.g_wrapper[RUNNING_WRAPPER].u_wrapper_serial.payload[5:0] == watch_register)
      watch_select_edge <= cycle;
    if (watch_locked_last && u_dut.locked[RUNNING_WRAPPER] === 1'b0) watch_unlock_edge <= cycle;
    watch_locked_last <= u_dut.locked[RUNNING_WRAPPER] === 1'b1;
  end

  // Wrapper 0 halts on its first word, wrapper 1 reads on with CONTROL as its
  // selected register and logs a READ fail at every read
  task automatic start_running_wrapper(output longint unsigned halt_edge);
    bit [31:0] words[$];
    words.push_back(ins_select('h3));
    words.push_back(ins_write_reg(REG_START_ADDR, 0));
    words.push_back(ins_write_reg(REG_SIZE, SECTORS));
    words.push_back(ins_select('h1));
    words.push_back(ins_write_reg(REG_MODE, 1));
    words.push_back(ins_select('h2));
    words.push_back(ins_write_reg(REG_CONTROL, 0));
    words.push_back(ins_select('h3));
    add_element(words, element(1'b0, 4, OP_READ0, OP_READ0, OP_READ0, 0, 1'b0, COUNT_BINARY, 1'b0,
                               1'b0, 9));
    words.push_back(ins_end());
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(10_000);
    check(halted === 1'b1 && u_dut.locked[RUNNING_WRAPPER] === 1'b1,
          "wrapper 0 halted with wrapper 1 still running");
    halt_edge = cycle;
  endtask

  // One run. After `delay` cycles in HALTED the write is sent: a system
  // WRAPPER_WRITE of PROG_WIDTH with the log clear bit of CONTROL set, or
  // START ROM, whose MAX_PULSES value 0x488 has that bit set too. START ROM
  // is refused while a wrapper is locked, so its offset is that of the
  // edge that refused it.
  task automatic unlock_run(bit rom, int delay, output longint unsigned select_offset,
                            output longint unsigned unlock_offset);
    longint unsigned halt_edge;
    bit        [31:0] status;
    bit        [31:0] overflow;
    bit        [31:0] word;
    bit               rsp_error;
    string            path = rom ? "START ROM" : "WRAPPER_WRITE";

    prepare(1'b0);
    for (int m = 0; m < N_MACROS; m++) write_spare(m, 64'd0);
    watch_register    = rom ? REG_MAX_PULSES : REG_PROG_WIDTH;
    watch_select_edge = 0;
    watch_unlock_edge = 0;
    start_running_wrapper(halt_edge);
    repeat (delay) @(negedge clk);

    if (rom) begin
      sys_access(SYS_START, 0, 0, 32'd0, rsp_error, word);
      check(rsp_error, "START ROM from HALTED accepted while wrappers 0 and 1 are locked");
      watch_select_edge = sys_accept_cycle;
    end else begin
      sys_command(SYS_WRAPPER_WRITE, RUNNING_WRAPPER, int'(REG_PROG_WIDTH),
                  32'(1 << CONTROL_LOG_CLEAR));
    end

    // wrapper 1 ends its own element, the controller stays halted
    while (watch_unlock_edge == 0) @(negedge clk);
    repeat (4) @(negedge clk);
    check(halted === 1'b1, $sformatf("%s: controller left HALTED", path));
    select_offset = watch_select_edge - halt_edge;
    unlock_offset = watch_unlock_edge - halt_edge;
    $display("%s, delay %0d: %s at halt + %0d, unlock at halt + %0d", path, delay,
             rom ? "refusing edge" : "SELECT update", select_offset, unlock_offset);

    // every read of wrapper 1 failed once, the locked wrapper kept its log
    wrapper_read(RUNNING_WRAPPER, REG_STATUS, status);
    wrapper_read(RUNNING_WRAPPER, REG_OVERFLOW, overflow);
    check(status[STATUS_LOG_COUNT+:5] == 16 && overflow[23:0] == RUNNING_READS - 16, $sformatf(
          "%s, delay %0d: wrapper 1 holds %0d records and %0d counted, expected 16 and %0d",
          path, delay, status[STATUS_LOG_COUNT+:5], overflow[23:0], RUNNING_READS - 16));
    if (rom)
      check(!status[STATUS_REFUSED], "refused START ROM: a SELECT reached the locked wrapper");
    else
      check(status[STATUS_REFUSED], "WRAPPER_WRITE: SELECT to the locked wrapper not refused");
    if (!rom) begin
      wrapper_read(RUNNING_WRAPPER, REG_PROG_WIDTH, word);
      check(word == 32'(PROG_WIDTH_RESET), $sformatf(
            "WRAPPER_WRITE to the locked wrapper: PROG_WIDTH %0d", word));
    end
    reset_dut();
  endtask

  // The first run places the SELECT update and the unlock. The second moves
  // the write so that the wrapper refuses the SELECT and unlocks at the next
  // edge, before the data update. START ROM is placed the same way, so that
  // the edge refusing it is the last one before the unlock.
  task automatic test_unlock_between_select_and_data();
    longint unsigned select_offset;
    longint unsigned unlock_offset;
    int              delay;

    cycle_limit = cycle + 400_000;
    for (int rom = 0; rom < 2; rom++) begin
      unlock_run(rom[0], 0, select_offset, unlock_offset);
      check(unlock_offset > select_offset + 1, "wrapper 1 unlocked before the SELECT update");
      delay = int'(unlock_offset - select_offset - 1);
      unlock_run(rom[0], delay, select_offset, unlock_offset);
      check(unlock_offset == select_offset + 1, $sformatf(
            "delay %0d: unlock at %0d, not one edge after the SELECT update at %0d", delay,
            unlock_offset, select_offset));
    end
  endtask

  // START ROM from HALTED while wrapper 1 still runs an element of the RAM
  // program with a program pulse of 600 cycles. START is refused until
  // wrapper 1 has finished, and the ROM run then pulses at nominal widths on
  // every macro and runs each of its elements there.
  localparam int LEFTOVER_PROG_WIDTH = 600;

  task automatic check_rom_pulses(int first_op[N_MACROS]);
    int programs;
    int erases;
    int mass_erases;
    int long_pulses;
    for (int m = 0; m < N_MACROS; m++) begin
      check_settings(m, NOMINAL_VALUE, "after the ROM program");
      programs    = 0;
      erases      = 0;
      mass_erases = 0;
      long_pulses = 0;
      for (int i = first_op[m]; i < cells[m].op_log.size(); i++) begin
        zmb_flash_op op = cells[m].op_log[i];
        case (op.kind)
          FLASH_PROGRAM: begin
            programs++;
            if (op.pulse_cycles != NOMINAL_PROGRAM_CYCLES) long_pulses++;
          end
          FLASH_ERASE:      erases++;
          FLASH_MASS_ERASE: mass_erases++;
          default:          ;
        endcase
      end
      $display("macro %0d: %0d program pulses (%0d not of %0d cycles), %0d sector and %0d mass erases",
               m, programs, long_pulses, NOMINAL_PROGRAM_CYCLES, erases, mass_erases);
      check(long_pulses == 0, $sformatf(
            "macro %0d: %0d program pulses of the ROM run not at the nominal width", m, long_pulses));
      check(programs == ROM_PROGRAM_PULSES && erases == ROM_SECTOR_ERASES &&
            mass_erases == ROM_MASS_ERASES, $sformatf(
            "macro %0d: %0d program, %0d sector erase and %0d mass erase pulses, expected %0d, %0d and %0d",
            m, programs, erases, mass_erases, ROM_PROGRAM_PULSES, ROM_SECTOR_ERASES,
            ROM_MASS_ERASES));
    end
  endtask

  task automatic test_rom_after_running_wrapper();
    bit             [31:0] words[$];
    bit             [31:0] status;
    bit             [31:0] word;
    bit                    rsp_error;
    zmb_flash_fault        fault;
    element_t              reads_erased;
    int                    first_op  [N_MACROS];
    int                    refusals;

    cycle_limit = cycle + 5_000_000;
    prepare(1'b1);

    // erased content on the whole macro
    words.push_back(ins_select('h3));
    words.push_back(ins_write_reg(REG_START_ADDR, 0));
    words.push_back(ins_write_reg(REG_SIZE, SECTORS));
    add_element(words, erase_element(1'b1, 1));
    words.push_back(ins_end());
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(200_000);
    check(done === 1'b1 && fail === 1'b0, "mass erase program did not end clean");

    // wrapper 0 halts on a stuck-at-0 cell, wrapper 1 reads on
    fault             = new(FAULT_SA);
    fault.victim_addr = 17'h0;
    fault.victim_bit  = 9;
    fault.stuck_value = 1'b0;
    cells[0].add_fault(fault);
    words.delete();
    words.push_back(ins_select('h2));
    words.push_back(ins_write_reg(REG_PROG_WIDTH, LEFTOVER_PROG_WIDTH));
    words.push_back(ins_select('h1));
    words.push_back(ins_write_reg(REG_MODE, 1));
    words.push_back(ins_select('h3));
    reads_erased       = element(1'b0, 4, OP_READ1, OP_READ1, OP_READ1, 0, 1'b0, COUNT_BINARY, 1'b0,
                                 1'b0, 2);
    reads_erased.op[3] = OP_READ1;
    add_element(words, reads_erased);
    words.push_back(ins_end());
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);
    wait_done_or_halted(10_000);
    check(halted === 1'b1 && u_dut.locked[RUNNING_WRAPPER] === 1'b1,
          "wrapper 0 halted with wrapper 1 still running");

    // drop the halted wrapper, START ROM is refused while wrapper 1 runs
    sys_command(SYS_LINK_RESET, 0, 0, 32'd0);
    cells[0].clear_faults();
    foreach (cells[m]) first_op[m] = cells[m].op_log.size();
    sys_access(SYS_START, 0, 0, 32'd0, rsp_error, word);
    check(rsp_error, "START ROM accepted while wrapper 1 runs");
    check(halted === 1'b1 && u_dut.locked[RUNNING_WRAPPER] === 1'b1,
          "wrapper 1 no longer running at the refused START");

    // START ROM at every edge until wrapper 1 has finished
    start_when_unlocked(0, refusals);
    check(refusals > 0, "START ROM accepted at once while wrapper 1 ran");
    $display("START ROM refused %0d times until wrapper 1 finished", refusals);
    wait_done_or_halted(4_000_000);
    check(done === 1'b1 && halted === 1'b0, "ROM program did not end done");
    sys_status(status);
    check(!status[SYS_FAIL] && fail === 1'b0, $sformatf(
          "ROM run after wrapper 1 finished: system STATUS %08h, o_fail %b", status, fail));
    check_rom_pulses(first_op);
  endtask

  // LINK_RESET of wrapper 2 at every cycle of a RAM program of five
  // WRITE_REGs and NOMINAL. A data update that reached the wrapper after its
  // reset would land on START_ADDR, the register selected at reset.
  task automatic test_nominal_link_reset_sweep();
    bit [31:0] words       [$];
    bit [31:0] word;
    int        other_values[5] = '{8, 4, 4, 1, 'h111};
    int        reset_values[5] = '{
        PROG_WIDTH_RESET, SOFT_WIDTH_RESET, ERASE_WIDTH_RESET, ERASE_PRESCALE_RESET, 'h488
    };
    int        step;
    int        span;

    if (!$value$plusargs("STEP=%d", step)) step = 1;
    cycle_limit = cycle + 3_000_000;
    reset_dut();
    words.push_back(ins_select('hF));
    for (int i = 0; i < 5; i++) words.push_back(ins_write_reg(NOMINAL_REGISTER[i], other_values[i]));
    words.push_back(ins_nominal());
    words.push_back(ins_end());
    load_program(words);

    // length of the program without a reset
    sys_command(SYS_START, 0, 1, 32'd0);
    span = int'(cycle);
    wait_done_or_halted(10_000);
    span = int'(cycle) - span;
    check(done === 1'b1 && fail === 1'b0, "program without a link reset did not end clean");
    $display("program of five WRITE_REGs and NOMINAL: %0d cycles", span);

    for (int delay = 0; delay <= span; delay += step) begin
      reset_dut();
      sys_command(SYS_START, 0, 1, 32'd0);
      repeat (delay) @(negedge clk);
      sys_command(SYS_LINK_RESET, 2, 0, 32'd0);
      wait_done_or_halted(10_000);
      sys_status(word);
      check(done === 1'b1 && word[SYS_FAIL] && word[SYS_INCOMPLETE+:4] == 4'b0100, $sformatf(
            "link reset %0d cycles after START: system STATUS %08h", delay, word));
      for (int m = 0; m < N_MACROS; m++) begin
        wrapper_read(m, REG_START_ADDR, word);
        check(word == 0, $sformatf(
              "link reset %0d cycles after START: wrapper %0d START_ADDR %05h", delay, m, word));
        if (m == 2) check_settings(m, reset_values, $sformatf("link reset at %0d", delay));
        else check_settings(m, NOMINAL_VALUE, $sformatf("link reset at %0d", delay));
      end
      if (errors != 0) break;
    end
  endtask

  // System commands while NOMINAL runs: every one that would reach the
  // program or a wrapper is refused, and the writes complete as specified
  task automatic test_nominal_commands();
    bit [31:0] words       [$];
    bit [31:0] word;
    int        other_values[5] = '{8, 4, 4, 1, 'h111};
    int        in_nominal;

    cycle_limit = cycle + 200_000;
    reset_dut();
    words.push_back(ins_select('hF));
    for (int i = 0; i < 5; i++) words.push_back(ins_write_reg(NOMINAL_REGISTER[i], other_values[i]));
    words.push_back(ins_nominal());
    words.push_back(ins_end());
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);

    // first SELECT of NOMINAL, seen at wrapper 1
    watch_register = REG_PROG_WIDTH;
    watch_select_edge = 0;
    do @(negedge clk); while (watch_select_edge == 0);
    watch_select_edge = 0;
    do @(negedge clk); while (watch_select_edge == 0);
    in_nominal = int'(cycle);

    sys_refused(SYS_RESUME, 0, 0, 32'd0, "RESUME during NOMINAL");
    sys_refused(SYS_WRAPPER_CONTROL, 1, 0, 32'(1 << CONTROL_ABORT), "abort during NOMINAL");
    sys_refused(SYS_WRAPPER_CONTROL, 1, 0, 32'(1 << CONTROL_CONTINUE), "continue during NOMINAL");
    sys_refused(SYS_WRAPPER_WRITE, 1, int'(REG_CONTROL), 32'(1 << CONTROL_LOG_CLEAR),
                "WRAPPER_WRITE of CONTROL during NOMINAL");
    sys_refused(SYS_WRAPPER_WRITE, 2, int'(REG_PROG_WIDTH), 32'd9,
                "WRAPPER_WRITE of PROG_WIDTH during NOMINAL");
    sys_refused(SYS_WRAPPER_READ, 3, int'(REG_STATUS), 32'd0, "WRAPPER_READ during NOMINAL");
    sys_refused(SYS_START, 0, 0, 32'd0, "START during NOMINAL");
    sys_refused(SYS_LOAD_RAM, 0, 0, ins_end(), "LOAD_RAM during NOMINAL");
    sys_status(word);
    check(word[SYS_BUSY] && !word[SYS_DONE], $sformatf("system STATUS %08h during NOMINAL", word));
    check(done !== 1'b1, "commands outlasted NOMINAL");
    $display("commands sent from cycle %0d to %0d", in_nominal, cycle);

    wait_done_or_halted(10_000);
    check(done === 1'b1 && fail === 1'b0, "program with NOMINAL did not end clean");
    for (int m = 0; m < N_MACROS; m++) check_settings(m, NOMINAL_VALUE, "after NOMINAL");
  endtask

  // WRITE_SPARE to a wrapper that has ended its element while the controller
  // is halted on another one. The wrapper is unlocked, but it was selected for
  // the element the controller is halted in, so the write is refused until
  // the wait on that element has ended.
  task automatic test_spare_finished_wrapper();
    bit [31:0] word;
    bit        rsp_error;

    cycle_limit = cycle + 400_000;
    prepare(1'b0);
    start_halt_program('hF, ERASE_WIDTH);
    wait_done_or_halted(100_000);
    check(halted === 1'b1, "controller not halted");
    while (u_dut.locked[0] !== 1'b0) @(negedge clk);
    repeat (4) @(negedge clk);
    wrapper_read(0, REG_STATUS, word);
    check(word[STATUS_FINISH] && !word[STATUS_BUSY], $sformatf(
          "wrapper 0: STATUS %08h, expected finished and unlocked", word));
    sys_access(SYS_WRITE_SPARE, 0, 0, 32'h5, rsp_error, word);
    check(rsp_error, "WRITE_SPARE to wrapper 0 accepted while the controller is halted in its element");
    sys_ok(SYS_READ_SPARE, 0, 0, 32'd0, word);
    check(word == 32'((1 << SECTORS) - 1), $sformatf(
          "wrapper 0: spare map word %08h after a refused WRITE_SPARE", word));
    abort_and_resume();

    // the wait has ended, so the write is taken
    sys_access(SYS_WRITE_SPARE, 0, 0, 32'h5, rsp_error, word);
    check(!rsp_error, "WRITE_SPARE to wrapper 0 refused after the program ended");
    sys_ok(SYS_READ_SPARE, 0, 0, 32'd0, word);
    check(word == 32'h5, $sformatf("wrapper 0: spare map word %08h after WRITE_SPARE", word));
  endtask

  // ---------------------------------------------------------------------------
  // Driver test, built only with the C driver of its own file list
  // ---------------------------------------------------------------------------
`ifdef ZMB_DRIVER_TEST
  `include "tb_dedicated_driver.svh"
`endif

  // ---------------------------------------------------------------------------
  // Test: random RAM programs under traffic and a link reset
  // ---------------------------------------------------------------------------
  // The programs test sectors 0 to 2 of every macro. Sector 3 is not spare and
  // takes the functional reads, so every read to it is served and preempts the
  // test, and its reads are told apart from test reads at the pins.
  localparam int RANGE_SECTORS = SECTORS - 1;
  localparam int RANGE_WORDS = RANGE_SECTORS * SECTOR_WORDS;
  localparam bit [31:0] ILLEGAL_WORD = 32'hF000_0000;

  typedef enum int {
    STATE_UNKNOWN,
    STATE_ERASED,
    STATE_DATA
  } content_state_e;

  // Prediction of one run, for one placement of the link reset
  pin_op_t   plan_ops      [N_MACROS] [$];
  int        plan_fails    [N_MACROS];
  int        plan_programs [N_MACROS];
  bit        plan_error    [N_MACROS];
  bit        plan_ran      [N_MACROS];
  element_t  plan_last     [N_MACROS];
  end_code_e plan_code     [N_MACROS];
  bit        plan_fail;
  int        plan_runs;
  string     plan_trace    [$];
  int        plan_codes    [16];
  int        plan_branches [2];
  bit        plan_illegal;

  // Seen at the end of a run
  zmb_flash_op seen_ops      [N_MACROS] [$];
  bit   [31:0] seen_status   [N_MACROS];
  bit   [31:0] seen_overflow [N_MACROS];
  bit   [31:0] seen_element  [N_MACROS];
  bit   [31:0] seen_err_addr [N_MACROS];
  bit   [31:0] seen_hist     [N_MACROS] [2];
  bit   [31:0] seen_system;
  bit          seen_done;
  bit          seen_fail_pin;

  function automatic bit traffic_read(zmb_flash_op op);
    return op.kind == FLASH_READ && op.margin == MARGIN_NORMAL &&
        int'(op.addr) >> OFFSET_BITS == SECTORS - 1;
  endfunction

  function automatic element_t draw_program_element(int elem_id);
    element_t e;
    int count;
    int pick = $urandom_range(99);
    e             = '0;
    e.down        = 1'($urandom_range(1));
    e.count_mode  = count_mode_e'($urandom_range(2));
    e.column_fast = 1'($urandom_range(1));
    e.background  = 4'($urandom_range(7));
    e.invert      = 1'($urandom_range(1));
    e.elem_id     = 8'(elem_id);

    // Unused op fields carry any code, reserved ones included
    for (int j = 0; j < 4; j++) e.op[j] = 3'($urandom_range(7));
    if (pick < 20) begin
      e.op_count_m1 = 0;
      e.op[0]       = OP_ERASE;
    end else if (pick < 24) begin
      e.op_count_m1 = 0;
      e.op[0]       = OP_ERASE;
      e.mass_erase  = 1'b1;
    end else if (pick < 48) begin
      case ($urandom_range(3))
        0: begin
          e.op_count_m1 = 0;
          e.op[0]       = OP_PROGRAM;
        end
        1: begin
          e.op_count_m1 = 1;
          e.op[0]       = OP_READ1;
          e.op[1]       = OP_PROGRAM;
        end
        2: begin
          e.op_count_m1 = 2;
          e.op[0]       = OP_READ1;
          e.op[1]       = OP_PROGRAM;
          e.op[2]       = OP_READ0;
        end
        default: begin
          e.op_count_m1 = 1;
          e.op[0]       = OP_PROGRAM;
          e.op[1]       = OP_READ0;
        end
      endcase
    end else if (pick < 80) begin
      count         = $urandom_range(4, 1);
      e.op_count_m1 = 2'(count - 1);
      for (int j = 0; j < count; j++) e.op[j] = ($urandom_range(3) == 0) ? OP_READ1 : OP_READ0;
    end else if (pick < 86) begin
      count         = $urandom_range(4, 1);
      e.op_count_m1 = 2'(count - 1);
      for (int j = 0; j < count; j++) e.op[j] = 3'($urandom_range(2));
    end else if (pick < 91) begin
      count         = $urandom_range(4, 1);
      e.op_count_m1 = 2'(count - 1);
      for (int j = 0; j < count; j++) e.op[j] = 3'($urandom_range(2));
      if ($urandom_range(1)) e.op[$urandom_range(count - 1)] = 3'($urandom_range(7, 4));
      else e.count_mode = COUNT_RESERVED;
    end else if (pick < 95) begin
      e.op_count_m1 = 2'($urandom_range(3, 1));
      for (int j = 0; j <= int'(e.op_count_m1); j++) e.op[j] = 3'($urandom_range(1));
      e.op[$urandom_range(int'(e.op_count_m1))] = OP_ERASE;
    end else begin
      e.op_count_m1 = 0;
      e.op[0]       = OP_READ0;
      e.background  = 4'($urandom_range(15, 8));
    end
    return e;
  endfunction

  // Forward jumps and counted loops only, so every program ends
  function automatic void draw_program(ref bit [31:0] words[$]);
    int elem_id = 16;
    words.delete();
    config_words(words, 'hF, 1'b0, RANGE_SECTORS, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, draw_program_element(elem_id++));
    while (words.size() < PROGRAM_WORDS - 6) begin
      int pick = $urandom_range(99);
      int at;
      if (pick < 14) begin
        words.push_back(ins_select($urandom_range(15, 1)));
      end else if (pick < 58) begin
        add_element(words, draw_program_element(elem_id++));
      end else if (pick < 70) begin
        words.push_back(ins_load_count($urandom_range(2)));
        at = words.size();
        add_element(words, draw_program_element(elem_id++));
        words.push_back(ins_loop(at));
      end else if (pick < 86) begin
        at = words.size();
        words.push_back(32'd0);
        if ($urandom_range(1)) words.push_back(ins_select($urandom_range(15, 1)));
        add_element(words, draw_program_element(elem_id++));
        words[at] = ins_branch_fail(words.size());
      end else begin
        at = words.size();
        words.push_back(32'd0);
        if ($urandom_range(1)) words.push_back(ILLEGAL_WORD);
        else add_element(words, draw_program_element(elem_id++));
        words[at] = ins_jump(words.size());
      end
    end
    words.push_back(($urandom_range(9) == 0) ? ILLEGAL_WORD : ins_end());
  endfunction

  // Refusal of an element on the range of the programs, from the table of
  // refusals and the content rules
  function automatic end_code_e program_refusal(element_t e, content_state_e state, data_t stored);
    int   count = int'(e.op_count_m1) + 1;
    bit   erases = 1'b0;
    bit   writes = 1'b0;
    data_t word = pattern(int'(e.background), e.invert);
    for (int j = 0; j < count; j++) if (e.op[j] > OP_ERASE) return END_RESERVED_OP;
    if (e.count_mode == COUNT_RESERVED) return END_RESERVED_OP;
    for (int j = 0; j < count; j++) begin
      erases |= e.op[j] == OP_ERASE;
      writes |= e.op[j] == OP_PROGRAM;
    end
    if (erases && count > 1) return END_ERASE_MIXED;
    if (e.background > 7) return END_BACKGROUND_RANGE;
    if (erases && e.mass_erase) return END_NOT_SPARE;
    for (int j = 0; j < count; j++) begin
      if (e.op[j] == OP_ERASE) state = STATE_ERASED;
      if (e.op[j] == OP_PROGRAM) begin
        if (state == STATE_UNKNOWN) return END_ZERO_TO_ONE;
        if (state == STATE_DATA && (word & ~stored) != '0) return END_ZERO_TO_ONE;
        state  = STATE_DATA;
        stored = word;
      end
    end
    return END_OK;
  endfunction

  // Runs the program as the controller should. The link-reset wrapper leaves
  // the selection before element run reset_run, or after taking part in it
  // with its error not seen (cut). Returns 0 for a program that does not end.
  function automatic bit plan_program(bit [31:0] words[$], int reset_wrapper, int reset_run,
                                      bit cut);
    content_state_e state       [N_MACROS];
    data_t          stored      [N_MACROS];
    data_t          cells_now   [N_MACROS];
    bit      [ 3:0] selected = '0;
    bit      [ 3:0] present = 4'hF;
    int             pc = 0;
    int             counter = 0;
    bit             last_error = 1'b0;

    plan_fail     = 1'b0;
    plan_runs     = 0;
    plan_illegal  = 1'b0;
    plan_branches = '{0, 0};
    plan_trace.delete();
    foreach (plan_codes[i]) plan_codes[i] = 0;
    for (int w = 0; w < N_MACROS; w++) begin
      plan_ops[w].delete();
      plan_fails[w]    = 0;
      plan_programs[w] = 0;
      plan_error[w]    = 1'b0;
      plan_ran[w]      = 1'b0;
      plan_last[w]     = '0;
      plan_code[w]     = END_OK;
      state[w]         = STATE_UNKNOWN;
      stored[w]        = '0;
      cells_now[w]     = ALL_ONES;
    end

    for (int step = 0; step < 4096; step++) begin
      bit [31:0] word = (pc < words.size()) ? words[pc] : 32'd0;
      case (word[31:28])
        OPC_END: begin
          if (reset_wrapper >= 0) plan_fail = 1'b1;
          return 1'b1;
        end
        OPC_SELECT: begin
          selected = word[3:0] & present;
          pc++;
        end
        OPC_WRITE_REG, OPC_LOAD_COUNT: begin
          if (word[31:28] == OPC_LOAD_COUNT) counter = int'(word[15:0]);
          pc++;
        end
        OPC_ELEMENT: begin
          element_t e = element_t'(words[pc+1]);
          if (reset_wrapper >= 0 && plan_runs == reset_run && !cut) begin
            present[reset_wrapper]  = 1'b0;
            selected[reset_wrapper] = 1'b0;
          end
          last_error = 1'b0;
          for (int w = 0; w < N_MACROS; w++) begin
            end_code_e code;
            bit error;
            if (!selected[w]) continue;
            code = program_refusal(e, state[w], stored[w]);
            error = code != END_OK;
            if (code == END_OK && e.op[0] == OP_ERASE) begin
              predict_element(e, 0, RANGE_SECTORS, plan_ops[w]);
              cells_now[w] = ALL_ONES;
              state[w]     = STATE_ERASED;
            end else if (code == END_OK) begin
              data_t word_d = pattern(int'(e.background), e.invert);
              data_t value = cells_now[w];
              int fails = 0;
              int programs = 0;
              predict_element(e, 0, RANGE_SECTORS, plan_ops[w]);
              for (int j = 0; j <= int'(e.op_count_m1); j++)
              case (e.op[j])
                OP_READ0: fails += value != word_d;
                OP_READ1: fails += value != ALL_ONES;
                default: begin
                  value = value & word_d;
                  programs++;
                  state[w]  = STATE_DATA;
                  stored[w] = word_d;
                end
              endcase
              cells_now[w] = value;
              plan_fails[w] += fails * RANGE_WORDS;
              plan_programs[w] += programs * RANGE_WORDS;
              error = fails != 0;
            end
            plan_codes[code]++;
            plan_ran[w]   = 1'b1;
            plan_last[w]  = e;
            plan_code[w]  = code;
            plan_error[w] = error;
            plan_fail |= error;
            if (!(reset_wrapper == w && plan_runs == reset_run && cut)) last_error |= error;
          end
          plan_trace.push_back($sformatf("pc %0d element %08h on %b", pc, 32'(e), selected));
          if (reset_wrapper >= 0 && plan_runs == reset_run && cut) begin
            present[reset_wrapper]  = 1'b0;
            selected[reset_wrapper] = 1'b0;
          end
          plan_runs++;
          pc += 2;
        end
        OPC_LOOP: begin
          if (counter != 0) begin
            counter--;
            pc = int'(word[5:0]);
          end else pc++;
        end
        OPC_JUMP: pc = int'(word[5:0]);
        OPC_BRANCH_FAIL: begin
          plan_branches[last_error]++;
          pc = last_error ? int'(word[5:0]) : pc + 1;
        end
        default: begin
          plan_fail    = 1'b1;
          plan_illegal = 1'b1;
          return 1'b1;
        end
      endcase
    end
    return 1'b0;
  endfunction

  // Test ops of one macro at the pins, functional reads left out
  function automatic void collect_test_ops(int macro, int first);
    seen_ops[macro].delete();
    for (int i = first; i < cells[macro].op_log.size(); i++)
      if (!traffic_read(cells[macro].op_log[i])) seen_ops[macro].push_back(cells[macro].op_log[i]);
  endfunction

  function automatic bit same_op(zmb_flash_op op, pin_op_t expected);
    bit same = op.kind == expected.kind && op.addr == expected.addr;
    if (op.kind == FLASH_READ) same &= op.margin == expected.margin;
    if (op.kind == FLASH_PROGRAM) same &= op.data == expected.data;
    return same;
  endfunction

  // Agreement of what was seen with the plan. A reset wrapper may stop early,
  // and its aborted pulse is left out.
  function automatic bit plan_agrees(int reset_wrapper, bit report);
    bit agree = 1'b1;
    bit [31:0] expected_status;
    bit [15:0] error_lines = '0;
    for (int w = 0; w < N_MACROS; w++) begin
      zmb_flash_op kept[$];
      int logged = (plan_fails[w] > 16) ? 16 : plan_fails[w];
      int counted = plan_fails[w] - logged;
      for (int i = 0; i < seen_ops[w].size(); i++)
        if (!(w == reset_wrapper && seen_ops[w][i].aborted)) kept.push_back(seen_ops[w][i]);
      if ((w == reset_wrapper) ? kept.size() > plan_ops[w].size() : kept.size() != plan_ops[w].size()) begin
        agree = 1'b0;
        if (report) error($sformatf("macro %0d: %0d test ops at the pins, %0d predicted", w,
                                    kept.size(), plan_ops[w].size()));
      end
      foreach (kept[i]) begin
        if (i >= plan_ops[w].size()) break;
        if (!same_op(kept[i], plan_ops[w][i])) begin
          agree = 1'b0;
          if (report)
            error($sformatf("macro %0d op %0d: %s, predicted %s at %05h margin %0d data %018h",
                            w, i, kept[i].to_string(), kind_name(plan_ops[w][i].kind),
                            plan_ops[w][i].addr, plan_ops[w][i].margin, plan_ops[w][i].data));
          break;
        end
      end
      if (w == reset_wrapper) continue;

      // Registers of a wrapper that ran to the end
      error_lines[w] = plan_error[w];
      expected_status = 32'(logged) << STATUS_LOG_COUNT;
      if (plan_ran[w]) begin
        expected_status[STATUS_FINISH] = 1'b1;
        expected_status[STATUS_ERROR]  = plan_error[w];
        expected_status[STATUS_END_CODE+:4] = plan_code[w];
      end
      if (seen_status[w][16:0] !== expected_status[16:0] ||
          seen_overflow[w] !== 32'(counted) ||
          (plan_ran[w] && seen_element[w] !== 32'(plan_last[w])) ||
          seen_err_addr[w][31] !== (plan_fails[w] != 0) ||
          seen_hist[w][0] !== 0 || seen_hist[w][1] !== 32'(plan_programs[w])) begin
        agree = 1'b0;
        if (report)
          error($sformatf(
                "wrapper %0d: STATUS %08h OVERFLOW %0d ELEMENT %08h ERR_ADDR %08h HIST0 %0d HIST1 %0d, predicted STATUS %08h OVERFLOW %0d ELEMENT %08h %0d fails HIST1 %0d",
                w, seen_status[w], seen_overflow[w], seen_element[w], seen_err_addr[w],
                seen_hist[w][0], seen_hist[w][1], expected_status, counted, 32'(plan_last[w]),
                plan_fails[w], plan_programs[w]));
      end
    end

    if (!seen_done || seen_fail_pin !== plan_fail || !seen_system[SYS_DONE] ||
        seen_system[SYS_BUSY] || seen_system[SYS_HALTED] || seen_system[SYS_FAIL] !== plan_fail ||
        seen_system[SYS_INCOMPLETE+:4] !== ((reset_wrapper >= 0) ? 4'(1 << reset_wrapper) : 4'd0) ||
        seen_system[SYS_ERROR_SET+:4] !== error_lines[3:0]) begin
      agree = 1'b0;
      if (report)
        error($sformatf("system STATUS %08h, o_done %b, o_fail %b; predicted fail %b, error lines %b",
                        seen_system, seen_done, seen_fail_pin, plan_fail, error_lines[3:0]));
    end
    return agree;
  endfunction

  // Functional reads of sector 3, with writes and words past the macro
  task automatic sector_traffic(int idle_max);
    while (traffic_on) begin
      int pick = $urandom_range(99);
      int macro = $urandom_range(N_MACROS - 1);
      int idle = $urandom_range(idle_max);
      bit okay;
      bit [71:0] data;
      int latency;
      bit locked_window;
      repeat (idle) @(negedge clk);
      if (pick < 94) begin
        ahb_checked_read(macro, addr_t'(((SECTORS - 1) << OFFSET_BITS) | $urandom_range(SECTOR_WORDS - 1)),
                         idle == 0);
      end else begin
        bit [16:0] word = (pick < 97) ? 17'($urandom_range(WORDS - 1)) : 17'(WORDS + $urandom_range(WORDS - 1));
        ahb_transfer({10'd0, 2'(macro), word, 3'd0}, pick < 97, 1'b0, okay, data, latency, locked_window);
        check(!okay, $sformatf("AHB %s to word %05h of macro %0d: OKAY where ERROR is due",
                               (pick < 97) ? "write" : "read", word, macro));
        if (!okay) ahb_errors++;
      end
    end
  endtask

  task automatic run_random_program(int index);
    bit       [31:0] words  [$];
    bit       [31:0] word;
    int              first  [N_MACROS];
    int              reset_wrapper = -1;
    int              reset_delay = 0;
    bit              reset_after_done = 1'b0;
    bit              agreed = 1'b0;
    longint unsigned start;

    prepare(1'b0);
    for (int m = 0; m < N_MACROS; m++) begin
      write_spare(m, 64'((1 << RANGE_SECTORS) - 1));
      for (int w = 0; w < SECTOR_WORDS; w++)
        cells[m].load_word(addr_t'(((SECTORS - 1) << OFFSET_BITS) | w),
                           {$urandom(), $urandom(), $urandom()});
      first[m] = cells[m].op_log.size();
    end
    draw_program(words);
    load_program(words);
    if ($urandom_range(3) != 0) begin
      reset_wrapper = $urandom_range(N_MACROS - 1);
      reset_delay   = $urandom_range(12_000);
    end
    void'(plan_program(words, -1, 0, 1'b0));
    $display("program %0d: %0d words, %0d element runs, link reset of wrapper %0d after %0d cycles",
             index, words.size(), plan_runs, reset_wrapper, reset_delay);
    foreach (words[i]) $display("  %2d: %08h", i, words[i]);

    traffic_on = 1'b1;
    fork
      sector_traffic($urandom_range(40, 2));
    join_none
    sys_command(SYS_START, 0, 1, 32'd0);
    start = cycle;
    if (reset_wrapper >= 0) begin
      while (cycle < start + reset_delay && done !== 1'b1) @(negedge clk);
      reset_after_done = done === 1'b1;
      sys_command(SYS_LINK_RESET, reset_wrapper, 0, 32'd0);
      $display("  link reset of wrapper %0d at cycle %0d%s", reset_wrapper, cycle,
               reset_after_done ? ", program already done" : "");
    end
    wait_done_or_halted(2_000_000);
    traffic_on = 1'b0;
    wait fork;
    $display("  done after %0d cycles", cycle - start);

    // What the run left
    seen_done     = done === 1'b1;
    seen_fail_pin = fail === 1'b1;
    sys_status(seen_system);
    foreach (cells[m]) begin
      cells[m].close_pending();
      collect_test_ops(m, first[m]);
      wrapper_read(m, REG_STATUS, seen_status[m]);
      wrapper_read(m, REG_OVERFLOW, seen_overflow[m]);
      wrapper_read(m, REG_ELEMENT, seen_element[m]);
      wrapper_read(m, REG_ERR_ADDR, seen_err_addr[m]);
      wrapper_read(m, reg_addr_t'(REG_HIST_BASE + 0), seen_hist[m][0]);
      wrapper_read(m, reg_addr_t'(REG_HIST_BASE + 1), seen_hist[m][1]);
      if (m != reset_wrapper)
        for (int i = 0; i < seen_ops[m].size(); i++)
          if (seen_ops[m][i].kind == FLASH_PROGRAM)
            check(seen_ops[m][i].pulse_cycles == PROG_WIDTH && !seen_ops[m][i].aborted, $sformatf(
                  "program %0d: %s", index, seen_ops[m][i].to_string()));
    end

    // The link reset falls somewhere in the run, so every placement is tried
    if (reset_wrapper < 0) agreed = plan_program(words, -1, 0, 1'b0) && plan_agrees(-1, 1'b0);
    else if (reset_after_done) agreed = plan_program(words, reset_wrapper, 1 << 20, 1'b0) &&
        plan_agrees(reset_wrapper, 1'b0);
    else
      for (int run = 0; run <= 256 && !agreed; run++)
        for (int cut = 0; cut < 2 && !agreed; cut++)
          if (plan_program(words, reset_wrapper, run, 1'(cut)) && run <= plan_runs)
            agreed = plan_agrees(reset_wrapper, 1'b0);
    checks++;
    if (!agreed) begin
      error($sformatf("program %0d: no run of the program agrees with the pins and registers",
                      index));
      void'(plan_program(words, reset_wrapper, (reset_wrapper < 0) ? 0 : 1 << 20, 1'b0));
      foreach (plan_trace[i]) $display("  plan: %s", plan_trace[i]);
      void'(plan_agrees(reset_wrapper, 1'b1));
    end else begin
      $display("  %0d element runs agree with the pins and registers", plan_runs);
      $display("  end codes 0..7: %0d %0d %0d %0d %0d %0d %0d %0d, branches taken %0d, not taken %0d%s",
               plan_codes[0], plan_codes[1], plan_codes[2], plan_codes[3], plan_codes[4],
               plan_codes[5], plan_codes[6], plan_codes[7], plan_branches[1], plan_branches[0],
               plan_illegal ? ", ended on an illegal word" : "");
    end

    // The reset wrapper takes no further test op
    if (reset_wrapper >= 0) begin
      wrapper_read(reset_wrapper, REG_STATUS, word);
      check(word[STATUS_BUSY] == 1'b0 && word[STATUS_HALTED] == 1'b0, $sformatf(
            "reset wrapper %0d STATUS %08h at the end", reset_wrapper, word));
    end
  endtask

  task automatic test_random_program();
    int programs = 6;
    void'($value$plusargs("PROGRAMS=%d", programs));
    cycle_limit = cycle + longint'(programs) * 3_000_000;
    for (int n = 0; n < programs && errors == 0; n++) run_random_program(n);
    $display("AHB reads %0d, ERROR responses %0d, %0d served to macros under test", ahb_reads,
             ahb_errors, ahb_served_locked);
    check(worst_latency <= L_IDLE + 4, $sformatf(
          "functional read latency %0d over L_idle + 4", worst_latency));
    $display("TARGET dedicated_read_latency worst=%0d l_idle=%0d limit=%0d %s", worst_latency,
             L_IDLE, L_IDLE + 4, (worst_latency <= L_IDLE + 4) ? "PASS" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------
  // Test: halts with continue or abort at random points under traffic
  // ---------------------------------------------------------------------------
  // Each program runs twice with the same stuck cells and the same continue or
  // abort for every halt of a wrapper: once quiet with the answer at once, and
  // once under functional traffic with drawn delays and system commands while
  // halted. The test ops, halts and results of each wrapper must be the same.
  // A halt is answered with continue, abort, or a link reset of the wrapper.
  int    halt_answer [N_MACROS] [32];
  bit    halt_aborted[N_MACROS];
  string halt_trace  [N_MACROS] [$];
  int    halt_count  [N_MACROS];

  function automatic string op_text(zmb_flash_op op);
    if (op.kind == FLASH_READ)
      return $sformatf("read %05h margin %0d data %018h", op.addr, op.margin, op.data);
    return $sformatf("%s %05h data %018h pulse %0d%s", kind_name(op.kind), op.addr,
                     (op.kind == FLASH_PROGRAM || op.kind == FLASH_SOFT_PROGRAM) ? op.data : '0,
                     op.pulse_cycles, op.aborted ? " aborted" : "");
  endfunction

  // A halted wrapper: its fail, then the drawn answer
  task automatic answer_halt(int wrapper, bit busy);
    bit [31:0] word;
    bit [31:0] data [3];
    zmb_sys_item item;
    int k = halt_count[wrapper]++;
    if (busy) begin
      item                     = new(N_MACROS);
      item.wrapper_read_weight = 2;
      item.load_ram_weight     = 1;
      item.gap_max             = 30;
      sys_random(item, $urandom_range(4), 1'b0, 1'b1);
      repeat ($urandom_range(300)) @(negedge clk);
    end
    wrapper_read(wrapper, REG_STATUS, word);
    check(word[STATUS_HALTED] && word[STATUS_BUSY] && !word[STATUS_FINISH], $sformatf(
          "wrapper %0d halt %0d: STATUS %08h", wrapper, k, word));
    halt_trace[wrapper].push_back($sformatf("halt %0d STATUS %08h", k, word));
    wrapper_read(wrapper, REG_ERR_ADDR, word);
    for (int i = 0; i < 3; i++) wrapper_read(wrapper, reg_addr_t'(REG_ERR_DATA0 + i), data[i]);
    halt_trace[wrapper].push_back($sformatf("halt %0d ERR %08h %08h %08h %08h", k, word, data[2],
                                            data[1], data[0]));
    halt_aborted[wrapper] |= halt_answer[wrapper][k%32] != 0;
    if (busy && halt_answer[wrapper][k%32] != 0)
      $display("  wrapper %0d halt %0d answered with %s", wrapper, k,
               (halt_answer[wrapper][k%32] == 1) ? "abort" : "a link reset");
    case (halt_answer[wrapper][k%32])
      0:       wrapper_control(wrapper, 1 << CONTROL_CONTINUE);
      1:       wrapper_control(wrapper, 1 << CONTROL_ABORT);
      default: sys_command(SYS_LINK_RESET, wrapper, 0, 32'd0);
    endcase
  endtask

  task automatic run_halt_program(bit [31:0] words[$], bit busy, int first[N_MACROS]);
    bit [31:0] status;
    foreach (halt_count[m]) begin
      halt_count[m]   = 0;
      halt_aborted[m] = 1'b0;
      halt_trace[m].delete();
    end
    load_program(words);
    if (busy) begin
      traffic_on = 1'b1;
      fork
        sector_traffic($urandom_range(30, 2));
      join_none
    end
    sys_command(SYS_START, 0, 1, 32'd0);
    for (int rounds = 0; rounds < 200; rounds++) begin
      wait_done_or_halted(1_000_000);
      if (done === 1'b1 || halted !== 1'b1) break;
      sys_status(status);
      for (int m = 0; m < N_MACROS; m++)
        if (status[SYS_HALTED_SET+m]) answer_halt(m, busy);
      if (busy) repeat ($urandom_range(20)) @(negedge clk);
      sys_command(SYS_RESUME, 0, 0, 32'd0);
    end
    check(done === 1'b1, "halting program did not end done");
    if (busy) begin
      traffic_on = 1'b0;
      wait fork;
    end

    // Results of every wrapper, log records popped in order
    sys_status(status);
    halt_trace[0].push_back($sformatf("system STATUS %08h o_fail %b", status, fail));
    for (int m = 0; m < N_MACROS; m++) begin
      bit [31:0] word;
      int count;
      bit failed_sweep_word = 1'b0;
      bit after_program = 1'b0;
      cells[m].close_pending();
      for (int i = first[m]; i < cells[m].op_log.size(); i++) begin
        zmb_flash_op op = cells[m].op_log[i];
        bit sweep = op.kind == FLASH_READ && op.margin >= MARGIN_ERASE_VERIFY;
        if (traffic_read(op)) continue;

        // The sweep read issued behind a failing word is dropped, and a
        // preempt can hold it off, so it is left out of the comparison
        if (failed_sweep_word && sweep) begin
          failed_sweep_word = 1'b0;
          continue;
        end
        failed_sweep_word = sweep && op.data != ALL_ONES && !after_program;
        after_program = op.kind == FLASH_PROGRAM || op.kind == FLASH_SOFT_PROGRAM;
        halt_trace[m].push_back(op_text(op));
      end
      wrapper_read(m, REG_STATUS, word);
      halt_trace[m].push_back($sformatf("STATUS %08h", word));
      count = int'(word[STATUS_LOG_COUNT+:5]);
      wrapper_read(m, REG_OVERFLOW, word);
      halt_trace[m].push_back($sformatf("OVERFLOW %08h", word));
      for (int h = 0; h < 16; h++) begin
        wrapper_read(m, reg_addr_t'(REG_HIST_BASE + h), word);
        if (word != 0) halt_trace[m].push_back($sformatf("HIST%0d %0d", h, word));
      end
      for (int r = 0; r < count; r++) begin
        string text = "record";
        for (int i = 0; i < 7; i++) begin
          wrapper_read(m, reg_addr_t'(REG_LOG_ADDR + i), word);
          text = {text, $sformatf(" %08h", word)};
        end
        halt_trace[m].push_back(text);
        wrapper_control(m, 1 << CONTROL_LOG_POP);
      end
    end
  endtask

  task automatic test_random_halt();
    int rounds = 3;
    void'($value$plusargs("ROUNDS=%d", rounds));
    cycle_limit = cycle + longint'(rounds) * 6_000_000;

    for (int n = 0; n < rounds && errors == 0; n++) begin
      bit       [31:0] words  [$];
      addr_t           victims [N_MACROS] [$];
      zmb_flash_fault  faults  [$];
      int              owners  [$];
      string           quiet   [N_MACROS] [$];
      int              first   [N_MACROS];
      bit       [71:0] sector3 [N_MACROS] [SECTOR_WORDS];
      element_t        march   [$];
      int              background = $urandom_range(7);
      bit              invert = 1'($urandom_range(1));

      // March of the round and its stuck cells
      march.push_back(erase_element(1'b0, 8'h40));
      march.push_back(element(1'($urandom_range(1)), 2, OP_READ1, OP_PROGRAM, 3'd0, background,
                              invert, count_mode_e'($urandom_range(2)), 1'($urandom_range(1)),
                              1'b0, 8'h41));
      march.push_back(element(1'($urandom_range(1)), 2, OP_READ0, OP_READ0, 3'd0, background,
                              invert, count_mode_e'($urandom_range(2)), 1'($urandom_range(1)),
                              1'b0, 8'h42));
      march.push_back(erase_element(1'b0, 8'h43));
      march.push_back(element(1'($urandom_range(1)), 1, OP_READ1, 3'd0, 3'd0, 0, 1'b0,
                              count_mode_e'($urandom_range(2)), 1'($urandom_range(1)), 1'b0,
                              8'h44));
      config_words(words, 'hF, 1'b1, RANGE_SECTORS, PROG_WIDTH, ERASE_WIDTH);
      foreach (march[i]) add_element(words, march[i]);
      words.push_back(ins_end());
      for (int m = 0; m < N_MACROS; m++) begin
        for (int k = 0; k < 32; k++) begin
          int pick = $urandom_range(19);
          halt_answer[m][k] = (pick < 14) ? 0 : (pick < 18) ? 1 : 2;
        end
        for (int w = 0; w < SECTOR_WORDS; w++) sector3[m][w] = {$urandom(), $urandom(), $urandom()};
        repeat ($urandom_range(2)) begin
          zmb_flash_fault fault = new(FAULT_SA);
          fault.victim_addr = addr_t'($urandom_range(RANGE_WORDS - 1));
          fault.victim_bit  = $urandom_range(71);
          fault.stuck_value = 1'($urandom_range(1));
          faults.push_back(fault);
          owners.push_back(m);
          victims[m].push_back(fault.victim_addr);
        end
      end
      $display("round %0d: %0d stuck cells, background %0d invert %b", n, faults.size(), background,
               invert);
      foreach (faults[i]) $display("  macro %0d: %s", owners[i], faults[i].to_string());

      // Quiet run, then the busy run
      for (int busy = 0; busy < 2; busy++) begin
        prepare(1'b0);
        for (int m = 0; m < N_MACROS; m++) begin
          write_spare(m, 64'((1 << RANGE_SECTORS) - 1));
          for (int w = 0; w < SECTOR_WORDS; w++)
            cells[m].load_word(addr_t'(((SECTORS - 1) << OFFSET_BITS) | w), sector3[m][w]);
          first[m] = cells[m].op_log.size();
        end
        foreach (faults[i]) cells[owners[i]].add_fault(faults[i]);
        run_halt_program(words, 1'(busy), first);
        if (!busy) foreach (quiet[m]) quiet[m] = halt_trace[m];
      end

      // Same ops and results with and without traffic
      for (int m = 0; m < N_MACROS; m++) begin
        int halts = 0;
        check(halt_trace[m].size() == quiet[m].size(), $sformatf(
              "round %0d wrapper %0d: %0d trace lines under traffic, %0d quiet", n, m,
              halt_trace[m].size(), quiet[m].size()));
        for (int i = 0; i < quiet[m].size(); i++) begin
          if (i >= halt_trace[m].size()) break;
          checks++;
          if (halt_trace[m][i] != quiet[m][i]) begin
            error($sformatf("round %0d wrapper %0d line %0d: '%s' under traffic, '%s' quiet", n,
                            m, i, halt_trace[m][i], quiet[m][i]));
            break;
          end
        end
        for (int i = 0; i < quiet[m].size(); i++) halts += quiet[m][i].substr(0, 3) == "halt";
        $display("  wrapper %0d: %0d trace lines, %0d halt lines", m, quiet[m].size(), halts);
      end

      // Only stuck cells fail, and a wrapper without one runs the March as predicted
      for (int m = 0; m < N_MACROS; m++) begin
        bit [31:0] word;
        if (victims[m].size() == 0) begin
          pin_op_t expected[$];
          foreach (march[i]) predict_element(march[i], 0, RANGE_SECTORS, expected);
          check_ops_filtered(m, first[m], expected);
          wrapper_read(m, REG_OVERFLOW, word);
          check(word == 0, $sformatf("fault-free wrapper %0d OVERFLOW %08h", m, word));
        end
        if (halt_aborted[m]) continue;
        for (int i = 0; i < halt_trace[m].size(); i++) begin
          string line = halt_trace[m][i];
          addr_t addr;
          if (line.substr(0, 5) == "record") begin
            addr = addr_t'(line.substr(7, 14).atohex());
            check(addr inside {victims[m]}, $sformatf("wrapper %0d: %s names a healthy word", m,
                                                      line));
          end
        end
      end
    end
    $display("AHB reads %0d, ERROR responses %0d, %0d served to macros under test", ahb_reads,
             ahb_errors, ahb_served_locked);
    check(worst_latency <= L_IDLE + 4, $sformatf(
          "functional read latency %0d over L_idle + 4", worst_latency));
  endtask

  task automatic check_ops_filtered(int macro, int first, pin_op_t expected[$]);
    zmb_flash_op ops[$];
    collect_test_ops(macro, first);
    ops = seen_ops[macro];
    check(ops.size() == expected.size(), $sformatf("macro %0d: %0d test ops, %0d predicted", macro,
                                                   ops.size(), expected.size()));
    foreach (ops[i]) begin
      if (i >= expected.size()) break;
      checks++;
      if (!same_op(ops[i], expected[i])) begin
        error($sformatf("macro %0d op %0d: %s, predicted %s at %05h", macro, i, ops[i].to_string(),
                        kind_name(expected[i].kind), expected[i].addr));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: START of the ROM program from the halted state
  // ---------------------------------------------------------------------------
  // A RAM program in halt mode halts on wrapper 2 while the other wrappers are
  // still in its second element, or with +IDLE once they have finished it. The
  // ROM program started from there sets continue mode on every present wrapper
  // and erases before its first read, so the healthy macros 0, 1 and 3 neither
  // halt nor log a fail. Wrapper 2 stays locked and in halt mode, and each of
  // its halts is answered with abort.
  task automatic test_start_from_halted();
    bit [31:0] words[$];
    bit [31:0] word;
    bit [31:0] status;
    int        resumes = 0;
    bit        idle = $test$plusargs("IDLE");

    cycle_limit = cycle + 4_000_000;
    prepare(1'b0);
    config_words(words, 'hF, 1'b1, SECTORS, PROG_WIDTH, ERASE_WIDTH);
    add_element(words, erase_element(1'b0, 5));
    add_element(words, element(1'b0, 3, OP_READ1, OP_PROGRAM, OP_READ0, 1, 1'b0, COUNT_BINARY,
                               1'b0, 1'b0, 6));
    words.push_back(ins_end());
    load_program(words);
    sys_command(SYS_START, 0, 1, 32'd0);

    // Word 4 of macro 2 reads programmed once the erase element is over
    while (flash_prog[2] !== 1'b1) @(posedge clk);
    cells[2].load_word(addr_t'(4), '0);
    wait_done_or_halted(200_000);
    sys_status(status);
    check(halted === 1'b1 && status[SYS_HALTED_SET+:4] == 4'b0100, $sformatf(
          "RAM program: system STATUS %08h, expected a halt of wrapper 2", status));
    for (int m = 0; m < N_MACROS; m++) begin
      wrapper_read(m, REG_STATUS, word);
      $display("wrapper %0d STATUS %08h at the halt", m, word);
    end

    if (idle)
      for (int m = 0; m < N_MACROS; m++)
        if (m != 2) begin
          do wrapper_read(m, REG_STATUS, word); while (!word[STATUS_FINISH]);
        end

    // START is refused while a wrapper is locked, the halted one included
    sys_refused(SYS_START, 0, 0, 32'd0, "START of the ROM program with locked wrappers");
    sys_status(status);
    check(halted === 1'b1 && status[SYS_HALTED_SET+:4] == 4'b0100, $sformatf(
          "system STATUS %08h after the refused START", status));
    wrapper_read(2, REG_STATUS, word);
    check(word[STATUS_HALTED] && word[STATUS_LOG_COUNT+:5] == 1, $sformatf(
          "wrapper 2 STATUS %08h after the refused START", word));

    // Abort the halted wrapper, let the others end, then start from the halt
    wrapper_control(2, 1 << CONTROL_ABORT);
    for (int m = 0; m < N_MACROS; m++) begin
      do wrapper_read(m, REG_STATUS, word); while (!word[STATUS_FINISH]);
      check(!word[STATUS_BUSY] && !word[STATUS_HALTED], $sformatf(
            "wrapper %0d STATUS %08h before the START", m, word));
    end
    sys_command(SYS_START, 0, 0, 32'd0);
    $display("cycle %0d: ROM program started from the halted state", cycle);
    forever begin
      wait_done_or_halted(3_000_000);
      if (done === 1'b1 || halted !== 1'b1) break;
      sys_status(status);
      if (status[SYS_HALTED_SET+:4] & 4'b1011) begin
        error($sformatf("system STATUS %08h: a healthy wrapper halted in the ROM program", status));
        for (int m = 0; m < N_MACROS; m++) begin
          wrapper_read(m, REG_STATUS, word);
          $display("  wrapper %0d STATUS %08h", m, word);
          wrapper_read(m, REG_ERR_ADDR, word);
          $display("  wrapper %0d ERR_ADDR %08h", m, word);
        end
        return;
      end
      wrapper_control(2, 1 << CONTROL_ABORT);
      sys_command(SYS_RESUME, 0, 0, 32'd0);
      resumes++;
      check(resumes < 200, "wrapper 2 halted 200 times");
      if (resumes >= 200) return;
    end
    check(done === 1'b1, "ROM program started from the halted state did not end");
    $display("ROM program done after %0d aborts of wrapper 2", resumes);
    for (int m = 0; m < N_MACROS; m++) begin
      bit [31:0] overflow;
      if (m == 2) continue;
      wrapper_read(m, REG_STATUS, word);
      wrapper_read(m, REG_OVERFLOW, overflow);
      check(word[STATUS_LOG_COUNT+:5] == 0 && overflow[23:0] == 0 && !word[STATUS_ERROR],
            $sformatf("healthy wrapper %0d after the ROM program: STATUS %08h OVERFLOW %08h", m,
                      word, overflow));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test;

    errors            = 0;
    checks            = 0;
    sys_accepted      = 0;
    sys_responses     = 0;
    worst_latency     = 0;
    ahb_reads         = 0;
    ahb_errors        = 0;
    ahb_served_locked = 0;
    traffic_on        = 1'b0;
    cycle_limit       = 1_000_000;
    rst_n             = 1'b0;
    sys_valid         = 1'b0;
    sys_cmd           = '0;
    sys_wrapper       = '0;
    sys_addr          = '0;
    sys_wdata         = '0;
    hsel              = 1'b0;
    haddr             = '0;
    htrans            = 2'b00;
    hwrite            = 1'b0;
    probe_errors      = 0;
    foreach (spare[m]) spare[m] = '0;
    geometry     = new(N_MACROS, SECTOR_BITS, ROW_BITS, COL_BITS, T_ACC, WATCHDOG_LIMIT);
    traffic_mix  = new(geometry);
    traffic_item = new(geometry);
    #1;
    foreach (cells[m]) cells[m] = flash_macros[m];

    if (!$value$plusargs("TEST=%s", test)) test = "rom_faults";
    case (test)
      "rom_faults":        test_rom_faults();
      "ram_program":       test_ram_program();
      "halt_continue":     test_halt(1'b0);
      "halt_abort":        test_halt(1'b1);
      "refused_broadcast": test_refused_broadcast();
      "link_reset":        test_link_reset();
      "link_reset_parked": test_link_reset_parked();
      "link_reset_sweep":  test_link_reset_sweep();
      "reset_sweep":       test_reset_sweep();
      "stuck_busy":        test_stuck_busy();
      "spare_lock":        test_spare_lock();
      "ahb_traffic":       test_ahb_traffic();
      "system_port":       test_system_port();
      "refusal_classes":   test_refusal_classes();
      "reset_traffic":     test_reset_traffic();
      "halted_write":      test_halted_wrapper_write();
      "unlock_select_data": test_unlock_between_select_and_data();
      "rom_after_running": test_rom_after_running_wrapper();
      "nominal_link_reset": test_nominal_link_reset_sweep();
      "nominal_commands":  test_nominal_commands();
      "spare_finished":    test_spare_finished_wrapper();
`ifdef ZMB_DRIVER_TEST
      "driver":            test_driver();
`endif
      "rom_nominal":       test_rom_nominal();
      "rom_nominal_locked": test_rom_nominal_locked();
      "random_program":    test_random_program();
      "random_halt":       test_random_halt();
      "start_from_halted": test_start_from_halted();
      default:             error($sformatf("unknown test %s", test));
    endcase

    repeat (4) @(negedge clk);
    check(sys_accepted == sys_responses, $sformatf(
          "%0d system commands accepted, %0d responses", sys_accepted, sys_responses));
    foreach (cells[m])
    check(cells[m].protocol_errors == 0, $sformatf(
          "macro %0d: %0d protocol violations", m, cells[m].protocol_errors));
    check(probe_errors == 0, $sformatf("%0d WIR lock violations", probe_errors));
    $display("WIR reads while locked: %0d", locked_element_reads);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Flash model arming
  // ---------------------------------------------------------------------------
  // The design may start from random state, so the models ignore their pins
  // until one clock edge has seen i_rst_n low. They are armed between edges to
  // avoid a race with the model's own clock process.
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
