// =============================================================================
// tb_scan_repair_top.sv: harness of the scan and repair block
// =============================================================================

module tb_scan_repair_top #(
    parameter int BUS_WIDTH        = 16,
    parameter int N_CORES          = 2,
    parameter int MAX_CHAINS       = 4,
    parameter int N_SRAMS          = 4,
    parameter int SRAM_REPAIR_BITS = 27,
    parameter int FUSE_BITS        = 256,
    parameter int T_FUSE_ACC       = 2,
    parameter int WATCHDOG_LIMIT   = 256,
    parameter int T_FUSE_REC       = 4,
    parameter int T_SETUP_MIN      = 4,
    parameter int T_HOLD_MIN       = 4,
    parameter int PULSE_MIN        = 4,
    parameter int MAX_LENGTH       = 32
);
  import zmb_sn_pkg::*;
  import zmb_repair_pkg::*;
  import tb_sn_pkg::*;
  import tb_sn_model_pkg::*;
  import tb_repair_model_pkg::*;

  localparam int CHAIN_BITS = N_SRAMS * SRAM_REPAIR_BITS;
  localparam int HW = 32 / BUS_WIDTH;
  localparam int LATENCY = N_CORES + 2;
  localparam int SAMPLE_OFFSET = 4;
  localparam int DEFAULT_CYCLES = 3_000_000;
  localparam int REPORT_LIMIT = 20;

  // ---------------------------------------------------------------------------
  // Clock, pins and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  tb_sn_if sn (.clk(clk));

  logic       [BUS_WIDTH-1:0]                       sn_data;
  logic       [BUS_WIDTH-1:0]                       out_data;
  logic       [  N_CORES-1:0]                       core_scan_enable;
  logic       [  N_CORES-1:0]                       core_shift;
  logic       [  N_CORES-1:0]                       core_capture;
  logic       [  N_CORES-1:0]                       core_update;
  logic       [  N_CORES-1:0][      MAX_CHAINS-1:0] core_scan_in;
  logic       [  N_CORES-1:0][      MAX_CHAINS-1:0] core_scan_out;
  logic       [  N_SRAMS-1:0][SRAM_REPAIR_BITS-1:0] sram_repair;
  fuse_addr_t                                       fuse_addr;
  logic                                             fuse_read;
  logic                                             fuse_margin;
  fuse_word_t                                       fuse_rdata;
  logic                                             fuse_prog_en;
  logic                                             fuse_pulse;
  logic                                             fuse_busy;

  assign sn_data     = sn.data[BUS_WIDTH-1:0];
  assign sn.out_data = 32'(out_data);

  zmb_scan_repair_top #(
      .BUS_WIDTH       (BUS_WIDTH),
      .N_CORES         (N_CORES),
      .MAX_CHAINS      (MAX_CHAINS),
      .N_SRAMS         (N_SRAMS),
      .SRAM_REPAIR_BITS(SRAM_REPAIR_BITS),
      .FUSE_BITS       (FUSE_BITS),
      .T_FUSE_ACC      (T_FUSE_ACC),
      .WATCHDOG_LIMIT  (WATCHDOG_LIMIT)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (sn.rst_n),
      .i_sn_rst_n        (sn.sn_rst_n),
      .i_sn_valid        (sn.valid),
      .i_sn_data         (sn_data),
      .o_sn_valid        (sn.out_valid),
      .o_sn_data         (out_data),
      .o_sn_error        (sn.error),
      .o_core_scan_enable(core_scan_enable),
      .o_core_shift      (core_shift),
      .o_core_capture    (core_capture),
      .o_core_update     (core_update),
      .o_core_scan_in    (core_scan_in),
      .i_core_scan_out   (core_scan_out),
      .o_sram_repair     (sram_repair),
      .o_fuse_addr       (fuse_addr),
      .o_fuse_read       (fuse_read),
      .o_fuse_margin     (fuse_margin),
      .i_fuse_rdata      (fuse_rdata),
      .o_fuse_prog_en    (fuse_prog_en),
      .o_fuse_pulse      (fuse_pulse),
      .i_fuse_busy       (fuse_busy),
      .o_repair_valid    (sn.repair_valid),
      .o_repair_error    (sn.repair_error)
  );

  // ---------------------------------------------------------------------------
  // eFuse macro
  // ---------------------------------------------------------------------------
  zmb_efuse_model #(
      .FUSE_BITS  (FUSE_BITS),
      .T_FUSE_ACC (T_FUSE_ACC),
      .T_FUSE_REC (T_FUSE_REC),
      .T_SETUP_MIN(T_SETUP_MIN),
      .T_HOLD_MIN (T_HOLD_MIN),
      .PULSE_MIN  (PULSE_MIN)
  ) efuse (
      .i_clk    (clk),
      .i_addr   (fuse_addr),
      .i_read   (fuse_read),
      .i_margin (fuse_margin),
      .o_rdata  (fuse_rdata),
      .i_prog_en(fuse_prog_en),
      .i_pulse  (fuse_pulse),
      .o_busy   (fuse_busy)
  );

  // ---------------------------------------------------------------------------
  // Cores
  // ---------------------------------------------------------------------------
  // Lengths differ between chains and cores, from 1 flop up
  function automatic int chain_length(int core, int chain);
    return 1 + (core * 13 + chain * 7 + 2) % MAX_LENGTH;
  endfunction

  function automatic logic [MAX_CHAINS-1:0][15:0] core_lengths(int core);
    logic [MAX_CHAINS-1:0][15:0] lengths;
    for (int c = 0; c < MAX_CHAINS; c++) lengths[c] = 16'(chain_length(core, c));
    return lengths;
  endfunction

  logic                                  core_load;
  logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] core_load_value[N_CORES];
  logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] core_chains    [N_CORES];
  logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] core_updates   [N_CORES];
  int                                    core_violations[N_CORES];

  for (genvar g = 0; g < N_CORES; g++) begin : g_core
    zmb_core_model #(
        .MAX_CHAINS(MAX_CHAINS),
        .MAX_LENGTH(MAX_LENGTH),
        .LENGTHS   (core_lengths(g))
    ) core (
        .i_clk        (clk),
        .i_scan_enable(core_scan_enable[g]),
        .i_shift      (core_shift[g]),
        .i_capture    (core_capture[g]),
        .i_update     (core_update[g]),
        .i_scan_in    (core_scan_in[g]),
        .o_scan_out   (core_scan_out[g]),
        .i_load       (core_load),
        .i_load_value (core_load_value[g]),
        .o_chains     (core_chains[g]),
        .o_updates    (core_updates[g]),
        .o_violations (core_violations[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  logic [N_CORES-1:0] takes_part;
  logic [N_CORES-1:0] same_slot;
  logic [N_CORES-1:0] new_config;
  int                 frame_words[N_CORES];
  int                 config_last[N_CORES];

  tb_sn_invariants #(
      .N_CORES(N_CORES)
  ) invariants (
      .i_clk             (clk),
      .i_rst_n           (sn.rst_n),
      .i_sn_rst_n        (sn.sn_rst_n),
      .i_sn_valid        (sn.valid),
      .o_sn_error        (sn.error),
      .o_core_scan_enable(core_scan_enable),
      .o_core_shift      (core_shift),
      .o_core_capture    (core_capture),
      .o_core_update     (core_update),
      .i_takes_part      (takes_part),
      .i_same_slot       (same_slot),
      .i_new_config      (new_config),
      .i_frame_words     (frame_words)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int    errors;
  int    checks;
  string first_error;

  function automatic void fail(string what);
    if (errors == 0) first_error = what;
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR at %0t: %s", $time, what);
  endfunction

  function automatic void expect_equal(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function automatic void expect_true(string what, bit condition);
    checks++;
    if (!condition) fail(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model and scoreboard
  // ---------------------------------------------------------------------------
  // Pins are driven at the falling edge and compared with the model one step
  // before the rising edge, when combinational outputs have settled. The
  // repair controller model sits behind the register node.
  repair_model      rep_model;
  repair_instrument controller;
  sn_net_model      model;
  sn_bus       bus;
  bit          check_repair_pins;
  bit          chains_due;
  longint      dut_shifts        [N_CORES];

  function automatic void compare_chains();
    for (int i = 0; i < N_CORES; i++) begin
      for (int c = 0; c < MAX_CHAINS; c++) begin
        logic [MAX_LENGTH-1:0] expected_chain;
        logic [MAX_LENGTH-1:0] expected_update;
        expected_chain  = '0;
        expected_update = '0;
        for (int j = 0; j < model.cores[i].length[c]; j++) begin
          expected_chain[j]  = model.cores[i].chains[c][j];
          expected_update[j] = model.cores[i].updates[c][j];
        end
        checks++;
        if (core_chains[i][c] !== expected_chain) begin
          fail($sformatf(
               "core %0d chain %0d: seen 0x%0h, expected 0x%0h",
               i,
               c,
               core_chains[i][c],
               expected_chain
               ));
        end
        if (core_updates[i][c] !== expected_update) begin
          fail($sformatf(
               "core %0d update register %0d: seen 0x%0h, expected 0x%0h",
               i,
               c,
               core_updates[i][c],
               expected_update
               ));
        end
      end
    end
  endfunction

  // The pins are compared once the predicted value has held for two cycles,
  // because the timing of the pins after an update strobe is not specified
  bit_q repair_expected;
  int   repair_settle;

  function automatic void compare_repair_pins();
    if (!controller.pins_known()) begin
      repair_settle = 2;
      return;
    end
    if (model.repair.update_image() != repair_expected) begin
      repair_expected = model.repair.update_image();
      repair_settle   = 2;
    end
    if (repair_settle > 0) begin
      repair_settle--;
      return;
    end
    for (int s = 0; s < N_SRAMS; s++) begin
      logic [SRAM_REPAIR_BITS-1:0] expected;
      for (int b = 0; b < SRAM_REPAIR_BITS; b++) begin
        expected[b] = repair_expected[s*SRAM_REPAIR_BITS+b];
      end
      checks++;
      if (sram_repair[s] !== expected) begin
        fail($sformatf(
             "repair pins of SRAM %0d: seen 0x%0h, expected 0x%0h", s, sram_repair[s], expected));
      end
    end
  endfunction

  function automatic void scoreboard();
    logic [31:0] seen_data;
    bit          resets_high;

    if (chains_due) compare_chains();
    model.cycle(sn.rst_n, sn.sn_rst_n, sn.valid, sn.data, sn.repair_valid === 1'b1);
    if (controller.sync_wanted) begin
      rep_sync_fuses();
      controller.prepare();
    end
    resets_high = sn.rst_n && sn.sn_rst_n;

    // Bus words of a reset cycle are lost, so only the chain controls count
    if (resets_high) begin
      checks++;
      if (sn.out_valid !== model.out_valid) begin
        fail($sformatf("o_sn_valid %b, expected %b", sn.out_valid, model.out_valid));
      end else if (model.out_valid) begin
        seen_data = 32'(out_data);
        checks++;
        if (((seen_data ^ model.out_data) & model.out_known) != 0 || $isunknown(
                seen_data & model.out_known
            )) begin
          fail($sformatf(
               "o_sn_data 0x%0h, expected 0x%0h (known lanes 0x%0h)",
               seen_data,
               model.out_data,
               model.out_known
               ));
        end
      end
      checks++;
      if (sn.error !== model.out_error) begin
        fail($sformatf("o_sn_error %b, expected %b", sn.error, model.out_error));
      end
    end

    chains_due = 1'b0;
    for (int i = 0; i < N_CORES; i++) begin
      if (core_shift[i] === 1'b1) dut_shifts[i]++;
      checks++;
      if (core_scan_enable[i] !== model.scan_enable[i]) begin
        fail($sformatf(
             "core %0d scan enable %b, expected %b", i, core_scan_enable[i], model.scan_enable[i]));
      end
      if (core_shift[i] !== model.shift[i]) begin
        fail($sformatf("core %0d shift %b, expected %b", i, core_shift[i], model.shift[i]));
      end
      if (core_capture[i] !== model.capture[i]) begin
        fail($sformatf("core %0d capture %b, expected %b", i, core_capture[i], model.capture[i]));
      end
      if (core_update[i] !== model.update[i]) begin
        fail($sformatf("core %0d update %b, expected %b", i, core_update[i], model.update[i]));
      end
      if (model.shift[i] && core_scan_in[i] !== MAX_CHAINS'(model.scan_in[i])) begin
        fail($sformatf(
             "core %0d scan in 0x%0h, expected 0x%0h", i, core_scan_in[i], model.scan_in[i]));
      end
      if (core_shift[i] || core_capture[i] || core_update[i] || model.shift[i] ||
          model.capture[i] || model.update[i]) begin
        chains_due = 1'b1;
      end
    end
    if (check_repair_pins) compare_repair_pins();

    // Model state for the invariants
    for (int i = 0; i < N_CORES; i++) begin
      sn_node node;
      node = model.core_node(i);
      frame_words[i] = node.frame_words;
      takes_part[i] = node.enable && !node.error && node.slot_word < node.frame_words;
      same_slot[i] = 1'b0;
      new_config[i] = (config_last[i] != node.frame_words * 512 + node.slot_word * 2 + node.enable);
      config_last[i] = node.frame_words * 512 + node.slot_word * 2 + node.enable;
      if (i + 1 < N_CORES) begin
        sn_node next;
        next = model.core_node(i + 1);
        same_slot[i] = takes_part[i] && next.enable && !next.error &&
                       next.slot_word == node.slot_word && next.frame_words == node.frame_words;
      end
    end
  endfunction

  bit model_running;

  always begin
    @(negedge clk);
    #(SAMPLE_OFFSET);
    if (model_running) scoreboard();
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  longint cycle_count;
  longint cycle_limit;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count == cycle_limit) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle_count);
      $fatal(1, "TEST FAILED: watchdog expired after %0d cycles", cycle_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  task automatic load_cores();
    for (int i = 0; i < N_CORES; i++) begin
      core_load_value[i] = '0;
      for (int c = 0; c < MAX_CHAINS; c++) begin
        bit_q value;
        for (int j = 0; j < chain_length(i, c); j++) begin
          core_load_value[i][c][j] = 1'($urandom());
          value.push_back(core_load_value[i][c][j]);
        end
        model.cores[i].set_chain(c, chain_length(i, c), value);
      end
    end
    core_load = 1'b1;
    @(negedge clk);
    core_load = 1'b0;
  endtask

  task automatic wait_repair_valid(int limit = 20000);
    int cycles;
    cycles = 0;
    while (!sn.repair_valid && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    expect_true("o_repair_valid rose after the block reset", sn.repair_valid);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  string test_name;
  bit    net_start;
  bit    net_done;
  bit    repair_start;
  bit    repair_done;
  bit    repair_known;

  `include "tb_sn_tests.svh"
  `include "tb_repair_tests.svh"
  `include "tb_repair_bound_tests.svh"
  `include "tb_repair_chain_fault_tests.svh"
  `include "tb_repair_timeout_tests.svh"

  initial begin
    wait (repair_start);
    run_repair_test(test_name, repair_known);
    if (!repair_known) run_bound_test(test_name, repair_known);
    if (!repair_known) run_chain_fault_test(test_name, repair_known);
    repair_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Test run
  // ---------------------------------------------------------------------------
  initial begin
    errors      = 0;
    checks      = 0;
    cycle_count = 0;
    if (!$value$plusargs("CYCLES=%d", cycle_limit)) cycle_limit = DEFAULT_CYCLES;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";

    sn.rst_n          = 1'b0;
    sn.sn_rst_n       = 1'b0;
    sn.valid          = 1'b0;
    sn.data           = '0;
    core_load         = 1'b0;
    check_repair_pins = 1'b1;
    chains_due        = 1'b1;
    rep_model         = new(N_SRAMS, SRAM_REPAIR_BITS, FUSE_BITS);
    controller        = new(rep_model);
    model             = new(BUS_WIDTH, N_CORES, MAX_CHAINS, CHAIN_BITS, controller);
    bus               = new(sn, BUS_WIDTH, SAMPLE_OFFSET);
    takes_part        = '0;
    same_slot         = '0;
    new_config        = '0;
    foreach (frame_words[i]) frame_words[i] = 1;

    @(negedge clk);
    load_cores();
    model_running = 1'b1;
    fork
      bus.monitor();
    join_none
    bus.idle(3);
    sn.rst_n    = 1'b1;
    sn.sn_rst_n = 1'b1;

    $display("test %s: BUS_WIDTH %0d, N_CORES %0d, MAX_CHAINS %0d, N_SRAMS %0d", test_name,
             BUS_WIDTH, N_CORES, MAX_CHAINS, N_SRAMS);
    if (net_test_known(test_name)) begin
      net_start = 1'b1;
      wait (net_done);
    end else begin
      repair_start = 1'b1;
      wait (repair_done);
      if (!repair_known) fail($sformatf("unknown test '%s'", test_name));
    end

    bus.idle(LATENCY + 4);
    compare_chains();
    for (int i = 0; i < N_CORES; i++) begin
      expect_equal($sformatf("core %0d control violations", i), core_violations[i], 0);
    end
    expect_equal("invariant failures", invariants.failures, 0);
    expect_equal("output words that never came", bus.errors, 0);

    $display("%0d cycles, %0d repair chain bits shifted by the tester, %0d paired shifts",
             cycle_count, model.repair.shifts, invariants.paired_shifts);
    $display("%0d reads of controller registers: %0d predicted, %0d in part", controller.reads,
             controller.reads_known, controller.reads_part);
    $display("%0d commands written when the one before may have ended", controller.untimed_writes);
    if (errors == 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
