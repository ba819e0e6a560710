// =============================================================================
// tb_shared_top.sv: shared variant top-level testbench and tests
// =============================================================================

module tb_shared_top #(
    parameter int T_ACC = 2
);

  import zmb_pkg::*;
  import zmb_stim_pkg::*;
  import zmb_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int N_MACROS = 2;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int T_HV = 2;
  localparam int WATCHDOG_LIMIT = 128;
  localparam int L_IDLE_NOMINAL = T_ACC + 1;

  // ---------------------------------------------------------------------------
  // Clock, reset, cycle count
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned cycle_limit;

  initial clk = 0;
  always #8 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Interfaces and DUT
  // ---------------------------------------------------------------------------
  zmb_apb_if apb_bus (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );
  zmb_ahb_if ahb_bus (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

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
  logic [N_MACROS-1:0]       model_busy;
  logic [N_MACROS-1:0]       busy_force;

  assign ahb_bus.hready = ahb_bus.hreadyout;

  // Cycle trace for debugging
  bit verbose;

  always @(posedge clk)
    if (verbose)
      $display(
          "cycle %0d rst_n=%b htrans=%b haddr=%08h hreadyout=%b hresp=%b | read=%b prog=%b",
          cycle,
          rst_n,
          ahb_bus.htrans,
          ahb_bus.haddr,
          ahb_bus.hreadyout,
          ahb_bus.hresp,
          flash_read,
          flash_prog,
          " erase=%b susp=%b busy=%b addr=%05h/%05h margin=%0d/%0d wdata=%05h/%05h",
          flash_erase,
          flash_suspend,
          flash_busy,
          flash_addr[0],
          flash_addr[1],
          flash_margin[0],
          flash_margin[1],
          flash_wdata[0][19:0],
          flash_wdata[1][19:0]
      );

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
      .i_psel            (apb_bus.psel),
      .i_penable         (apb_bus.penable),
      .i_pwrite          (apb_bus.pwrite),
      .i_paddr           (apb_bus.paddr),
      .i_pwdata          (apb_bus.pwdata),
      .i_pstrb           (apb_bus.pstrb),
      .i_pprot           (apb_bus.pprot),
      .o_prdata          (apb_bus.prdata),
      .o_pready          (apb_bus.pready),
      .o_pslverr         (apb_bus.pslverr),
      .o_irq             (apb_bus.irq),
      .i_hsel            (ahb_bus.hsel),
      .i_haddr           (ahb_bus.haddr),
      .i_htrans          (ahb_bus.htrans),
      .i_hwrite          (ahb_bus.hwrite),
      .i_hsize           (ahb_bus.hsize),
      .i_hburst          (ahb_bus.hburst),
      .i_hprot           (ahb_bus.hprot),
      .i_hwdata          (ahb_bus.hwdata),
      .i_hready          (ahb_bus.hready),
      .o_hreadyout       (ahb_bus.hreadyout),
      .o_hresp           (ahb_bus.hresp),
      .o_hrdata          (ahb_bus.hrdata),
      .o_hrdata_check    (ahb_bus.hrdata_check),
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
  // Flash macros and pin monitors
  // ---------------------------------------------------------------------------
  for (genvar m = 0; m < N_MACROS; m++) begin : g_macro
    zmb_flash_if pins (
        .clk  (clk),
        .rst_n(rst_n),
        .cycle(cycle)
    );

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
        .o_busy      (model_busy[m])
    );

    // The watchdog test holds busy high from the testbench
    assign flash_busy[m]   = model_busy[m] | busy_force[m];

    assign pins.addr       = flash_addr[m];
    assign pins.wdata      = flash_wdata[m];
    assign pins.read       = flash_read[m];
    assign pins.margin     = flash_margin[m];
    assign pins.prog       = flash_prog[m];
    assign pins.erase      = flash_erase[m];
    assign pins.erase_mass = flash_erase_mass[m];
    assign pins.suspend    = flash_suspend[m];
    assign pins.rdata      = flash_rdata[m];
    assign pins.busy       = flash_busy[m];
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  zmb_geometry      geometry;
  zmb_tb_env        env;
  zmb_flash_monitor monitor0;
  zmb_flash_monitor monitor1;

  function automatic zmb_flash_pkg::zmb_flash_array flash(int m);
    return zmb_flash_pkg::flash_macros[m];
  endfunction

  // Interrupt watch for the compare-to-error target
  logic irq_previous;

  always @(posedge clk) begin
    if (env != null && apb_bus.irq === 1'b1 && irq_previous !== 1'b1 && !env.irq_seen) begin
      env.irq_seen       = 1;
      env.irq_rise_cycle = cycle;
    end
    irq_previous <= apb_bus.irq;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Macro pins during reset
  // ---------------------------------------------------------------------------
  // Read, program and erase must be low after the first reset edge. Suspend,
  // address, write data and margin are held while busy and cleared after.
  logic [N_MACROS-1:0][16:0] held_addr;
  logic [N_MACROS-1:0][71:0] held_wdata;
  logic [N_MACROS-1:0][ 1:0] held_margin;
  logic [N_MACROS-1:0]       held_suspend;
  logic [N_MACROS-1:0]       held_busy;
  int                        quiet_cycles   [N_MACROS];
  logic                      previous_rst_n;

  function automatic void reset_pin_error(int m, string text);
    if (env != null) env.error($sformatf("macro %0d cycle %0d in reset: %s", m, cycle, text));
  endfunction

  always @(posedge clk) begin
    for (int m = 0; m < N_MACROS; m++) begin
      if (previous_rst_n === 1'b0) begin
        if (flash_read[m] !== 1'b0 || flash_prog[m] !== 1'b0 || flash_erase[m] !== 1'b0 ||
            flash_erase_mass[m] !== 1'b0)
          reset_pin_error(m, "read, program or erase high after the first reset edge");
        if (held_busy[m] === 1'b1 && (flash_addr[m] !== held_addr[m] ||
            flash_wdata[m] !== held_wdata[m] || flash_margin[m] !== held_margin[m]))
          reset_pin_error(m, "address, write data or margin changed after a busy cycle");
        if (held_busy[m] === 1'b1 && held_suspend[m] === 1'b1 && flash_suspend[m] !== 1'b1)
          reset_pin_error(m, "suspend lowered after a busy cycle");
        if (quiet_cycles[m] >= 2 && (flash_suspend[m] !== 1'b0 || flash_addr[m] !== '0 ||
            flash_wdata[m] !== '0 || flash_margin[m] !== '0))
          reset_pin_error(m, "suspend, address, write data or margin not cleared with busy low");
      end
      quiet_cycles[m] = (previous_rst_n === 1'b0 && rst_n === 1'b0 && flash_busy[m] === 1'b0) ?
          quiet_cycles[m] + 1 : 0;
      held_addr[m] = flash_addr[m];
      held_wdata[m] = flash_wdata[m];
      held_margin[m] = flash_margin[m];
      held_suspend[m] = flash_suspend[m];
      held_busy[m] = flash_busy[m];
    end
    previous_rst_n = rst_n;
  end

  // ---------------------------------------------------------------------------
  // Pin state of one macro per cycle, for the latency classes
  // ---------------------------------------------------------------------------
  // Bits: [0] read, [2:1] margin, [3] prog, [4] erase, [5] suspend, [6] busy
  bit       state_log_on;
  int       state_macro;
  bit [6:0] pin_state    [int unsigned];

  always @(posedge clk)
    if (state_log_on)
      pin_state[cycle] = {
        flash_busy[state_macro] === 1'b1,
        flash_suspend[state_macro] === 1'b1,
        flash_erase[state_macro] === 1'b1,
        flash_prog[state_macro] === 1'b1,
        flash_margin[state_macro],
        flash_read[state_macro] === 1'b1
      };

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit [16:0] word_address(int sector, int row, int column);
    return 17'((sector << (ROW_BITS + COL_BITS)) | (row << COL_BITS) | column);
  endfunction

  // Short pulses keep the tests fast (program 6, soft 3, erase 2 ticks of 3)
  task automatic set_fast_widths();
    env.cfg.prog_width     = 6;
    env.cfg.soft_width     = 3;
    env.cfg.erase_width    = 2;
    env.cfg.erase_prescale = 2;
    for (int m = 0; m < N_MACROS; m++)
      flash(m).set_widths(env.cfg.prog_cycles(), env.cfg.soft_cycles(), env.cfg.erase_cycles());
  endtask

  task automatic apply_config();
    for (int m = 0; m < N_MACROS; m++)
      flash(m).set_widths(env.cfg.prog_cycles(), env.cfg.soft_cycles(), env.cfg.erase_cycles());
    env.write_config();
  endtask

  task automatic run_and_check(element_t e, end_code_e code = END_OK);
    bit [31:0] status;
    env.run_element(e, status);
    env.check_end(status, code);
  endtask

  // Erase the range, then read-1 and program D, then read-0 D
  task automatic march_on_range(int background, bit invert, int first_id);
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, first_id));
    run_and_check(
        make_element(
        0, 2, OP_READ1, OP_PROGRAM, 0, 0, background, invert, COUNT_BINARY, 0, 0, first_id + 1));
    run_and_check(make_element(
                  1, 1, OP_READ0, 0, 0, 0, background, invert, COUNT_BINARY, 0, 0, first_id + 2));
  endtask

  task automatic stuck_cell(int m, bit [16:0] addr, int bit_index, bit value);
    zmb_flash_pkg::zmb_flash_fault fault = new(zmb_flash_pkg::FAULT_SA);
    fault.victim_addr = addr;
    fault.victim_bit  = bit_index;
    fault.stuck_value = value;
    flash(m).add_fault(fault);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
    repeat (T_HV + T_ACC + 2) @(negedge clk);
  endtask

  // Reset for cycles base .. base+length-1, AHB address phase at base+delta
  task automatic reset_with_transfer(int length, int delta, bit [16:0] word, bit expect_error);
    zmb_ahb_xfer x;
    int unsigned base;
    env.ahb.quiesce();
    base = cycle + 8;
    x = new();
    x.macro = 1;
    x.word = word;
    x.haddr = {10'd0, 2'd1, word, 3'd0};
    fork
      begin
        wait (cycle == base);
        reset_dut(length);
      end
      begin
        wait (cycle == base + delta);
        env.ahb.address_phase = x;
      end
    join
    while (x.done_cycle == 0) @(negedge clk);
    env.check(x.resp == expect_error, $sformatf(
              "reset cycles %0d..%0d, address phase %0d: %s, expected %s",
              base,
              base + length - 1,
              x.addr_cycle,
              x.resp ? "ERROR" : "OKAY",
              expect_error ? "ERROR" : "OKAY"
              ));
    env.ahb.pause = 0;
  endtask

  task automatic measure_compare_to_error();
    int valid;
    int latency;
    if (env.model.first_error_op == null || !env.irq_seen) begin
      env.error("compare to error: no failing read or no interrupt");
      return;
    end
    valid   = int'(env.model.first_error_op.last);
    latency = int'(env.irq_rise_cycle) - 1 - valid;
    $display("TARGET compare_to_error cycles=%0d limit=8 %s", latency,
             (latency <= 8 && latency >= 0) ? "PASS" : "FAIL");
    $display("  measured from the cycle the failing word is valid at the macro pins to the");
    $display("  cycle STATUS error is high (o_irq cycle minus its flop)");
    env.check(latency <= 8 && latency >= 0, "compare to error over 8 cycles");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_march_short();
    bit [31:0] data;
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h2;
    apply_config();
    env.check_config();
    env.read_reg(APB_INFO, data);
    env.check(data == 32'h0102_3202, $sformatf("INFO reads %08h", data));
    march_on_range(3, 0, 8'h10);
    env.check(env.model.fails.size() == 0, "fault-free March logged a fail");
  endtask

  task automatic refuse(element_t e, end_code_e code);
    bit [31:0] status;
    env.run_element(e, status);
    env.check(env.model.refusal == code, $sformatf(
              "model refusal %0d, test expects %0d", env.model.refusal, code));
    env.check_end(status, code);
  endtask

  task automatic test_refusals();
    element_t read0 = make_element(0, 1, OP_READ0, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h21);
    element_t prog = make_element(0, 1, OP_PROGRAM, 0, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h22);
    element_t erase = make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h23);
    element_t e;

    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h6;
    apply_config();

    // Reserved op codes, used and unused, and the reserved count mode
    e = make_element(0, 2, OP_READ0, 3'd5, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h30);
    refuse(e, END_RESERVED_OP);
    e = make_element(0, 1, OP_READ0, 3'd7, 3'd6, 3'd4, 0, 0, COUNT_BINARY, 0, 0, 8'h31);
    run_and_check(e);
    e = make_element(0, 1, OP_READ0, 0, 0, 0, 0, 0, COUNT_RESERVED, 0, 0, 8'h32);
    refuse(e, END_RESERVED_OP);
    e = make_element(0, 1, 3'd6, 0, 0, 0, 9, 0, COUNT_BINARY, 0, 0, 8'h33);
    refuse(e, END_RESERVED_OP);

    // Erase mixed with other ops
    e = make_element(0, 2, OP_READ1, OP_ERASE, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h34);
    refuse(e, END_ERASE_MIXED);
    e = make_element(0, 2, OP_ERASE, OP_ERASE, 0, 0, 9, 0, COUNT_BINARY, 0, 0, 8'h35);
    refuse(e, END_ERASE_MIXED);

    // Background out of range
    e = make_element(0, 1, OP_READ0, 0, 0, 0, 8, 0, COUNT_BINARY, 0, 0, 8'h36);
    refuse(e, END_BACKGROUND_RANGE);
    e = make_element(0, 1, OP_READ0, 0, 0, 0, 15, 1, COUNT_GRAY, 0, 0, 8'h37);
    refuse(e, END_BACKGROUND_RANGE);

    // Macro index
    env.cfg.macro = 2;
    apply_config();
    refuse(read0, END_BAD_MACRO);
    env.cfg.macro      = 3;
    env.cfg.start_addr = 1;
    apply_config();
    refuse(read0, END_BAD_MACRO);
    env.cfg.macro      = 0;

    // Range
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 0;
    apply_config();
    refuse(read0, END_BAD_RANGE);
    env.cfg.size       = 1;
    env.cfg.start_addr = word_address(1, 0, 1);
    apply_config();
    refuse(read0, END_BAD_RANGE);
    env.cfg.start_addr = word_address(1, 2, 0);
    apply_config();
    refuse(erase, END_BAD_RANGE);
    env.cfg.start_addr = 17'h80;
    apply_config();
    refuse(read0, END_BAD_RANGE);
    env.cfg.start_addr = word_address(3, 0, 0);
    env.cfg.size       = 2;
    apply_config();
    refuse(read0, END_BAD_RANGE);
    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 5;
    apply_config();
    refuse(read0, END_BAD_RANGE);

    // Spare map
    env.cfg.start_addr = word_address(2, 0, 0);
    env.cfg.size       = 2;
    apply_config();
    refuse(erase, END_NOT_SPARE);
    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 1;
    apply_config();
    refuse(prog, END_NOT_SPARE);
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 2;
    apply_config();
    e = make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 1, 8'h38);
    refuse(e, END_NOT_SPARE);

    // Zero to one on unknown content, then a 1 over a programmed 0
    refuse(prog, END_ZERO_TO_ONE);
    run_and_check(erase);
    e = make_element(0, 2, OP_PROGRAM, OP_PROGRAM, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h39);
    run_and_check(e);
    e = make_element(0, 1, OP_PROGRAM, 0, 0, 0, 2, 0, COUNT_BINARY, 0, 0, 8'h3A);
    refuse(e, END_ZERO_TO_ONE);
    e = make_element(0, 1, OP_PROGRAM, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h3B);
    run_and_check(e);
    e = make_element(0, 2, OP_READ0, OP_PROGRAM, 0, 0, 0, 1, COUNT_BINARY, 0, 0, 8'h3C);
    refuse(e, END_ZERO_TO_ONE);

    // The first failing check gives the code
    env.cfg.macro = 3;
    env.cfg.size  = 0;
    apply_config();
    e = make_element(0, 2, OP_ERASE, 3'd4, 0, 0, 12, 0, COUNT_BINARY, 0, 0, 8'h3D);
    refuse(e, END_RESERVED_OP);
    e = make_element(0, 2, OP_ERASE, OP_READ0, 0, 0, 12, 0, COUNT_BINARY, 0, 0, 8'h3E);
    refuse(e, END_ERASE_MIXED);
    e = make_element(0, 1, OP_PROGRAM, 0, 0, 0, 12, 0, COUNT_BINARY, 0, 0, 8'h3F);
    refuse(e, END_BACKGROUND_RANGE);
    refuse(prog, END_BAD_MACRO);
    env.cfg.macro = 0;
    apply_config();
    refuse(prog, END_BAD_RANGE);
    env.cfg.size       = 1;
    env.cfg.start_addr = word_address(3, 0, 0);
    apply_config();
    refuse(prog, END_NOT_SPARE);
  endtask

  task automatic test_down_last_fail();
    element_t e;
    bit [31:0] status;
    bit [16:0] last_addr = word_address(0, 0, 0);

    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 2;
    env.cfg.spare[0]   = 64'h3;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h40));
    run_and_check(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h41));

    // Bit 2 of pattern 1 is programmed, so pin it erased after the program
    stuck_cell(0, last_addr, 2, 1);
    env.write_reg(APB_IRQ_ENABLE, 32'h2);
    for (int mode = 0; mode < 3; mode++) begin
      e = make_element(1, 1, OP_READ0, 0, 0, 0, 1, 0, count_mode_e'(mode), mode == 1, 0,
                       8'h42 + mode);
      env.run_element(e, status);
      env.check_end(status);
      env.check(
          env.model.fails.size() == 1 && env.model.fails[0].addr == last_addr && env.model.fails[0].source == env.model.first_error_op,
          "down element: one fail at the last address expected");
      measure_compare_to_error();
    end

    // Halt mode: the fail on the last op halts before finish
    env.cfg.halt_mode = 1;
    apply_config();
    env.write_reg(APB_IRQ_ENABLE, 32'h0);
    e = make_element(1, 2, OP_READ0, OP_READ0, 0, 0, 1, 0, COUNT_GRAY, 0, 0, 8'h48);
    env.run_element(e, status);
    env.check_end(status);
    env.check(env.halts == 2, $sformatf("%0d halts, expected 2", env.halts));
  endtask

  task automatic test_full_log();
    element_t e;
    bit [31:0] status;
    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 4;
    apply_config();
    for (int m = 0; m < N_MACROS; m++) flash(m).erase_all();

    // Stuck-at-0 bit line (bit 7 of column 1, every row of every sector)
    for (int s = 0; s < 4; s++)
      for (int r = 0; r < 8; r++) stuck_cell(0, word_address(s, r, 1), 7, 0);

    env.read_err_during_run = 1;
    env.poll_gap = 1;
    e = make_element(0, 2, OP_READ1, OP_READ1, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h50);
    env.write_reg(APB_IRQ_ENABLE, 32'h2);
    env.run_element(e, status);
    env.check_end(status);
    measure_compare_to_error();
    env.check(env.model.fails.size() == 64, "stuck bit line: 64 fails expected");
    $display("  ERR reads during the run: %0d", env.err_reads.size());

    // Again with pops during the run
    env.pop_during_run = 1;
    e = make_element(1, 2, OP_READ1, OP_READ1, 0, 0, 0, 0, COUNT_LFSR, 1, 0, 8'h51);
    env.run_element(e, status);
    env.check_end(status);
    $display("  log pops during the run: %0d", env.pops_during_run);
  endtask

  task automatic test_background72();
    zmb_element_item item = new();
    env.cfg.start_addr = word_address(2, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h4;
    apply_config();
    item.only(ELEMENT_WRITE);
    item.elem_id = 8'h61;
    for (int pattern = 0; pattern < 8; pattern++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h60));
        if (!item.randomize() with {
              op_count_m1 == 2;
              background == pattern;
              invert == inverse;
            })
          env.error("element: randomize() failed");
        run_and_check(item.element);
        for (int w = 0; w < 32; w++) begin
          logic [71:0] stored = flash(0).peek(word_address(2, 0, 0) + 17'(w));
          env.check(stored === background_word(pattern, inverse), $sformatf(
                    "background %0d invert %0d: word %0d holds %018h", pattern, inverse, w, stored
                    ));
        end
        env.check(env.model.fails.size() == 0, "background element logged a fail");
      end
    end
  endtask

  task automatic test_read_rate();
    element_t e;
    bit [31:0] status;
    int first;
    int interval_max;
    int interval_min;
    int reads;
    zmb_pin_op previous;

    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 2;
    env.cfg.spare[0]   = 64'h3;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h70));
    run_and_check(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h71));

    // Alternating bits, four reads per address
    first = monitor0.ops.size();
    e = make_element(0, 4, OP_READ0, OP_READ0, OP_READ0, OP_READ0, 1, 0, COUNT_GRAY, 0, 0, 8'h72);
    env.run_element(e, status);
    env.check_end(status);
    env.check(env.model.fails.size() == 0, "read-only element: false fail");

    interval_max = 0;
    interval_min = 1 << 30;
    reads = 0;
    previous = null;
    for (int i = first; i < monitor0.ops.size(); i++) begin
      if (monitor0.ops[i].kind != PIN_READ || monitor0.ops[i].functional) continue;
      if (previous != null) begin
        int interval = int'(monitor0.ops[i].start - previous.start);
        if (interval > interval_max) interval_max = interval;
        if (interval < interval_min) interval_min = interval;
      end
      previous = monitor0.ops[i];
      reads++;
    end
    $display("TARGET read_issue_rate reads=%0d interval_min=%0d interval_max=%0d limit=%0d %s",
             reads, interval_min, interval_max, T_ACC,
             (interval_max == T_ACC && reads == 256) ? "PASS" : "FAIL");
    env.check(interval_max == T_ACC && reads == 256, "read-only element below one read per T_ACC");

    // Words alternating between D and its inverse fail exactly on the inverse words
    for (int w = 0; w < 64; w++)
      flash(0).load_word(17'(w), (w % 2) ? ~background_word(1, 0) : background_word(1, 0));
    e = make_element(0, 1, OP_READ0, 0, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h73);
    env.run_element(e, status);
    env.check_end(status);
    env.check(env.model.fails.size() == 32, "alternating words: 32 fails expected");
    foreach (env.model.fails[i])
      env.check(env.model.fails[i].addr[0] == 1'b1, "fail on a word holding D");
  endtask

  task automatic test_over_erase();
    zmb_flash_pkg::zmb_flash_fault fault;
    bit [16:0] victim = word_address(1, 2, 1);

    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h2;
    env.cfg.halt_mode  = 1;
    apply_config();
    fault             = new(zmb_flash_pkg::FAULT_OE);
    fault.victim_addr = victim;
    fault.victim_bit  = 10;
    fault.floor       = 0;
    flash(0).add_fault(fault);
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h80));
    env.check(
        env.model.fails.size() == 1 && env.model.fails[0].fail_type == FAIL_OVER_ERASE_REPAIRED && env.model.fails[0].addr == victim,
        "one OVER_ERASE_REPAIRED record expected");
    env.check(env.halts == 0, "repaired over-erase halted the element");
    if (env.model.soft_first_used) $display("  NOTE: soft-program data taken from the first read");

    // A deep over-erase exhausts the soft-program pulses, then error and halt
    flash(0).clear_faults();
    fault             = new(zmb_flash_pkg::FAULT_OE);
    fault.victim_addr = victim;
    fault.victim_bit  = 40;
    fault.floor       = -40;
    flash(0).add_fault(fault);
    env.cfg.soft_max = 2;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h81));
    env.check(env.model.fails.size() == 2 && env.model.fails[1].fail_type == FAIL_OVER_ERASE,
              "REPAIRED then OVER_ERASE expected");
    env.check(env.halts == 1, "over-erase fail must halt once");

    // Two cells at different depths: the second soft pulse carries only the cell still low
    flash(0).clear_faults();
    flash(0).set_vt(victim, 40, 20);
    fault             = new(zmb_flash_pkg::FAULT_OE);
    fault.victim_addr = word_address(1, 7, 3);
    fault.victim_bit  = 3;
    fault.floor       = 5;
    flash(0).add_fault(fault);
    fault             = new(zmb_flash_pkg::FAULT_OE);
    fault.victim_addr = word_address(1, 7, 3);
    fault.victim_bit  = 64;
    fault.floor       = -10;
    flash(0).add_fault(fault);
    env.cfg.soft_max = 4;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h82));
    env.check(
        env.model.fails.size() == 1 && env.model.fails[0].fail_type == FAIL_OVER_ERASE_REPAIRED,
        "one repaired record expected for the two-cell word");
    $display("  soft-program data: latest read %0d, first read %0d", env.model.soft_latest_used,
             env.model.soft_first_used);
    flash(0).clear_faults();
  endtask

  task automatic test_prog_disturb();
    zmb_flash_pkg::zmb_flash_fault fault;
    bit [16:0] aggressor = word_address(2, 3, 1);

    env.cfg.start_addr = word_address(2, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h4;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h90));

    // Pattern 2 programs bit 0 and leaves bit 2 at 1
    fault                = new(zmb_flash_pkg::FAULT_GPD);
    fault.aggressor_addr = aggressor;
    fault.aggressor_bit  = 0;
    fault.victim_addr    = aggressor;
    fault.victim_bit     = 2;
    fault.amount         = 40;
    flash(0).add_fault(fault);
    run_and_check(make_element(
                  0, 3, OP_READ1, OP_PROGRAM, OP_READ0, 0, 2, 0, COUNT_BINARY, 0, 0, 8'h91));
    env.check(
        env.model.fails.size() == 1 && env.model.fails[0].fail_type == FAIL_READ && env.model.fails[0].addr == aggressor && env.model.fails[0].op_index == 2,
        "one READ fail by the read after the disturbing program expected");
    env.check(env.model.hist_delta[1] == 32 && env.model.hist_delta[0] == 0,
              "every program must pass on one pulse");
  endtask

  task automatic test_halt();
    element_t e;
    bit [31:0] status;
    bit [31:0] data;
    zmb_ahb_xfer x;

    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 2;
    env.cfg.spare[0]   = 64'h6;
    env.cfg.halt_mode  = 1;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hA0));
    run_and_check(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 4, 1, COUNT_BINARY, 0, 0, 8'hA1));
    stuck_cell(0, word_address(1, 5, 2), 33, 0);
    stuck_cell(0, word_address(2, 1, 3), 70, 0);

    // Run to the first halt by hand to probe the locked wrapper
    e = make_element(0, 1, OP_READ0, 0, 0, 0, 4, 1, COUNT_BINARY, 1, 0, 8'hA2);
    env.start_element(e);
    env.wait_halt_or_finish(status);
    env.check(status[STATUS_HALTED], "no halt on the first fail");
    if (status[STATUS_HALTED]) begin
      env.read_reg(int'(REG_ELEMENT), data);
      env.check(data == e, "ELEMENT changed while halted");
      env.write_reg(APB_ELEMENT_STAGE, 32'h0000_0003);
      env.write_reg(APB_COMMAND, 1, 1);
      env.refused_flag = 1;
      env.write_reg(int'(REG_SIZE), 3, 1);
      env.write_reg(APB_SPARE_BASE, 32'hF, 1);
      env.write_reg(APB_SPARE_BASE + 2, 32'hF, 0);
      env.write_reg(APB_SPARE_BASE + 2, 32'h0, 0);
      env.read_reg(int'(REG_ELEMENT), data);
      env.check(data == e, "ELEMENT changed by a refused load");
      env.read_reg(int'(REG_STATUS), data);
      env.check(data[STATUS_REFUSED] && data[STATUS_HALTED] && data[STATUS_BUSY], $sformatf(
                "STATUS %08h while halted after refused writes", data));

      // Functional reads while halted, spare sectors refused and others served
      env.ahb.single(0, word_address(1, 1, 1), 0, x);
      env.check(x.resp, "spare sector read while halted got OKAY");
      env.ahb.single(0, word_address(0, 1, 1), 0, x);
      env.check(!x.resp, "non-spare sector read while halted got ERROR");
      env.ahb.single(1, word_address(2, 0, 3), 0, x);
      env.check(!x.resp, "read of the idle macro got ERROR");
      env.handle_halt();
      forever begin
        env.wait_halt_or_finish(status);
        if (status[STATUS_FINISH]) break;
        env.handle_halt();
      end
      env.check_end(status);
      env.check(env.halts == 2, $sformatf("%0d halts, expected 2", env.halts));
    end

    // Halted interrupt, then abort while halted
    env.write_reg(APB_IRQ_ENABLE, 32'h4);
    e = make_element(1, 1, OP_READ0, 0, 0, 0, 4, 1, COUNT_LFSR, 0, 0, 8'hA3);
    env.start_element(e);
    env.wait_halt_or_finish(status);
    env.check(status[STATUS_HALTED], "no halt before the abort");
    repeat (2) @(negedge clk);
    env.check(apb_bus.irq === 1'b1, "o_irq low while halted with the halted interrupt enabled");
    env.checkpoint(0);
    env.control(CONTROL_ABORT);
    env.wait_halt_or_finish(status);
    env.check_end(status, END_ABORTED, 1);
    env.check(apb_bus.irq === 1'b0, "o_irq high after the abort ended the halt");
    env.write_reg(APB_IRQ_ENABLE, 32'h0);

    // Continue and abort ignored while unlocked, refused flag cleared
    env.read_reg(int'(REG_STATUS), status);
    env.control(CONTROL_CONTINUE);
    env.control(CONTROL_ABORT);
    env.read_reg(int'(REG_STATUS), data);
    env.check(data == status, $sformatf("STATUS %08h became %08h while unlocked", status, data));
    env.control(CONTROL_CLEAR_REFUSED);
    env.refused_flag = 0;
    env.read_reg(int'(REG_STATUS), data);
    env.check(!data[STATUS_REFUSED], "refused flag not cleared");
  endtask

  task automatic test_abort();
    element_t e;
    bit [31:0] status;
    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 4;
    env.cfg.spare[0]   = 64'hF;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hB0));

    // Abort a program walk at a random point
    env.ahb.macros = '{0, 1};
    env.ahb.enable = 1;
    e = make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 3, 0, COUNT_BINARY, 0, 0, 8'hB1);
    env.start_element(e);
    repeat ($urandom_range(900, 100)) @(negedge clk);
    env.control(CONTROL_ABORT);
    $display("  abort written in cycle %0d", env.apb.last_cycle);
    env.wait_halt_or_finish(status);
    env.check_end(status, END_ABORTED, 1);
    env.check(!env.model.complete(), "abort came after the end; lengthen the element");

    // Content is unknown now, so a program is refused
    run_and_check(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 3, 0, COUNT_BINARY, 0, 0, 8'hB2));

    // Abort during an erase pulse, then a full March
    env.cfg.erase_width = 40;
    apply_config();
    e = make_element(1, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hB3);
    env.start_element(e);
    repeat ($urandom_range(150, 20)) @(negedge clk);
    env.control(CONTROL_ABORT);
    env.wait_halt_or_finish(status);
    env.check_end(status, END_ABORTED, 1);
    env.ahb.enable = 0;
    set_fast_widths();
    apply_config();
    march_on_range(5, 1, 8'hB4);

    // Abort while back-to-back reads hold the macro with the erase suspended
    env.cfg.start_addr  = word_address(1, 0, 0);
    env.cfg.size        = 1;
    env.cfg.spare[0]    = 64'h2;
    env.cfg.erase_width = 60;
    apply_config();
    env.ahb.macros = '{0};
    env.ahb.fixed_words = '{3, 17, 30};
    env.ahb.back_to_back_pct = 100;
    e = make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hB7);
    env.start_element(e);
    while (monitor0.ops.size() == 0 || monitor0.ops[$].kind != PIN_ERASE) @(negedge clk);
    repeat (20) @(negedge clk);
    env.ahb.enable = 1;
    repeat ($urandom_range(40, 10)) @(negedge clk);
    env.control(CONTROL_ABORT);
    repeat ($urandom_range(30, 5)) @(negedge clk);
    env.ahb.enable = 0;
    env.wait_halt_or_finish(status);
    env.check_end(status, END_ABORTED, 1);
    for (int i = monitor0.ops.size() - 1; i >= 0; i--)
      if (monitor0.ops[i].kind == PIN_ERASE) begin
        $display("  erase at abort: %s", monitor0.ops[i].sprint());
        break;
      end
    env.ahb.back_to_back_pct = 30;
    env.ahb.fixed_words.delete();
    set_fast_widths();
    apply_config();
    march_on_range(6, 0, 8'hB8);
    env.report_latency();
  endtask

  task automatic test_ahb_traffic();
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 2;
    env.cfg.spare[0]   = 64'h6;
    env.cfg.spare[1]   = 64'h1;
    apply_config();

    // Idle latency first, then traffic on both macros during the March
    env.ahb.macros  = '{0, 1};
    env.ahb.bad_pct = 5;
    env.ahb.enable  = 1;
    repeat (200) @(negedge clk);
    march_on_range(6, 0, 8'hC0);

    // Long erase pulses so that reads suspend them
    env.cfg.erase_width    = 30;
    env.cfg.erase_prescale = 3;
    apply_config();
    env.ahb.fixed_words = '{0, 5, 33, 34, 70, 99, 127};
    march_on_range(2, 1, 8'hC4);
    env.ahb.fixed_words.delete();

    env.cfg.halt_mode = 1;
    apply_config();
    stuck_cell(0, word_address(2, 6, 0), 12, 0);
    run_and_check(make_element(1, 2, OP_READ0, OP_READ0, 0, 0, 2, 1, COUNT_LFSR, 1, 0, 8'hC8));
    env.ahb.enable = 0;
    env.report_latency();
  endtask

  // Content that the next element meets, as the engine model will see it
  function automatic void content_for_next(zmb_element_item item);
    bit same_range = env.model.stored_range_valid && env.model.stored_macro == env.cfg.macro &&
        env.model.stored_start == env.cfg.start_addr && env.model.stored_size == env.cfg.size;
    content_e state = same_range ? env.model.stored_state : CONTENT_UNKNOWN;
    item.content_unknown = state == CONTENT_UNKNOWN;
    item.stored_codes.delete();
    if (state == CONTENT_DATA)
      for (int code = 0; code < 16; code++)
      if (background_word(code / 2, code % 2) == env.model.stored_word)
        item.stored_codes.push_back(code);
  endfunction

  task automatic test_random_elements();
    int elements = 40;
    int codes[16];
    int kinds[8];
    int faults;
    zmb_range_item range = new(geometry);
    zmb_settings_item settings = new(geometry);
    zmb_fault_item fault = new(geometry);
    zmb_element_item item = new();
    void'($value$plusargs("ELEMENTS=%d", elements));
    env.cfg.spare[0]         = 64'hF;
    env.cfg.spare[1]         = 64'hE;
    env.ahb.macros           = '{0, 1};
    env.ahb.bad_pct          = 3;
    env.ahb.locked_spare_pct = 4;
    env.ahb.enable           = 1;

    // A fault on one element in twelve, of every class
    fault.skip_weight        = 11;
    fault.stuck_weight       = 4;
    fault.over_erase_weight  = 2;
    fault.read_weight        = 1;
    fault.gate_prog_weight   = 1;
    fault.gate_erase_weight  = 1;
    fault.drain_prog_weight  = 1;
    fault.drain_erase_weight = 1;

    for (int n = 0; n < elements; n++) begin
      int victim_macro;
      if (!range.randomize()) env.error("range: randomize() failed");
      if (!settings.randomize()) env.error("settings: randomize() failed");
      env.cfg.macro                = range.macro;
      env.cfg.start_addr           = range.start_addr;
      env.cfg.size                 = range.size;
      env.cfg.halt_mode            = settings.halt_mode;
      env.cfg.prog_width           = 16'(settings.prog_width);
      env.cfg.soft_width           = 16'(settings.soft_width);
      env.cfg.erase_width          = 16'(settings.erase_width);
      env.cfg.erase_prescale       = 16'(settings.erase_prescale);
      env.cfg.prog_max             = settings.prog_max;
      env.cfg.erase_max            = settings.erase_max;
      env.cfg.soft_max             = settings.soft_max;
      env.cfg.spare[env.cfg.macro] = settings.spare_map(env.cfg.spare[env.cfg.macro]);
      apply_config();
      $display("  element %0d: %s, %s", n, range.sprint(), settings.sprint());

      if (!fault.randomize()) env.error("fault: randomize() failed");
      victim_macro = int'(env.cfg.macro) % N_MACROS;
      if (fault.inject) begin
        flash(victim_macro).add_fault(fault.fault);
        faults++;
        $display("  fault on macro %0d: %s", victim_macro, fault.fault.to_string());
      end

      content_for_next(item);
      item.elem_id = 8'(n);
      if (!item.randomize()) env.error("element: randomize() failed");
      kinds[item.kind]++;
      run_and_check(item.element);
      codes[env.model.refusal]++;
    end
    env.ahb.enable = 0;
    $display("  elements run: %0d accepted, refused by code 1..7: %0d %0d %0d %0d %0d %0d %0d",
             codes[0], codes[1], codes[2], codes[3], codes[4], codes[5], codes[6], codes[7]);
    $display("  element kinds drawn: erase %0d, mass erase %0d, write %0d, read %0d, free %0d,",
             kinds[ELEMENT_ERASE], kinds[ELEMENT_MASS_ERASE], kinds[ELEMENT_WRITE],
             kinds[ELEMENT_READ], kinds[ELEMENT_FREE]);
    $display("  reserved op %0d, erase mixed %0d, background range %0d; faults %0d",
             kinds[ELEMENT_RESERVED_OP], kinds[ELEMENT_ERASE_MIXED],
             kinds[ELEMENT_BACKGROUND_RANGE], faults);
    $display("  histogram: %0d %0d %0d %0d", env.hist[0], env.hist[1], env.hist[2], env.hist[3]);
    env.report_latency();
  endtask

  task automatic test_reset_traffic();
    int unsigned reset_start;
    element_t e;
    bit [31:0] data;
    bit slverr;
    env.cfg.start_addr  = word_address(0, 0, 0);
    env.cfg.size        = 4;
    env.cfg.spare[0]    = 64'hF;
    env.cfg.erase_width = 40;
    apply_config();
    env.ahb.macros = '{0, 1};
    env.ahb.idle_max = 2;
    env.ahb.enable = 1;

    // Reset in the middle of an erase pulse with reads going on
    e = make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hD0);
    env.start_element(e);
    repeat ($urandom_range(200, 30)) @(negedge clk);
    env.apb.max_gap = 0;
    reset_start = cycle;
    fork
      reset_dut(6);
      begin
        @(negedge clk);
        env.apb.write(int'(REG_SIZE), 2, slverr);
        env.check(slverr, "APB write during reset completed without PSLVERR");
      end
    join
    env.read_reg(APB_INFO, data);
    env.check(data == 32'h0102_3202, $sformatf("INFO %08h in the first cycle after reset", data));
    env.apb.max_gap = 3;
    env.sb.lock_to[env.lock_window] = reset_start + 6;
    env.sb.lock_seen[env.lock_window] = reset_start;
    env.checkpoint(1);
    env.model.reset();
    repeat (40) @(negedge clk);
    env.ahb.quiesce();
    env.sb.classify(0);
    env.skip_ops();
    env.check(flash_prog === '0 && flash_erase === '0, "pulse still applied after reset");
    env.ahb.pause = 0;

    // Transfers at the reset edges
    reset_with_transfer(4, 3, 17'h11, 1);
    reset_with_transfer(4, 4, 17'h12, 0);
    reset_with_transfer(3, -1, 17'h13, 1);
    reset_with_transfer(3, -2, 17'h14, 1);
    reset_with_transfer(1, 0, 17'h15, 1);
    reset_with_transfer(1, 1, 17'h16, 0);

    // Registers are back at reset values
    env.read_reg(int'(REG_STATUS), data);
    env.check(data[15:0] == 0, $sformatf("STATUS %08h after reset", data));
    env.read_reg(int'(REG_PROG_WIDTH), data);
    env.check(data == 512, $sformatf("PROG_WIDTH %0d after reset", data));
    env.read_reg(int'(REG_SIZE), data);
    env.check(data == 1, $sformatf("SIZE %0d after reset", data));
    env.refused_flag = 0;
    foreach (env.hist[i]) env.hist[i] = 0;

    // Unknown content after reset refuses a program, then a full March
    set_fast_widths();
    apply_config();
    run_and_check(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hD1));
    march_on_range(7, 0, 8'hD2);
    env.ahb.enable = 0;
  endtask

  task automatic test_timeout();
    element_t e;
    bit [31:0] status;
    zmb_ahb_xfer x;
    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 2;
    apply_config();
    for (int m = 0; m < N_MACROS; m++) flash(m).erase_all();
    e = make_element(0, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hE0);
    env.start_element(e);
    repeat ($urandom_range(60, 10)) @(negedge clk);
    busy_force[0] = 1;
    env.ahb.single(1, 0, 0, x);
    env.check(!x.resp, "read of the other macro failed during the stuck busy");
    env.ahb.single(0, word_address(3, 1, 1), 0, x);
    x.expect_error = 1;
    env.check(x.resp, "read waiting on a stuck busy got OKAY");
    env.wait_halt_or_finish(status);
    busy_force[0] = 0;
    env.checkpoint(0);
    env.model.timeout();
    env.check_end(status, END_TIMEOUT);
    run_and_check(make_element(0, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_GRAY, 0, 0, 8'hE1));
  endtask

  // A functional read whose address phase falls near the last erase pulse cycle
  task automatic test_erase_last_cycle();
    int pulse_cycles;
    env.cfg.start_addr     = word_address(1, 0, 0);
    env.cfg.size           = 1;
    env.cfg.spare[0]       = 64'h2;
    env.cfg.erase_width    = 12;
    env.cfg.erase_prescale = 0;
    apply_config();
    pulse_cycles = env.cfg.erase_cycles();
    for (int offset = -3; offset <= 2; offset++) begin
      element_t e = make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h70 + offset);
      bit [31:0] status;
      int seen = monitor0.ops.size();
      zmb_pin_op pulse = null;
      zmb_ahb_xfer x = new();
      int unsigned target;

      env.start_element(e);
      while (pulse == null) begin
        @(posedge clk);
        #1;
        for (int i = seen; i < monitor0.ops.size(); i++)
        if (monitor0.ops[i].kind == PIN_ERASE) pulse = monitor0.ops[i];
      end
      target  = pulse.start + pulse_cycles - 1 + offset;
      x.macro = 0;
      x.word  = word_address(0, 3, 2);
      x.haddr = {10'd0, 2'd0, x.word, 3'd0};
      wait (cycle == target);
      env.ahb.address_phase = x;
      env.wait_halt_or_finish(status);
      env.check_end(status);
      $display("  read address phase %0d, pulse %0d..: %s, latency %0d", x.addr_cycle, pulse.start,
               pulse.sprint(), x.latency);
      env.check(x.addr_cycle == target, "read not placed on the target cycle");
      env.check(offset < 0 || pulse.suspends == 0,
                "a read in or after the last pulse cycle suspended the erase");
      env.check(!x.resp && x.latency <= L_IDLE_NOMINAL + 4, $sformatf(
                "read near the pulse end: %s", x.sprint()));
    end
  endtask

  task automatic expect_reg(int index, bit [31:0] value, string what);
    bit [31:0] data;
    env.read_reg(index, data);
    env.check(data == value, $sformatf(
              "%s: register %02h reads %08h, expected %08h", what, index, data, value));
  endtask

  task automatic test_registers();
    bit [31:0] data;
    bit [31:0] status;
    bit slverr;
    int index_list[$];

    // Reset values and field masks
    expect_reg(int'(REG_START_ADDR), 0, "reset");
    expect_reg(int'(REG_SIZE), 1, "reset");
    expect_reg(int'(REG_MACRO), 0, "reset");
    expect_reg(int'(REG_MODE), 0, "reset");
    expect_reg(int'(REG_PROG_WIDTH), 512, "reset");
    expect_reg(int'(REG_SOFT_WIDTH), 128, "reset");
    expect_reg(int'(REG_ERASE_WIDTH), 256, "reset");
    expect_reg(int'(REG_ERASE_PRESCALE), 255, "reset");
    expect_reg(int'(REG_MAX_PULSES), 32'h488, "reset");
    expect_reg(int'(REG_STATUS), 0, "reset");
    expect_reg(APB_INFO, 32'h0102_3202, "reset");
    expect_reg(APB_IRQ_ENABLE, 0, "reset");
    for (int m = 0; m < 2 * N_MACROS; m++) expect_reg(APB_SPARE_BASE + m, 0, "reset");
    index_list = '{
        int'(REG_START_ADDR),
        int'(REG_SIZE),
        int'(REG_MACRO),
        int'(REG_MODE),
        int'(REG_PROG_WIDTH),
        int'(REG_SOFT_WIDTH),
        int'(REG_ERASE_WIDTH),
        int'(REG_ERASE_PRESCALE),
        int'(REG_MAX_PULSES),
        APB_IRQ_ENABLE
    };
    foreach (index_list[i]) env.write_reg(index_list[i], 32'hFFFF_FFFF);
    expect_reg(int'(REG_START_ADDR), 32'h1FFFF, "mask");
    expect_reg(int'(REG_SIZE), 32'h7F, "mask");
    expect_reg(int'(REG_MACRO), 32'h3, "mask");
    expect_reg(int'(REG_MODE), 32'h1, "mask");
    expect_reg(int'(REG_PROG_WIDTH), 32'hFFFF, "mask");
    expect_reg(int'(REG_ERASE_PRESCALE), 32'hFFFF, "mask");
    expect_reg(int'(REG_MAX_PULSES), 32'hFFF, "mask");
    expect_reg(APB_IRQ_ENABLE, 32'h7, "mask");
    env.write_reg(APB_IRQ_ENABLE, 0);
    env.write_reg(APB_ELEMENT_STAGE, 32'hA5C3_0F96);
    expect_reg(APB_ELEMENT_STAGE, 32'hA5C3_0F96, "stage");

    // Write-only and unmapped words, none of which set the refused flag
    expect_reg(int'(REG_CONTROL), 0, "write-only");
    expect_reg(APB_COMMAND, 0, "write-only");
    index_list = '{
        'h09,
        'h0B,
        'h0D,
        'h0F,
        'h17,
        'h1F,
        'h34,
        'h37,
        APB_SPARE_BASE + 2 * N_MACROS,
        'h3F,
        'h7F
    };
    foreach (index_list[i]) begin
      expect_reg(index_list[i], 0, "unmapped");
      env.write_reg(index_list[i], 32'hFFFF_FFFF, 1);
    end
    env.write_reg(int'(REG_STATUS), 32'h1, 1);
    env.write_reg(int'(REG_ELEMENT), 32'h1, 1);
    env.write_reg(int'(REG_HIST_BASE) + 3, 32'h1, 1);
    env.write_reg(APB_INFO, 32'h1, 1);

    // Upper address bits make the access unmapped
    env.apb.access(1, 'h80 + int'(REG_SIZE), 32'h5, 4'hF, data, slverr);
    env.check(slverr, "write with PADDR[11:9] set not refused");
    expect_reg(int'(REG_SIZE), 32'h7F, "PADDR[11:9] write");
    env.apb.access(0, 'h80 + int'(REG_SIZE), 0, 4'hF, data, slverr);
    env.check(data == 0 && !slverr, $sformatf("read with PADDR[11:9] set: %08h %0d", data, slverr));

    // Partial strobes are refused with no effect
    env.apb.access(1, int'(REG_SIZE), 32'h3, 4'h1, data, slverr);
    env.check(slverr, "write with PSTRB 1 not refused");
    env.apb.access(1, APB_SPARE_BASE, 32'h3, 4'h7, data, slverr);
    env.check(slverr, "spare write with PSTRB 7 not refused");
    expect_reg(int'(REG_SIZE), 32'h7F, "PSTRB");
    expect_reg(APB_SPARE_BASE, 0, "PSTRB");
    expect_reg(int'(REG_STATUS), 0, "no refused flag");

    // Finish and error interrupts from a refused element
    env.cfg.size = 0;
    apply_config();
    env.write_reg(APB_IRQ_ENABLE, 32'h1);
    env.check(apb_bus.irq === 1'b0, "o_irq high before any finish");
    run_and_check(make_element(0, 1, OP_READ0, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h11),
                  END_BAD_RANGE);
    env.check(apb_bus.irq === 1'b1, "o_irq low with finish enabled and set");
    env.write_reg(APB_IRQ_ENABLE, 32'h4);
    repeat (2) @(negedge clk);
    env.check(apb_bus.irq === 1'b0, "o_irq high with only halted enabled");
    env.write_reg(APB_IRQ_ENABLE, 32'h2);
    repeat (2) @(negedge clk);
    env.check(apb_bus.irq === 1'b1, "o_irq low with error enabled and set");
    env.write_reg(APB_IRQ_ENABLE, 32'h0);
    repeat (2) @(negedge clk);
    env.check(apb_bus.irq === 1'b0, "o_irq high with nothing enabled");

    // Widths and maximum counts of 0 act as 1, then histogram clear
    env.cfg.size           = 1;
    env.cfg.start_addr     = word_address(3, 0, 0);
    env.cfg.spare[0]       = 64'h8;
    env.cfg.prog_width     = 0;
    env.cfg.soft_width     = 0;
    env.cfg.erase_width    = 0;
    env.cfg.erase_prescale = 0;
    env.cfg.prog_max       = 0;
    env.cfg.erase_max      = 0;
    env.cfg.soft_max       = 0;
    apply_config();
    march_on_range(4, 0, 8'h12);
    env.control(CONTROL_HIST_CLEAR);
    foreach (env.hist[i]) env.hist[i] = 0;
    for (int i = 0; i < HIST_BINS; i++) expect_reg(int'(REG_HIST_BASE) + i, 0, "histogram clear");
  endtask

  function automatic int count_ops(pin_kind_e kind, int from);
    int count = 0;
    for (int i = from; i < monitor0.ops.size(); i++)
    if (monitor0.ops[i].kind == kind && !monitor0.ops[i].functional) count++;
    return count;
  endfunction

  // Slow cells needing two program or erase pulses, then exhaustion
  task automatic test_pulse_loops();
    int first;
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 2;
    env.cfg.spare[0]   = 64'h6;
    env.cfg.prog_max   = 3;
    env.cfg.erase_max  = 3;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h20));

    // Half a program step per pulse, with some cells already near the verify level
    for (int m = 0; m < N_MACROS; m++)
      flash(m).set_widths(2 * env.cfg.prog_cycles(), env.cfg.soft_cycles(), env.cfg.erase_cycles());
    for (int w = 0; w < 64; w++)
      for (int b = 0; b < 72; b += 5 + (w % 3))
        flash(0).set_vt(word_address(1, 0, 0) + 17'(w), b, 45);
    first = monitor0.ops.size();
    run_and_check(make_element(1, 1, OP_PROGRAM, 0, 0, 0, 0, 0, COUNT_GRAY, 0, 0, 8'h21));
    env.check(count_ops(PIN_PROGRAM, first) == 128, "two program pulses per word expected");
    env.check(env.model.hist_delta[2] == 64, "every program needs two pulses");

    // Half an erase step per pulse and one pulse allowed give one fail per sector
    env.cfg.erase_max = 1;
    apply_config();
    for (int m = 0; m < N_MACROS; m++)
      flash(m).set_widths(env.cfg.prog_cycles(), env.cfg.soft_cycles(), 2 * env.cfg.erase_cycles());
    run_and_check(make_element(1, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h22));
    env.check(env.model.fails.size() == 2 && env.model.fails[0].fail_type == FAIL_ERASE,
              "one erase fail per sector expected");

    // With three pulses allowed the sweep fails, pulses again and resumes at the word
    env.cfg.erase_max = 3;
    apply_config();
    run_and_check(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h23));
    for (int m = 0; m < N_MACROS; m++)
      flash(m).set_widths(env.cfg.prog_cycles(), env.cfg.soft_cycles(), 2 * env.cfg.erase_cycles());
    first = monitor0.ops.size();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h24));
    env.check(env.model.fails.size() == 0, "erase with retries logged a fail");
    env.check(count_ops(PIN_ERASE, first) == 4, "two erase pulses per sector expected");

    // Program exhausted at one pulse
    env.cfg.prog_max = 1;
    apply_config();
    for (int m = 0; m < N_MACROS; m++)
      flash(m).set_widths(2 * env.cfg.prog_cycles(), env.cfg.soft_cycles(), env.cfg.erase_cycles());
    run_and_check(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 5, 1, COUNT_BINARY, 1, 0, 8'h25));
    env.check(env.model.fails.size() == 64 && env.model.hist_delta[0] == 64,
              "64 program fails expected");
    set_fast_widths();
  endtask

  // One halt-mode March pass, returning its test operations and ERR values at each halt
  task automatic halt_pass(output string trace[$]);
    element_t e;
    bit [31:0] status;
    bit [31:0] data;
    int first;
    trace.delete();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h90));
    first = monitor0.ops.size();
    e = make_element(1, 3, OP_READ1, OP_PROGRAM, OP_READ0, 0, 3, 0, COUNT_GRAY, 1, 0, 8'h91);
    env.start_element(e);
    forever begin
      env.wait_halt_or_finish(status);
      if (status[STATUS_FINISH]) break;
      env.read_reg(int'(REG_ERR_ADDR), data);
      trace.push_back($sformatf("halt ERR_ADDR %08h", data));
      env.handle_halt();
    end
    env.check_end(status);
    env.ahb.quiesce();
    env.sb.classify(0);
    env.ahb.pause = 0;
    for (int i = first; i < monitor0.ops.size(); i++) begin
      zmb_pin_op op = monitor0.ops[i];
      if (op.functional) continue;
      trace.push_back($sformatf(
                      "%0d %05h %018h %0d %0d", op.kind, op.addr, op.data, op.margin, op.duration));
    end
  endtask

  // Same element with and without functional traffic in halt mode
  task automatic test_halt_traffic();
    string quiet[$];
    string busy [$];
    env.cfg.start_addr     = word_address(2, 0, 0);
    env.cfg.size           = 2;
    env.cfg.spare[0]       = 64'hC;
    env.cfg.halt_mode      = 1;
    env.cfg.erase_width    = 10;
    env.cfg.erase_prescale = 1;
    apply_config();
    stuck_cell(0, word_address(2, 4, 1), 9, 1);
    stuck_cell(0, word_address(3, 0, 0), 66, 1);
    stuck_cell(0, word_address(3, 7, 3), 20, 0);
    halt_pass(quiet);
    env.ahb.macros   = '{0, 1};
    env.ahb.enable   = 1;
    env.ahb.idle_max = 3;
    halt_pass(busy);
    env.ahb.enable = 0;
    env.check(quiet.size() == busy.size(), $sformatf(
              "%0d operations without traffic, %0d with", quiet.size(), busy.size()));
    foreach (quiet[i]) begin
      bit same = i < busy.size() && quiet[i] == busy[i];
      env.check(
          same, $sformatf(
          "entry %0d differs: '%s' and '%s'", i, quiet[i], (i < busy.size()) ? busy[i] : "nothing"
          ));
      if (!same) break;
    end
    $display("  %0d trace entries compared", quiet.size());
    env.report_latency();
  endtask

  task automatic test_mass_erase();
    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 4;
    env.cfg.spare[0]   = 64'hF;
    apply_config();
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 1, 8'hF0));
    run_and_check(make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 7, 0, COUNT_LFSR, 0, 0, 8'hF1));
    run_and_check(make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 1, 8'hF2));
    run_and_check(make_element(1, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hF3));
  endtask

  // ---------------------------------------------------------------------------
  // Preemption, reset and review-case helpers
  // ---------------------------------------------------------------------------
  function automatic element_t erase_element(int id);
    return make_element(0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, id);
  endfunction

  // Wait at falling edges for a pin condition, with a guard
  task automatic wait_pins(int m, string what, int guard, output int unsigned seen);
    for (int n = 0; n < guard; n++) begin
      @(negedge clk);
      case (what)
        "prog": if (flash_prog[m] === 1'b1) break;
        "erase": if (flash_erase[m] === 1'b1 && flash_suspend[m] !== 1'b1) break;
        "parked":
        if (flash_erase[m] === 1'b1 && flash_suspend[m] === 1'b1 && flash_busy[m] === 1'b0) break;
        default: ;
      endcase
      if (n == guard - 1)
        env.error($sformatf("macro %0d: no %s within %0d cycles", m, what, guard));
    end
    seen = cycle;
  endtask

  // Rising edge of a pulse, seen at the falling edge of its first cycle
  task automatic wait_pulse_rise(int m, bit erase, int guard, output int unsigned start);
    bit previous = 1;
    start = 0;
    for (int n = 0; n < guard; n++) begin
      bit now;
      @(negedge clk);
      now = erase ? (flash_erase[m] === 1'b1 && flash_suspend[m] !== 1'b1) : flash_prog[m] === 1'b1;
      if (now && !previous) begin
        start = cycle;
        return;
      end
      previous = now;
    end
    env.error($sformatf(
              "macro %0d: no %s pulse within %0d cycles", m, erase ? "erase" : "program", guard));
  endtask

  // Time under every pulse of the model's operation log against the configuration
  function automatic void check_pulse_times(int m, int from, string where);
    zmb_flash_pkg::zmb_flash_array cells = flash(m);
    int pulses = 0;
    int split = 0;
    int wrong = 0;
    for (int i = from; i < cells.op_log.size(); i++) begin
      zmb_flash_pkg::zmb_flash_op op = cells.op_log[i];
      int width;
      case (op.kind)
        zmb_flash_pkg::FLASH_READ:         continue;
        zmb_flash_pkg::FLASH_PROGRAM:      width = env.cfg.prog_cycles();
        zmb_flash_pkg::FLASH_SOFT_PROGRAM: width = env.cfg.soft_cycles();
        default:                           width = env.cfg.erase_cycles();
      endcase
      pulses++;
      if (op.splits != 0) split++;
      if (op.pulse_cycles != width || op.aborted) wrong++;
      env.check(op.pulse_cycles == width && !op.aborted, $sformatf(
                "%s: pulse time %0d, width %0d: %s", where, op.pulse_cycles, width, op.to_string()
                ));
    end
    $display("TARGET pulse_time %s macro=%0d pulses=%0d split=%0d wrong=%0d %s", where, m, pulses,
             split, wrong, (wrong == 0 && pulses > 0) ? "PASS" : "FAIL");
    env.check(pulses != 0, $sformatf("%s: no pulse in the operation log", where));
  endfunction

  // Closed pulse that started in a given cycle
  function automatic zmb_flash_pkg::zmb_flash_op logged_pulse(int m, int unsigned start);
    zmb_flash_pkg::zmb_flash_array cells = flash(m);
    for (int i = cells.op_log.size() - 1; i >= 0; i--)
    if (cells.op_log[i].kind != zmb_flash_pkg::FLASH_READ && cells.op_log[i].start_cycle == start)
      return cells.op_log[i];
    return null;
  endfunction

  function automatic zmb_flash_pkg::zmb_flash_op last_logged(int m,
                                                             zmb_flash_pkg::flash_op_kind_e kind);
    zmb_flash_pkg::zmb_flash_array cells = flash(m);
    for (int i = cells.op_log.size() - 1; i >= 0; i--)
    if (cells.op_log[i].kind == kind) return cells.op_log[i];
    return null;
  endfunction

  function automatic int test_pin_ops(zmb_flash_monitor monitor, int from);
    int count = 0;
    for (int i = from; i < monitor.ops.size(); i++) count += !monitor.ops[i].functional;
    return count;
  endfunction

  // Environment state after a reset: the command is gone and the registers are back at reset
  task automatic recover_after_reset(int unsigned reset_start, int length);
    if (env.lock_window >= 0 && env.sb.lock_to[env.lock_window] == 32'hFFFF_FFFF) begin
      env.sb.lock_to[env.lock_window]   = reset_start + length;
      env.sb.lock_seen[env.lock_window] = reset_start;
    end
    env.checkpoint(1);
    for (int m = 0; m < N_MACROS; m++) flash(m).close_pending();
    env.model.reset();
    env.skip_ops();
    env.refused_flag = 0;
    env.last_fail    = null;
    foreach (env.hist[i]) env.hist[i] = 0;
    apply_config();
  endtask

  // Reset now for length cycles, then restore the configuration
  task automatic reset_now(int length);
    int unsigned start = cycle;
    reset_dut(length);
    recover_after_reset(start, length);
  endtask

  // Reset from this falling edge on, for length cycles
  task automatic reset_here(int length);
    int unsigned start = cycle;
    rst_n = 0;
    repeat (length) @(negedge clk);
    rst_n = 1;
    repeat (T_HV + T_ACC + 2) @(negedge clk);
    recover_after_reset(start, length);
  endtask

  // Reset from this falling edge on, with a functional read of macro 0 in the
  // first cycle after it; the read must wait for busy low and end OKAY
  task automatic reset_then_read(int length, bit [16:0] word);
    int unsigned start = cycle;
    zmb_ahb_xfer x = new();
    x.macro = 0;
    x.word  = word;
    x.haddr = {10'd0, 2'd0, word, 3'd0};
    fork
      begin
        rst_n = 0;
        repeat (length) @(negedge clk);
        rst_n = 1;
      end
      begin
        wait (cycle == start + length);
        env.ahb.address_phase = x;
      end
    join
    while (x.done_cycle == 0) @(negedge clk);
    repeat (T_HV + T_ACC + 2) @(negedge clk);
    recover_after_reset(start, length);
    env.check(x.addr_cycle == start + length && !x.resp, $sformatf(
              "read in the first cycle after reset: %s", x.sprint()));
  endtask

  task automatic expect_idle_status(string where);
    bit [31:0] data;
    env.read_reg(int'(REG_STATUS), data);
    env.check(data[15:0] == 0, $sformatf("%s: STATUS %08h after reset", where, data));
  endtask

  // ---------------------------------------------------------------------------
  // Functional read latency per test-channel state
  // ---------------------------------------------------------------------------
  function automatic string latency_class(int unsigned c, int m);
    bit [6:0] state;
    zmb_flash_monitor monitor = (m == 0) ? monitor0 : monitor1;
    zmb_flash_pkg::zmb_flash_array cells = flash(m);
    if (!pin_state.exists(c)) return "unsampled";
    state = pin_state[c];
    if (state[3]) begin
      for (int i = cells.op_log.size() - 1; i >= 0; i--) begin
        zmb_flash_pkg::zmb_flash_op op = cells.op_log[i];
        if (op.start_cycle <= c && op.end_cycle >= c) begin
          if (op.kind == zmb_flash_pkg::FLASH_SOFT_PROGRAM) return "soft_program_pulse";
          if (op.kind == zmb_flash_pkg::FLASH_PROGRAM) return "program_pulse";
        end
      end
      return "unlogged_pulse";
    end
    if (state[4] && !state[5]) return "erase_pulse";
    if (state[0] && state[2:1] != 0) return "verify_sweep";
    if (state[0]) begin
      for (int i = monitor.ops.size() - 1; i >= 0; i--) begin
        zmb_pin_op op = monitor.ops[i];
        if (op.kind == PIN_READ && op.start <= c && op.last >= c)
          return op.functional ? "functional_read" : "test_read";
      end
      return "unmatched_read";
    end
    if (state[6]) return "recovery";
    if (state[4]) return "parked_erase";
    return "idle";
  endfunction

  // Worst latency of OKAY reads to the test macro while locked, by the state at the address phase
  function automatic void report_state_latency(int l_idle, int from);
    string required[$] = '{
        "test_read",
        "program_pulse",
        "soft_program_pulse",
        "erase_pulse",
        "recovery",
        "verify_sweep"
    };
    string other[$] = '{
        "functional_read",
        "parked_erase",
        "idle",
        "unlogged_pulse",
        "unmatched_read",
        "unsampled"
    };
    int worst[string];
    int count[string];
    int limit = l_idle + 4;
    foreach (required[i]) begin
      worst[required[i]] = 0;
      count[required[i]] = 0;
    end
    for (int t = from; t < env.ahb.done.size(); t++) begin
      zmb_ahb_xfer x = env.ahb.done[t];
      string name;
      if (x.write || x.resp || x.reset_hit || x.pin == null || x.macro != state_macro) continue;
      if (env.sb.lock_state_any(x.macro, x.addr_cycle) != 1) continue;
      name = latency_class(x.addr_cycle, x.macro);
      if (!count.exists(name)) begin
        count[name] = 0;
        worst[name] = 0;
      end
      count[name]++;
      if (x.latency > worst[name]) worst[name] = x.latency;
    end
    foreach (required[i]) begin
      string name = required[i];
      bit pass = count[name] > 0 && worst[name] <= limit;
      $display("TARGET read_latency state=%s worst=%0d l_idle=%0d limit=%0d %s", name, worst[name],
               l_idle, limit, pass ? "PASS" : "FAIL");
      $display("  %0d reads sampled in state %s", count[name], name);
      env.check(count[name] > 0, $sformatf("no functional read sampled in state %s", name));
      env.check(worst[name] <= limit, $sformatf(
                "read latency %0d in state %s over L_idle + 4", worst[name], name));
    end
    foreach (other[i])
    if (count.exists(other[i])) begin
      string name = other[i];
      $display("TARGET read_latency state=%s worst=%0d l_idle=%0d limit=%0d %s", name, worst[name],
               l_idle, limit, worst[name] <= limit ? "PASS" : "FAIL");
      $display("  %0d reads sampled in state %s", count[name], name);
      env.check(worst[name] <= limit, $sformatf(
                "read latency %0d in state %s over L_idle + 4", worst[name], name));
      env.check(name != "unlogged_pulse" && name != "unmatched_read" && name != "unsampled",
                $sformatf("%0d reads in unclassified state %s", count[name], name));
    end
  endfunction

  // Idle latency from reads to both macros with no command loaded
  task automatic measure_idle_latency(output int l_idle);
    int first = env.ahb.done.size();
    int reads = 0;
    int best = 1 << 30;
    l_idle = 0;
    env.ahb.macros = '{0, 1};
    env.ahb.enable = 1;
    repeat (300) @(negedge clk);
    env.ahb.quiesce();
    env.sb.classify(0);
    env.ahb.pause  = 0;
    env.ahb.enable = 0;
    for (int t = first; t < env.ahb.done.size(); t++) begin
      zmb_ahb_xfer x = env.ahb.done[t];
      if (x.write || x.resp || x.pin == null) continue;
      reads++;
      if (x.latency > l_idle) l_idle = x.latency;
      if (x.latency < best) best = x.latency;
    end
    $display("  idle reads %0d, latency %0d to %0d cycles", reads, best, l_idle);
    env.check(reads != 0, "no idle read to measure L_idle");
    env.check(l_idle == L_IDLE_NOMINAL && best == L_IDLE_NOMINAL, $sformatf(
              "idle read latency %0d..%0d, expected T_ACC + 1 = %0d", best, l_idle, L_IDLE_NOMINAL
              ));
  endtask

  task automatic add_over_erase(int m, bit [16:0] addr, int bit_index, int floor);
    zmb_flash_pkg::zmb_flash_fault fault = new(zmb_flash_pkg::FAULT_OE);
    fault.victim_addr = addr;
    fault.victim_bit  = bit_index;
    fault.floor       = floor;
    flash(m).add_fault(fault);
  endtask

  task automatic test_read_latency();
    int l_idle;
    int first_xfer;
    int first_log;
    int words[$];

    measure_idle_latency(l_idle);

    // Range in sectors 1 and 2, reads go to sectors 0 and 3
    env.cfg.start_addr     = word_address(1, 0, 0);
    env.cfg.size           = 2;
    env.cfg.spare[0]       = 64'h6;
    env.cfg.prog_width     = 16;
    env.cfg.soft_width     = 8;
    env.cfg.erase_width    = 12;
    env.cfg.erase_prescale = 1;
    apply_config();
    for (int w = 0; w < 32; w++) begin
      words.push_back(int'(word_address(0, 0, 0)) + w);
      words.push_back(int'(word_address(3, 0, 0)) + w);
    end
    for (int v = 0; v < 6; v++)
      add_over_erase(0, word_address(1 + v % 2, v, v % 4), 3 + 11 * v, -25 + 3 * v);

    first_xfer          = env.ahb.done.size();
    first_log           = flash(0).op_log.size();
    state_macro         = 0;
    state_log_on        = 1;
    env.ahb.macros      = '{0, 0, 0, 1};
    env.ahb.fixed_words = words;
    env.ahb.idle_max    = 4;
    env.ahb.enable      = 1;
    run_and_check(erase_element(8'h01));
    run_and_check(make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 5, 0, COUNT_GRAY, 0, 0, 8'h02));
    run_and_check(make_element(1, 1, OP_READ0, 0, 0, 0, 5, 0, COUNT_LFSR, 1, 0, 8'h03));
    run_and_check(erase_element(8'h04));
    run_and_check(make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 2, 1, COUNT_BINARY, 0, 0, 8'h05));
    env.ahb.enable = 0;
    env.ahb.quiesce();
    env.sb.classify(int'(env.cfg.macro));
    env.ahb.pause = 0;
    state_log_on  = 0;
    env.ahb.fixed_words.delete();
    flash(0).clear_faults();

    report_state_latency(l_idle, first_xfer);
    check_pulse_times(0, first_log, "read_latency");
    env.report_latency();
  endtask

  // ---------------------------------------------------------------------------
  // Same seed with and without traffic
  // ---------------------------------------------------------------------------
  zmb_flash_pkg::zmb_flash_fault compare_faults[$];

  function automatic void compare_cells();
    flash(0).clear_faults();
    flash(0).erase_all();
    foreach (compare_faults[i]) flash(0).add_fault(compare_faults[i]);
    flash(0).erase_all();
  endfunction

  // One pass over the March, returning the test operations and every result read back
  task automatic compare_pass(bit traffic, output string trace[$], output int split);
    bit failed_sweep_word;
    bit after_program;
    element_t elements[$];
    int first_op;
    int first_log;
    bit [31:0] status;
    bit [31:0] data;

    elements = '{
        erase_element(8'h11),
        make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 3, 0, COUNT_BINARY, 0, 0, 8'h12),
        make_element(1, 2, OP_READ0, OP_READ0, 0, 0, 3, 0, COUNT_GRAY, 1, 0, 8'h13),
        erase_element(8'h14)
    };
    trace.delete();
    compare_cells();
    env.control(CONTROL_HIST_CLEAR);
    foreach (env.hist[i]) env.hist[i] = 0;
    first_op = monitor0.ops.size();
    first_log = flash(0).op_log.size();
    env.ahb.enable = traffic;

    foreach (elements[k]) begin
      env.start_element(elements[k]);
      forever begin
        env.wait_halt_or_finish(status);
        if (status[STATUS_FINISH]) break;

        // An erase op runs on after a halting fail, so ERR is read once it ends
        env.checkpoint(0);
        for (int round = 0; round < 50 && env.model.step != STEP_NONE; round++) begin
          repeat (20) @(negedge clk);
          env.checkpoint(0);
        end
        env.read_reg(int'(REG_ERR_ADDR), data);
        $display("  halt in element %0d seen at cycle %0d, STATUS %08h, ERR_ADDR %08h", k,
                 env.apb.last_cycle, status, data);
        trace.push_back($sformatf("element %0d halt ERR_ADDR %08h", k, data));
        for (int i = 0; i < 3; i++) begin
          env.read_reg(int'(REG_ERR_DATA0) + i, data);
          trace.push_back($sformatf("element %0d halt ERR_DATA%0d %08h", k, i, data));
        end
        env.handle_halt();
      end
      env.check_end(status);
      trace.push_back($sformatf("element %0d status %08h", k, status));
      env.read_reg(int'(REG_ERR_ADDR), data);
      trace.push_back($sformatf("element %0d ERR_ADDR %08h", k, data));
      foreach (env.popped[i])
      trace.push_back($sformatf("element %0d log %0d %s", k, i, env.popped[i].sprint()));
    end
    env.ahb.enable = 0;
    env.ahb.quiesce();
    env.sb.classify(0);
    env.ahb.pause = 0;

    for (int i = 0; i < HIST_BINS; i++) begin
      env.read_reg(int'(REG_HIST_BASE) + i, data);
      trace.push_back($sformatf("HIST%0d %0d", i, data));
    end
    split = 0;
    failed_sweep_word = 0;
    after_program = 0;
    for (int i = first_op; i < monitor0.ops.size(); i++) begin
      zmb_pin_op op = monitor0.ops[i];
      if (op.functional) continue;

      // The sweep read issued behind a failing word is dropped, and traffic
      // can leave it out, so it is not compared
      if (failed_sweep_word && op.kind == PIN_READ && op.margin >= 2) begin
        failed_sweep_word = 0;
        continue;
      end
      failed_sweep_word = op.kind == PIN_READ && op.margin >= 2 && op.data != '1 && !after_program;
      after_program = op.kind == PIN_PROGRAM;

      if (op.pieces > 1 || op.suspends > 0) split++;
      trace.push_back($sformatf(
                      "op %0d %05h %018h margin %0d mass %0d cycles %0d",
                      op.kind,
                      op.addr,
                      op.data,
                      op.margin,
                      op.mass,
                      op.duration
                      ));
    end
    check_pulse_times(
        0, first_log, $sformatf(
        "%s_%s", env.cfg.halt_mode ? "halt" : "continue", traffic ? "traffic" : "quiet"));
  endtask

  task automatic compare_mode(bit halt_mode);
    string quiet[$];
    string busy[$];
    int quiet_split;
    int busy_split;
    int differences = 0;

    env.cfg.halt_mode = halt_mode;
    apply_config();
    compare_pass(0, quiet, quiet_split);
    compare_pass(1, busy, busy_split);
    env.check(quiet.size() == busy.size(), $sformatf(
              "%s mode: %0d trace entries without traffic, %0d with",
              halt_mode ? "halt" : "continue",
              quiet.size(),
              busy.size()
              ));
    // Only the first five differences are reported
    foreach (quiet[i])
      if (i < busy.size()) begin
        bit same = quiet[i] == busy[i];
        differences += !same;
        env.check(same || differences > 5, $sformatf(
                  "%s mode entry %0d: '%s' without traffic, '%s' with",
                  halt_mode ? "halt" : "continue",
                  i,
                  quiet[i],
                  busy[i]
                  ));
      end
    $display(
        "  %s mode: %0d trace entries, %0d differ, split pulses %0d without and %0d with traffic",
        halt_mode ? "halt" : "continue", quiet.size(), differences, quiet_split, busy_split);
    env.check(quiet_split == 0, "pulse split without traffic");
    env.check(busy_split != 0, "traffic never preempted a pulse, lengthen the pulses");
  endtask

  task automatic test_traffic_compare();
    zmb_fault_item fault = new(geometry);
    env.cfg.start_addr      = word_address(2, 0, 0);
    env.cfg.size            = 2;
    env.cfg.spare[0]        = 64'hC;
    env.cfg.prog_width      = 10;
    env.cfg.soft_width      = 5;
    env.cfg.erase_width     = 8;
    env.cfg.erase_prescale  = 1;
    env.cfg.prog_max        = 3;
    env.cfg.erase_max       = 2;
    env.cfg.soft_max        = 3;

    // Over-erased cells in sector 2, stuck cells in sector 3. Pattern 3 programs
    // bits 0 to 3, so a stuck-at-1 there fails the verify and a stuck-at-0 in
    // bits 4 to 7 fails the read.
    fault.sectors           = '{2};
    fault.stuck_weight      = 0;
    fault.over_erase_weight = 1;
    repeat (3) begin
      if (!fault.randomize()) env.error("fault: randomize() failed");
      compare_faults.push_back(fault.fault);
    end
    fault.sectors           = '{3};
    fault.stuck_weight      = 1;
    fault.over_erase_weight = 0;
    if (!fault.randomize() with {
          stuck_value == 1;
          victim_bit < 4;
        })
      env.error("fault: randomize() failed");
    compare_faults.push_back(fault.fault);
    if (!fault.randomize() with {
          stuck_value == 0;
          victim_bit >= 4 && victim_bit < 8;
        })
      env.error("fault: randomize() failed");
    compare_faults.push_back(fault.fault);
    foreach (compare_faults[i]) $display("  fault %s", compare_faults[i].to_string());

    env.ahb.macros      = '{0, 0, 1};
    env.ahb.idle_max    = 3;
    env.ahb.fixed_words = '{0, 3, 9, 22, 31, 33, 40, 63, 70, 101};
    compare_mode(0);
    compare_mode(1);
    env.ahb.fixed_words.delete();
    flash(0).clear_faults();
    env.report_latency();
  endtask

  // ---------------------------------------------------------------------------
  // Functional reads at the end of program, soft-program and erase pulses
  // ---------------------------------------------------------------------------
  // Address phase at offset cycles from the last cycle of the next pulse; a
  // read in the last cycle or later must leave the pulse whole.
  task automatic read_at_pulse_end(bit erase, int width, int offset, bit [16:0] word, string what);
    int unsigned start;
    int unsigned target;
    zmb_ahb_xfer x;
    zmb_flash_pkg::zmb_flash_op op;

    wait_pulse_rise(0, erase, 4000, start);
    if (start == 0) return;
    target  = start + width - 1 + offset;
    x       = new();
    x.macro = 0;
    x.word  = word;
    x.haddr = {10'd0, 2'd0, word, 3'd0};
    wait (cycle == target);
    env.ahb.address_phase = x;
    while (x.done_cycle == 0) @(negedge clk);

    // The pulse is logged once its last piece has ended
    op = null;
    for (int n = 0; n < 400 && op == null; n++) begin
      @(negedge clk);
      op = logged_pulse(0, start);
    end
    if (op == null) begin
      env.error($sformatf("%s pulse from cycle %0d never logged", what, start));
      return;
    end
    $display("  %s offset %0d: read address phase %0d, latency %0d, %s", what, offset,
             x.addr_cycle, x.latency, op.to_string());
    env.check(x.addr_cycle == target, $sformatf("%s: read not on cycle %0d", what, target));
    env.check(!x.resp && x.latency <= L_IDLE_NOMINAL + 4, $sformatf(
              "%s offset %0d: %s", what, offset, x.sprint()));
    env.check(op.pulse_cycles == width && !op.aborted, $sformatf(
              "%s offset %0d: time under pulse %0d, width %0d", what, offset, op.pulse_cycles, width
              ));
    env.check(offset < 0 || op.splits == 0, $sformatf(
              "%s offset %0d: a read in or after the last cycle split the pulse", what, offset));
    env.check(offset >= -1 || op.splits != 0, $sformatf(
              "%s offset %0d: the read did not preempt the pulse", what, offset));
  endtask

  task automatic test_pulse_end_reads();
    int offsets[$] = '{-3, -2, -1, 0, 1};
    bit [31:0] status;
    bit [16:0] outside = word_address(0, 2, 1);

    env.cfg.start_addr     = word_address(1, 0, 0);
    env.cfg.size           = 1;
    env.cfg.spare[0]       = 64'h2;
    env.cfg.prog_width     = 12;
    env.cfg.soft_width     = 9;
    env.cfg.erase_width    = 10;
    env.cfg.erase_prescale = 0;
    env.cfg.soft_max       = 4;
    apply_config();

    // Each erase element pulses once, then soft-programs the over-erased word
    foreach (offsets[k]) begin
      flash(0).clear_faults();
      add_over_erase(0, word_address(1, 3 + k, 2), 17 + k, -30);
      env.start_element(erase_element(8'h30 + k));
      read_at_pulse_end(1, env.cfg.erase_cycles(), offsets[k], outside, "erase");
      read_at_pulse_end(0, env.cfg.soft_cycles(), offsets[k], outside, "soft_program");
      env.wait_halt_or_finish(status);
      env.check_end(status);
    end
    flash(0).clear_faults();
    run_and_check(erase_element(8'h38));

    // One element, one read per program pulse
    env.start_element(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 4, 0, COUNT_BINARY, 0, 0, 8'h39));
    foreach (offsets[k])
      read_at_pulse_end(0, env.cfg.prog_cycles(), offsets[k], outside, "program");
    env.wait_halt_or_finish(status);
    env.check_end(status);
  endtask

  // ---------------------------------------------------------------------------
  // Reads to spare and other sectors during every element kind and halt
  // ---------------------------------------------------------------------------
  function automatic void count_spare_reads(int from, int unsigned first_cycle,
                                            int unsigned last_cycle, output int spare_errors,
                                            output int other_okay);
    spare_errors = 0;
    other_okay   = 0;
    for (int t = from; t < env.ahb.done.size(); t++) begin
      zmb_ahb_xfer x = env.ahb.done[t];
      int sector;
      if (x.write || x.reset_hit || x.macro != int'(env.cfg.macro)) continue;
      if (x.addr_cycle < first_cycle || x.addr_cycle > last_cycle) continue;
      if ((x.word >> geometry.addr_bits()) != 0) continue;
      if (env.sb.lock_state_any(x.macro, x.addr_cycle) != 1) continue;
      sector = geometry.sector_of(x.word);
      if (env.cfg.spare[x.macro][sector]) spare_errors += x.resp;
      else other_okay += !x.resp;
    end
  endfunction

  task automatic spare_reads_during(string kind, element_t e);
    int from = env.ahb.done.size();
    int unsigned first_cycle = cycle;
    int spare_errors;
    int other_okay;
    run_and_check(e);
    count_spare_reads(from, first_cycle, cycle, spare_errors, other_okay);
    $display("  reads during %s: spare sectors ERROR %0d, other sectors OKAY %0d", kind,
             spare_errors, other_okay);
    env.check(spare_errors != 0, $sformatf("no spare-sector read during %s", kind));
    env.check(other_okay != 0 || env.cfg.spare[env.cfg.macro] == 64'hF, $sformatf(
              "no other-sector read during %s", kind));
  endtask

  task automatic test_spare_reads();
    element_t e;
    bit [31:0] status;
    int from;
    int unsigned halt_from;
    int spare_errors;
    int other_okay;
    int halts = 0;

    env.cfg.start_addr     = word_address(1, 0, 0);
    env.cfg.size           = 2;
    env.cfg.spare[0]       = 64'h6;
    env.cfg.spare[1]       = 64'h9;
    env.cfg.erase_width    = 8;
    env.cfg.erase_prescale = 2;
    apply_config();
    env.ahb.macros   = '{0, 0, 1};
    env.ahb.idle_max = 3;
    env.ahb.enable   = 1;

    spare_reads_during("erase", erase_element(8'h40));
    spare_reads_during("read_program", make_element(
                       0, 2, OP_READ1, OP_PROGRAM, 0, 0, 6, 0, COUNT_GRAY, 0, 0, 8'h41));
    spare_reads_during("program", make_element(
                       1, 1, OP_PROGRAM, 0, 0, 0, 6, 0, COUNT_BINARY, 1, 0, 8'h42));
    spare_reads_during("read", make_element(
                       0, 2, OP_READ0, OP_READ0, 0, 0, 6, 0, COUNT_LFSR, 0, 0, 8'h43));
    env.cfg.spare[0] = 64'hF;
    apply_config();
    spare_reads_during("mass_erase", make_element(
                       0, 1, OP_ERASE, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 1, 8'h44));
    env.cfg.spare[0] = 64'h6;
    apply_config();

    // Halted with traffic going on
    env.cfg.halt_mode = 1;
    apply_config();
    stuck_cell(0, word_address(1, 4, 1), 30, 0);
    stuck_cell(0, word_address(2, 6, 3), 50, 0);
    e    = make_element(0, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h45);
    from = env.ahb.done.size();
    env.start_element(e);
    forever begin
      env.wait_halt_or_finish(status);
      if (status[STATUS_FINISH]) break;
      halts++;
      halt_from = cycle;
      repeat (150) @(negedge clk);
      env.handle_halt();
      count_spare_reads(from, halt_from, halt_from + 150, spare_errors, other_okay);
      $display("  reads during halt %0d: spare sectors ERROR %0d, other sectors OKAY %0d", halts,
               spare_errors, other_okay);
      env.check(spare_errors != 0 && other_okay != 0,
                "halt: reads to spare and other sectors both expected");
    end
    env.check_end(status);
    env.check(halts == 2, $sformatf("%0d halts, expected 2", halts));
    env.ahb.enable = 0;
    flash(0).clear_faults();
  endtask

  // ---------------------------------------------------------------------------
  // Spare map writes while a destructive element holds the lock
  // ---------------------------------------------------------------------------
  task automatic spare_write_checks(string where);
    bit [31:0] status_before;
    bit [31:0] status_after;
    bit [31:0] data;
    env.read_reg(int'(REG_STATUS), status_before);
    env.check(status_before[STATUS_BUSY], $sformatf("%s: WIR not locked", where));
    env.write_reg(APB_SPARE_BASE, 32'hFFFF_FFFF, 1);
    env.write_reg(APB_SPARE_BASE + 1, 32'h1, 1);
    env.write_reg(APB_SPARE_BASE + 2, 32'h5, 0);
    env.read_reg(APB_SPARE_BASE, data);
    env.check(data == env.cfg.spare[0][31:0], $sformatf(
              "%s: refused spare write changed SPARE_LO[0] to %08h", where, data));
    env.read_reg(APB_SPARE_BASE + 1, data);
    env.check(data == env.cfg.spare[0][63:32], $sformatf(
              "%s: refused spare write changed SPARE_HI[0] to %08h", where, data));
    env.read_reg(APB_SPARE_BASE + 2, data);
    env.check(data == 32'h5, $sformatf("%s: SPARE_LO[1] reads %08h after a write", where, data));
    env.write_reg(APB_SPARE_BASE + 2, env.cfg.spare[1][31:0], 0);

    // Spare map refusals are not configuration writes, so the sticky flag stays
    env.read_reg(int'(REG_STATUS), status_after);
    env.check(status_after[STATUS_REFUSED] == status_before[STATUS_REFUSED], $sformatf(
              "%s: a refused spare write changed the refused flag", where));
    $display("  %s: spare map of macro 0 refused, macro 1 accepted", where);
  endtask

  task automatic test_spare_locked();
    bit [31:0] status;
    int unsigned seen;
    element_t e;

    env.cfg.start_addr     = word_address(1, 0, 0);
    env.cfg.size           = 2;
    env.cfg.spare[0]       = 64'h6;
    env.cfg.spare[1]       = 64'h3;
    env.cfg.prog_width     = 30;
    env.cfg.erase_width    = 40;
    env.cfg.erase_prescale = 1;
    apply_config();
    env.ahb.macros = '{0, 1};
    env.ahb.enable = 1;
    run_and_check(erase_element(8'h50));

    // Running program element
    env.start_element(make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 1, 0, COUNT_BINARY, 0, 0, 8'h51
                      ));
    wait_pins(0, "prog", 2000, seen);
    spare_write_checks("running program");
    env.wait_halt_or_finish(status);
    env.check_end(status);

    // Running erase element
    env.start_element(erase_element(8'h52));
    wait_pins(0, "erase", 2000, seen);
    spare_write_checks("running erase");
    env.wait_halt_or_finish(status);
    env.check_end(status);

    // Halted program element: a stuck erased cell under a programmed bit fails the verify
    env.cfg.halt_mode = 1;
    env.cfg.prog_max  = 2;
    apply_config();
    stuck_cell(0, word_address(2, 1, 1), 0, 1);
    e = make_element(0, 1, OP_PROGRAM, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h53);
    env.start_element(e);
    env.wait_halt_or_finish(status);
    env.check(status[STATUS_HALTED], "program fail did not halt");
    if (status[STATUS_HALTED]) begin
      spare_write_checks("halted");
      env.handle_halt();
      env.wait_halt_or_finish(status);
    end
    env.check_end(status);

    // Unlocked again
    env.write_reg(APB_SPARE_BASE, 32'h7, 0);
    env.cfg.spare[0] = 64'h7;
    env.ahb.enable   = 0;
    flash(0).clear_faults();
  endtask

  // ---------------------------------------------------------------------------
  // Stuck busy on macro 1 after a program pulse
  // ---------------------------------------------------------------------------
  task automatic test_stuck_busy();
    bit [31:0] status;
    bit [31:0] data;
    element_t e;
    zmb_ahb_xfer x;
    zmb_pin_op pulse;
    int first;
    int unsigned finish_seen;
    zmb_flash_pkg::zmb_flash_array stuck_macro;

    env.cfg.macro      = 1;
    env.cfg.start_addr = word_address(0, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h2;
    env.cfg.spare[1]   = 64'h1;
    apply_config();
    run_and_check(erase_element(8'h60));

    // The first program pulse never leaves busy
    stuck_macro = flash(1);
    stuck_macro.stuck_busy_after_program = 1;
    first = monitor1.ops.size();
    e = make_element(0, 1, OP_PROGRAM, 0, 0, 0, 2, 0, COUNT_BINARY, 0, 0, 8'h61);
    env.start_element(e);
    env.wait_halt_or_finish(status);
    finish_seen = env.apb.last_cycle;
    env.check(flash(1).busy_stuck && flash_busy[1] === 1'b1,
              "busy of macro 1 not stuck when the command ended");
    pulse = null;
    for (int i = first; i < monitor1.ops.size(); i++)
      if (monitor1.ops[i].kind == PIN_PROGRAM) pulse = monitor1.ops[i];
    env.check(
        pulse != null && test_pin_ops(monitor1, first) == 1, $sformatf(
        "%0d test operations on macro 1, one program pulse expected", test_pin_ops(monitor1, first)
        ));
    if (pulse != null && test_pin_ops(monitor1, first) == 1) begin
      $display("TARGET stuck_busy_end pulse_end=%0d lock_released_by=%0d watchdog=%0d %s",
               pulse.last, finish_seen, WATCHDOG_LIMIT,
               (finish_seen - pulse.last <= WATCHDOG_LIMIT + 32) ? "PASS" : "FAIL");
      env.check(finish_seen - pulse.last <= WATCHDOG_LIMIT + 32,
                "command not ended by the busy watchdog");
    end
    env.checkpoint(0);
    env.model.timeout();
    env.check_end(status, END_TIMEOUT);
    env.check(env.model.fails.size() == 1 && env.model.fails[0].fail_type == FAIL_TIMEOUT,
              "one TIMEOUT fail expected");

    // A functional read waiting on the stuck macro gets ERROR, the other macro is served
    env.ahb.single(1, word_address(2, 0, 1), 0, x);
    x.expect_error = 1;
    env.check(x.resp, "read of the stuck macro got OKAY");
    env.ahb.single(0, word_address(2, 0, 1), 0, x);
    env.check(!x.resp, "read of macro 0 got ERROR while macro 1 is stuck");

    // A command on macro 0 runs normally
    env.cfg.macro      = 0;
    env.cfg.start_addr = word_address(1, 0, 0);
    apply_config();
    march_on_range(2, 1, 8'h62);

    // Macro 1 again: the first access times out, nothing reaches its pins
    env.cfg.macro      = 1;
    env.cfg.start_addr = word_address(0, 0, 0);
    apply_config();
    first = monitor1.ops.size();
    e = make_element(0, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'h63);
    env.start_element(e);
    env.wait_halt_or_finish(status);
    env.checkpoint(0);
    env.check(test_pin_ops(monitor1, first) == 0, "operation issued on the stuck macro");
    env.model.timeout();
    env.check_end(status, END_TIMEOUT);

    // Released: macro 1 works again
    stuck_macro.busy_stuck = 0;
    repeat (4) @(negedge clk);
    run_and_check(make_element(0, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_GRAY, 0, 0, 8'h64));
    env.read_reg(int'(REG_STATUS), data);
    $display("  after release: %0d fails on macro 1, STATUS %08h", env.model.fails.size(), data);
    env.cfg.macro = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Abort while the functional port holds a suspended erase
  // ---------------------------------------------------------------------------
  task automatic test_abort_held_erase();
    bit [31:0] status;
    bit [31:0] data;
    int unsigned seen;
    int unsigned abort_cycle;
    int unsigned erase_fall;
    int unsigned last_functional;
    zmb_flash_pkg::zmb_flash_op op;

    env.cfg.start_addr     = word_address(1, 0, 0);
    env.cfg.size           = 1;
    env.cfg.spare[0]       = 64'h2;
    env.cfg.erase_width    = 60;
    env.cfg.erase_prescale = 1;
    apply_config();
    env.ahb.macros           = '{0};
    env.ahb.fixed_words      = '{3, 17, 30, 101};
    env.ahb.back_to_back_pct = 100;

    env.start_element(erase_element(8'h70));
    wait_pins(0, "erase", 2000, seen);
    repeat ($urandom_range(40, 5)) @(negedge clk);
    env.ahb.enable = 1;
    wait_pins(0, "parked", 200, seen);
    repeat ($urandom_range(12, 2)) @(negedge clk);
    env.control(CONTROL_ABORT);
    abort_cycle = env.apb.last_cycle;

    // The test keeps its pins while the port holds the macro
    for (int n = 0; n < 80; n++) begin
      @(negedge clk);
      if (flash_erase[0] !== 1'b1 || flash_suspend[0] !== 1'b1) begin
        env.error($sformatf(
                  "cycle %0d: erase or suspend changed while the port holds the macro", cycle));
        break;
      end
      if (n == 40) begin
        env.read_reg(int'(REG_STATUS), data);
        env.check(data[STATUS_BUSY] && !data[STATUS_FINISH], $sformatf(
                  "STATUS %08h: abort ended while the port holds the macro", data));
      end
    end
    env.ahb.enable = 0;
    env.wait_halt_or_finish(status);
    env.checkpoint(1);

    // The erase falls after the last functional read, suspend stays until busy is low
    erase_fall = 0;
    last_functional = 0;
    foreach (monitor0.ops[i]) begin
      if (monitor0.ops[i].kind == PIN_ERASE && !monitor0.ops[i].functional)
        erase_fall = monitor0.ops[i].last;
      if (monitor0.ops[i].kind == PIN_READ && monitor0.ops[i].functional &&
          monitor0.ops[i].last > last_functional)
        last_functional = monitor0.ops[i].last;
    end
    op = last_logged(0, zmb_flash_pkg::FLASH_ERASE);
    $display("  abort at %0d, last functional read ends %0d, erase %s", abort_cycle,
             last_functional, op == null ? "not logged" : op.to_string());
    env.check(op != null && op.aborted && op.end_cycle >= abort_cycle,
              "aborted erase not recorded by the model");
    env.check(op == null || op.start_cycle <= abort_cycle, "erase logged after the abort is new");
    env.check_end(status, END_ABORTED, 1);

    env.ahb.back_to_back_pct = 30;
    env.ahb.fixed_words.delete();
    set_fast_widths();
    apply_config();
    march_on_range(3, 0, 8'h71);
  endtask

  // ---------------------------------------------------------------------------
  // Test channel of a macro left by the command while a functional read runs
  // ---------------------------------------------------------------------------
  task automatic test_macro_switch();
    int errors_before;
    env.cfg.start_addr = word_address(1, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h2;
    env.cfg.spare[1]   = 64'h2;
    apply_config();

    // Inverse pattern 0 leaves all ones on the test write data of both macros
    march_on_range(0, 1, 8'h80);
    env.cfg.macro = 1;
    apply_config();
    march_on_range(0, 1, 8'h84);

    // Move the test channel between the macros under back-to-back reads
    errors_before            = int'(flash(0).protocol_errors + flash(1).protocol_errors);
    env.ahb.macros           = '{0};
    env.ahb.fixed_words      = '{2, 7, 11, 100};
    env.ahb.back_to_back_pct = 100;
    env.ahb.enable           = 1;
    for (int n = 0; n < 12; n++) begin
      repeat ($urandom_range(10, 3)) @(negedge clk);
      env.cfg.macro = 2'(n % 2);
      env.write_reg(int'(REG_MACRO), n % 2);
    end
    repeat (20) @(negedge clk);
    env.ahb.enable = 0;
    env.ahb.back_to_back_pct = 30;
    env.ahb.fixed_words.delete();
    env.checkpoint(0);
    env.check(int'(flash(0).protocol_errors + flash(1).protocol_errors) == errors_before,
              "macro pins changed under a functional read when the test channel moved");
  endtask

  // ---------------------------------------------------------------------------
  // Reset during pulses, suspends and verify reads
  // ---------------------------------------------------------------------------
  // Nothing may reach the test macro after a reset until a new command
  task automatic expect_no_test_ops(int cycles, string where);
    int first = monitor0.ops.size();
    repeat (cycles) @(negedge clk);
    env.ahb.quiesce();
    env.sb.classify(0);
    env.ahb.pause = 0;
    env.check(test_pin_ops(monitor0, first) == 0, $sformatf(
              "%s: test operation after the reset", where));
    env.skip_ops();
  endtask

  task automatic expect_aborted(zmb_flash_pkg::flash_op_kind_e kind, int unsigned reset_cycle,
                                string where);
    zmb_flash_pkg::zmb_flash_op op = last_logged(0, kind);
    bit ok = op != null && op.aborted && op.end_cycle + 2 >= reset_cycle &&
        op.end_cycle <= reset_cycle + 2;
    env.check(ok, $sformatf(
              "%s: no aborted pulse ending at the reset in cycle %0d: %s",
              where,
              reset_cycle,
              op == null ? "none" : op.to_string()
              ));
    if (ok) $display("  %s: %s", where, op.to_string());
  endtask

  task automatic test_reset_pulses();
    int unsigned seen;
    int unsigned reset_cycle;
    bit previous;

    env.cfg.start_addr     = word_address(1, 0, 0);
    env.cfg.size           = 2;
    env.cfg.spare[0]       = 64'h6;
    env.cfg.prog_width     = 30;
    env.cfg.erase_width    = 40;
    env.cfg.erase_prescale = 1;
    apply_config();
    env.ahb.macros      = '{0};
    env.ahb.fixed_words = '{1, 6, 29, 97, 120};

    // Erase pulse, then the erase is never resumed
    for (int n = 0; n < 3; n++) begin
      env.start_element(erase_element(8'h90 + n));
      wait_pins(0, "erase", 2000, seen);
      repeat ($urandom_range(70, 1)) @(negedge clk);
      reset_cycle = cycle;
      reset_now($urandom_range(6, 1));
      expect_aborted(zmb_flash_pkg::FLASH_ERASE, reset_cycle, "reset in an erase pulse");
      expect_no_test_ops(150, "erase pulse");
      expect_idle_status("erase pulse");
    end

    // Suspended erase held by back-to-back functional reads
    env.ahb.back_to_back_pct = 100;
    for (int n = 0; n < 2; n++) begin
      env.start_element(erase_element(8'h94 + n));
      wait_pins(0, "erase", 2000, seen);
      repeat ($urandom_range(40, 1)) @(negedge clk);
      env.ahb.enable = 1;
      wait_pins(0, "parked", 200, seen);
      repeat ($urandom_range(8, 0)) @(negedge clk);
      reset_cycle = cycle;
      reset_now($urandom_range(5, 1));
      env.ahb.enable = 0;
      expect_aborted(zmb_flash_pkg::FLASH_ERASE, reset_cycle, "reset in a suspended erase");
      expect_no_test_ops(150, "suspended erase");
    end
    env.ahb.back_to_back_pct = 30;

    // Program pulse: address, data and margin held while busy
    for (int n = 0; n < 3; n++) begin
      run_and_check(erase_element(8'h98));
      env.start_element(make_element(
                        0, 2, OP_READ1, OP_PROGRAM, 0, 0, 3, 0, COUNT_BINARY, 0, 0, 8'h99));
      wait_pins(0, "prog", 2000, seen);
      repeat ($urandom_range(25, 0)) @(negedge clk);
      reset_cycle = cycle;
      reset_now($urandom_range(4, 1));
      expect_aborted(zmb_flash_pkg::FLASH_PROGRAM, reset_cycle, "reset in a program pulse");
      expect_no_test_ops(100, "program pulse");
    end

    // Program verify read cut by the reset
    run_and_check(erase_element(8'h9A));
    env.start_element(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 3, 0, COUNT_BINARY, 0, 0, 8'h9B));
    previous = 1;
    for (int n = 0; n < 4000; n++) begin
      bit now;
      @(negedge clk);
      now = flash_read[0] === 1'b1 && flash_margin[0] == MARGIN_PROGRAM_VERIFY;
      if (now && !previous) break;
      previous = now;
    end
    reset_cycle = cycle;
    reset_here(2);
    $display("  reset asserted in the first cycle of a verify read, cycle %0d", reset_cycle);
    expect_no_test_ops(100, "program verify");

    // Suspend just raised by a functional read, reset 0 to 2 cycles later
    for (int delay = 0; delay < 3; delay++) begin
      zmb_ahb_xfer x;
      run_and_check(erase_element(8'h9C));
      env.start_element(erase_element(8'h9D));
      wait_pins(0, "erase", 2000, seen);
      repeat ($urandom_range(30, 2)) @(negedge clk);
      x                     = new();
      x.macro               = 0;
      x.word                = word_address(0, 1, 1);
      x.haddr               = {10'd0, 2'd0, x.word, 3'd0};
      env.ahb.address_phase = x;
      previous              = flash_suspend[0] === 1'b1;
      for (int n = 0; n < 100; n++) begin
        @(negedge clk);
        if (flash_suspend[0] === 1'b1 && !previous) break;
        previous = flash_suspend[0] === 1'b1;
      end
      repeat (delay) @(negedge clk);
      reset_cycle = cycle;
      reset_here(4);
      $display("  reset %0d cycles after suspend rose, cycle %0d: %s", delay, reset_cycle,
               x.sprint());
      expect_aborted(zmb_flash_pkg::FLASH_ERASE, reset_cycle, "reset after a suspend");
      expect_no_test_ops(100, "suspend");
    end
    env.ahb.fixed_words.delete();

    set_fast_widths();
    apply_config();
    march_on_range(4, 0, 8'h9E);
  endtask

  // ---------------------------------------------------------------------------
  // Bus accesses around reset
  // ---------------------------------------------------------------------------
  task automatic apb_at(int unsigned setup_cycle, bit write, int index, bit [31:0] wdata,
                        output bit [31:0] rdata, output bit slverr);
    wait (cycle == setup_cycle);
    env.apb.access(write, index, wdata, 4'hF, rdata, slverr);
  endtask

  task automatic test_reset_ports();
    bit [31:0] data;
    bit slverr;
    int unsigned base;
    int length = 4;

    env.apb.max_gap = 0;

    // APB writes with the access phase in the first and in the last reset cycle
    for (int position = 0; position < length; position += length - 1) begin
      base = cycle + 4;
      fork
        begin
          wait (cycle == base);
          reset_dut(length);
        end
        apb_at(base + position - 1, 1, int'(REG_SIZE), 5, data, slverr);
      join
      env.check(slverr, $sformatf("APB write in reset cycle %0d without PSLVERR", position));
      expect_reg(int'(REG_SIZE), 1, "APB write in reset");
    end

    // Spare map and command writes in reset have no effect
    env.write_reg(APB_ELEMENT_STAGE, make_element(
                  0, 1, OP_READ1, 0, 0, 0, 0, 0, COUNT_BINARY, 0, 0, 8'hA0));
    base = cycle + 4;
    fork
      begin
        wait (cycle == base);
        reset_dut(6);
      end
      begin
        apb_at(base, 1, APB_SPARE_BASE, 32'hF, data, slverr);
        env.check(slverr, "spare map write in reset without PSLVERR");
        apb_at(base + 2, 1, APB_COMMAND, 1, data, slverr);
        env.check(slverr, "NEW_COMMAND in reset without PSLVERR");
      end
    join
    expect_reg(APB_SPARE_BASE, 0, "spare map write in reset");
    expect_idle_status("NEW_COMMAND in reset");
    expect_no_test_ops(100, "NEW_COMMAND in reset");

    // APB read and write in the first cycle after reset
    base = cycle + 4;
    fork
      begin
        wait (cycle == base);
        reset_dut(length);
      end
      begin
        apb_at(base + length, 0, APB_INFO, 0, data, slverr);
        env.check(data == 32'h0102_3202 && !slverr, $sformatf(
                  "INFO read in the first cycle after reset: %08h %0d", data, slverr));
      end
    join
    base = cycle + 4;
    fork
      begin
        wait (cycle == base);
        reset_dut(length);
      end
      begin
        apb_at(base + length, 1, int'(REG_SIZE), 3, data, slverr);
        env.check(!slverr, "write in the first cycle after reset got PSLVERR");
      end
    join
    expect_reg(int'(REG_SIZE), 3, "write in the first cycle after reset");
    env.apb.max_gap = 3;

    // AHB: data phase ending before reset, meeting it in its last cycle, address
    // phase in the last reset cycle, and in the first cycle after
    reset_with_transfer(length, -(L_IDLE_NOMINAL + 1), 17'h21, 0);
    reset_with_transfer(length, -L_IDLE_NOMINAL, 17'h22, 1);
    reset_with_transfer(length, -1, 17'h23, 1);
    reset_with_transfer(length, 0, 17'h24, 1);
    reset_with_transfer(length, length - 1, 17'h25, 1);
    reset_with_transfer(length, length, 17'h26, 0);
    reset_with_transfer(1, 0, 17'h27, 1);
    reset_with_transfer(1, 1, 17'h28, 0);
    env.ahb.quiesce();
    env.sb.classify(0);
    env.ahb.pause = 0;

    // A command after all this runs normally
    apply_config();
    env.cfg.start_addr = word_address(2, 0, 0);
    env.cfg.size       = 1;
    env.cfg.spare[0]   = 64'h4;
    apply_config();
    march_on_range(1, 1, 8'hA1);
  endtask

  // ---------------------------------------------------------------------------
  // Reset at random points under traffic
  // ---------------------------------------------------------------------------
  task automatic test_reset_random();
    int resets = 8;
    element_t steps[$];
    zmb_reset_item reset = new();
    void'($value$plusargs("RESETS=%d", resets));

    env.cfg.start_addr     = word_address(0, 0, 0);
    env.cfg.size           = 2;
    env.cfg.spare[0]       = 64'h3;
    env.cfg.spare[1]       = 64'h1;
    env.cfg.prog_width     = 12;
    env.cfg.erase_width    = 10;
    env.cfg.erase_prescale = 1;
    apply_config();
    env.ahb.macros = '{0, 0, 1};
    env.ahb.idle_max = 3;
    env.ahb.enable = 1;
    steps = '{
        erase_element(8'hB0),
        make_element(0, 2, OP_READ1, OP_PROGRAM, 0, 0, 5, 1, COUNT_GRAY, 0, 0, 8'hB1),
        make_element(1, 1, OP_READ0, 0, 0, 0, 5, 1, COUNT_LFSR, 1, 0, 8'hB2)
    };
    reset.steps = steps.size();
    for (int n = 0; n < resets; n++) begin
      int unsigned reset_cycle;
      int unsigned target;
      int unsigned last_busy;
      int length;
      int stop;
      bit slverr;
      bit [31:0] data;
      if (!reset.randomize()) env.error("reset: randomize() failed");
      length = int'(reset.length);
      stop   = int'(reset.step);

      // Complete the steps before the one cut by the reset
      for (int k = 0; k < stop; k++) run_and_check(steps[k]);
      env.start_element(steps[stop]);

      // Poll STATUS until the reset so that the lock window stays known
      target    = cycle + reset.delay;
      last_busy = cycle;
      while (cycle < target) begin
        env.read_reg(int'(REG_STATUS), data);
        if (data[STATUS_BUSY]) last_busy = env.apb.last_cycle;
        else if (env.sb.lock_to[env.lock_window] == 32'hFFFF_FFFF) begin
          env.sb.lock_to[env.lock_window]   = env.apb.last_cycle;
          env.sb.lock_seen[env.lock_window] = last_busy;
        end
      end
      reset_cycle = cycle;
      slverr      = 1;
      if (reset.apb_in_reset()) begin
        env.apb.max_gap = 0;
        fork
          reset_dut(length);
          begin
            @(negedge clk);
            env.apb.write(int'(REG_MODE), 1, slverr);
          end
        join
        env.apb.max_gap = 3;
      end else reset_dut(length);
      $display("  reset %0d: %0d cycles from cycle %0d in element %0d", n, length, reset_cycle,
               stop);
      env.check(slverr, "APB write in reset completed without PSLVERR");
      env.read_reg(int'(REG_MODE), data);
      env.check(data == 0, $sformatf("MODE %0d after reset", data));
      env.read_reg(int'(REG_STATUS), data);
      env.check(data[15:0] == 0, $sformatf("STATUS %08h after reset", data));
      recover_after_reset(reset_cycle, length);
    end
    foreach (steps[k]) run_and_check(steps[k]);
    env.ahb.enable = 0;
    env.report_latency();
  endtask

  // ---------------------------------------------------------------------------
  // Reset in high-voltage recovery
  // ---------------------------------------------------------------------------
  task automatic test_reset_recovery();
    int unsigned seen;
    int unsigned reset_cycle;
    bit previous;

    env.cfg.start_addr     = word_address(3, 0, 0);
    env.cfg.size           = 1;
    env.cfg.spare[0]       = 64'h8;
    env.cfg.prog_width     = 8;
    env.cfg.erase_width    = 30;
    env.cfg.erase_prescale = 0;
    apply_config();

    // Reset in every cycle of a program pulse and of its recovery
    for (int offset = 0; offset < env.cfg.prog_cycles() + T_HV + 1; offset++) begin
      run_and_check(erase_element(8'hC0));
      env.start_element(make_element(0, 1, OP_PROGRAM, 0, 0, 0, 7, 1, COUNT_BINARY, 0, 0, 8'hC1));
      wait_pins(0, "prog", 2000, seen);
      repeat (offset) @(negedge clk);
      reset_cycle = cycle;
      reset_then_read(1 + offset % 3, word_address(0, offset % 8, 1));
      expect_no_test_ops(40, "program recovery");
    end

    // Reset in every cycle of the suspend recovery
    for (int delay = 0; delay <= T_HV + 1; delay++) begin
      zmb_ahb_xfer x;
      env.start_element(erase_element(8'hC2));
      wait_pins(0, "erase", 2000, seen);
      repeat (5 + delay) @(negedge clk);
      x                     = new();
      x.macro               = 0;
      x.word                = word_address(0, 5, 3);
      x.haddr               = {10'd0, 2'd0, x.word, 3'd0};
      env.ahb.address_phase = x;
      previous              = flash_suspend[0] === 1'b1;
      for (int n = 0; n < 100; n++) begin
        @(negedge clk);
        if (flash_suspend[0] === 1'b1 && !previous) break;
        previous = flash_suspend[0] === 1'b1;
      end
      repeat (delay) @(negedge clk);
      reset_cycle = cycle;
      reset_then_read(1 + delay % 2, word_address(0, 6, delay));
      expect_aborted(zmb_flash_pkg::FLASH_ERASE, reset_cycle, "reset in suspend recovery");
      expect_no_test_ops(40, "suspend recovery");
    end
    set_fast_widths();
    apply_config();
    march_on_range(6, 1, 8'hC3);
  endtask

  // ---------------------------------------------------------------------------
  // Driver test, built only with the C driver of its own file list
  // ---------------------------------------------------------------------------
`ifdef ZMB_DRIVER_TEST
  `include "tb_shared_driver.svh"
`endif

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    int errors;

    cycle       = 0;
    cycle_limit = 400000;
    rst_n       = 0;
    busy_force  = '0;
    void'($value$plusargs("WATCHDOG=%d", cycle_limit));
    verbose = $test$plusargs("VERBOSE");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "march_short";

    geometry = new(N_MACROS, SECTOR_BITS, ROW_BITS, COL_BITS, T_ACC, WATCHDOG_LIMIT);
    env      = new(geometry, apb_bus, ahb_bus);
    monitor0 = new(g_macro[0].pins, 0, T_ACC);
    monitor1 = new(g_macro[1].pins, 1, T_ACC);
    env.add_monitor(monitor0);
    env.add_monitor(monitor1);
    env.apb.init();
    env.ahb.init();

    repeat (6) @(negedge clk);
    rst_n = 1;
    repeat (T_HV + 2) @(negedge clk);
    fork
      env.ahb.run();
      monitor0.run();
      monitor1.run();
    join_none
    repeat (4) @(negedge clk);
    set_fast_widths();

    $display("TEST %s: seed run started", test_name);
    case (test_name)
      "march_short":      test_march_short();
      "refusals":         test_refusals();
      "down_last_fail":   test_down_last_fail();
      "full_log":         test_full_log();
      "background72":     test_background72();
      "read_rate":        test_read_rate();
      "over_erase":       test_over_erase();
      "prog_disturb":     test_prog_disturb();
      "halt":             test_halt();
      "abort":            test_abort();
      "ahb_traffic":      test_ahb_traffic();
      "random_elements":  test_random_elements();
      "reset_traffic":    test_reset_traffic();
      "timeout":          test_timeout();
      "mass_erase":       test_mass_erase();
      "erase_last_cycle": test_erase_last_cycle();
      "registers":        test_registers();
      "halt_traffic":     test_halt_traffic();
      "pulse_loops":      test_pulse_loops();
      "read_latency":     test_read_latency();
      "traffic_compare":  test_traffic_compare();
      "pulse_end_reads":  test_pulse_end_reads();
      "spare_reads":      test_spare_reads();
      "spare_locked":     test_spare_locked();
      "stuck_busy":       test_stuck_busy();
      "abort_held_erase": test_abort_held_erase();
      "macro_switch":     test_macro_switch();
      "reset_pulses":     test_reset_pulses();
      "reset_ports":      test_reset_ports();
      "reset_random":     test_reset_random();
      "reset_recovery":   test_reset_recovery();
`ifdef ZMB_DRIVER_TEST
      "driver":           test_driver();
`endif
      default:            env.error($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(negedge clk);
    if ($test$plusargs("DUMP_AHB"))
      foreach (env.ahb.done[i]) $display("%s", env.ahb.done[i].sprint());
    env.finish_test(test_name);
    errors = env.error_count();
    for (int m = 0; m < N_MACROS; m++) errors += int'(flash(m).protocol_errors);
    if (errors == 0) begin
      $display("TEST PASSED (%0d checks)", env.check_count());
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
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

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Placed last so that the random streams of the processes above do not move
  tb_shared_cover #(
      .N_MACROS(N_MACROS)
  ) u_cover (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (apb_bus.psel),
      .penable         (apb_bus.penable),
      .pwrite          (apb_bus.pwrite),
      .paddr           (apb_bus.paddr),
      .pwdata          (apb_bus.pwdata),
      .prdata          (apb_bus.prdata),
      .pready          (apb_bus.pready),
      .pslverr         (apb_bus.pslverr),
      .hsel            (ahb_bus.hsel),
      .haddr           (ahb_bus.haddr),
      .htrans          (ahb_bus.htrans),
      .hwrite          (ahb_bus.hwrite),
      .hready          (ahb_bus.hready),
      .hreadyout       (ahb_bus.hreadyout),
      .hresp           (ahb_bus.hresp),
      .flash_addr      (flash_addr),
      .flash_read      (flash_read),
      .flash_margin    (flash_margin),
      .flash_prog      (flash_prog),
      .flash_erase     (flash_erase),
      .flash_erase_mass(flash_erase_mass),
      .flash_suspend   (flash_suspend),
      .flash_busy      (flash_busy)
  );

  // Outputs known outside reset
  bind zmb_shared_top tb_known_outputs #(
      .N_MACROS(N_MACROS),
      .SHARED  (1'b1)
  ) u_known_outputs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .apb_access      (i_psel && i_penable),
      .apb_read        (!i_pwrite),
      .prdata          (o_prdata),
      .apb_lines       ({o_pready, o_pslverr, o_irq}),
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
      .system_lines    (5'd0),
      .rsp_valid       (1'b0),
      .response        (33'd0)
  );

endmodule
