// =============================================================================
// tb_repair_ctrl.sv: repair controller with sequencer, fuses and chain
// =============================================================================

module tb_repair_ctrl #(
    parameter int N_SRAMS        = 4,
    parameter int FUSE_BITS      = 256,
    parameter int T_FUSE_ACC     = 2,
    parameter int WATCHDOG_LIMIT = 64
);
  import zmb_repair_pkg::*;
  import zmb_efuse_pkg::*;
  import repair_model_pkg::*;

  // verilog_format: off
  localparam int SRAM_BITS      = 27;
  localparam int CHAIN_BITS     = N_SRAMS * SRAM_BITS;
  localparam int T_FUSE_REC     = 4;
  localparam int LAST_WORD      = (FUSE_BITS - 1) / 32;
  localparam int TEST_CYCLES    = 6000000;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                                    rst_n = 1'b0;
  logic                                    reg_write = 1'b0;
  logic                                    reg_read = 1'b0;
  logic       [        7:0]                reg_addr = '0;
  logic       [       31:0]                reg_wdata = '0;
  logic       [       31:0]                reg_rdata;
  logic                                    reg_hit;
  logic                                    node_shift = 1'b0;
  logic                                    node_scan_in = 1'b0;
  logic                                    node_scan_out;
  logic                                    node_capture = 1'b0;
  logic                                    node_update = 1'b0;
  logic                                    chain_shift;
  logic                                    chain_in;
  logic                                    chain_out;
  logic                                    chain_capture;
  logic                                    chain_update;
  logic                                    chain_clear;
  logic                                    req_valid;
  logic                                    req_ready;
  fuse_op_e                                req_op;
  fuse_addr_t                              req_addr;
  logic                                    req_margin;
  logic                                    done;
  fuse_word_t                              rdata;
  logic                                    timeout;
  width_t                                  pulse_width;
  width_t                                  prog_setup;
  width_t                                  prog_hold;
  logic                                    prog_on;
  logic                                    repair_valid;
  logic                                    repair_error;
  fuse_addr_t                              fuse_addr;
  logic                                    fuse_read;
  logic                                    fuse_margin;
  fuse_word_t                              fuse_rdata;
  logic                                    fuse_prog_en;
  logic                                    fuse_pulse;
  logic                                    fuse_busy;
  logic       [  N_SRAMS:0]                link;
  logic       [N_SRAMS-1:0][SRAM_BITS-1:0] repair;

  zmb_repair_ctrl #(
      .CHAIN_BITS(CHAIN_BITS),
      .FUSE_BITS (FUSE_BITS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_write    (reg_write),
      .i_reg_read     (reg_read),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_hit      (reg_hit),
      .i_node_shift   (node_shift),
      .i_node_scan_in (node_scan_in),
      .o_node_scan_out(node_scan_out),
      .i_node_capture (node_capture),
      .i_node_update  (node_update),
      .o_chain_shift  (chain_shift),
      .o_chain_in     (chain_in),
      .i_chain_out    (chain_out),
      .o_chain_capture(chain_capture),
      .o_chain_update (chain_update),
      .o_chain_clear  (chain_clear),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req_op       (req_op),
      .o_req_addr     (req_addr),
      .o_req_margin   (req_margin),
      .i_done         (done),
      .i_rdata        (rdata),
      .i_timeout      (timeout),
      .o_pulse_width  (pulse_width),
      .o_prog_setup   (prog_setup),
      .o_prog_hold    (prog_hold),
      .i_prog_on      (prog_on),
      .o_repair_valid (repair_valid),
      .o_repair_error (repair_error)
  );

  zmb_fuse_sequencer #(
      .FUSE_BITS     (FUSE_BITS),
      .T_FUSE_ACC    (T_FUSE_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_sequencer (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req_op      (req_op),
      .i_req_addr    (req_addr),
      .i_req_margin  (req_margin),
      .o_done        (done),
      .o_rdata       (rdata),
      .o_timeout     (timeout),
      .i_pulse_width (pulse_width),
      .i_prog_setup  (prog_setup),
      .i_prog_hold   (prog_hold),
      .o_prog_on     (prog_on),
      .o_fuse_addr   (fuse_addr),
      .o_fuse_read   (fuse_read),
      .o_fuse_margin (fuse_margin),
      .i_fuse_rdata  (fuse_rdata),
      .o_fuse_prog_en(fuse_prog_en),
      .o_fuse_pulse  (fuse_pulse),
      .i_fuse_busy   (fuse_busy)
  );

  zmb_efuse_model #(
      .FUSE_BITS  (FUSE_BITS),
      .T_FUSE_ACC (T_FUSE_ACC),
      .T_FUSE_REC (T_FUSE_REC),
      .T_SETUP_MIN(4),
      .T_HOLD_MIN (4),
      .PULSE_MIN  (4)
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

  // Bits enter SRAM N_SRAMS - 1 and leave bit 0 of SRAM 0. A defective
  // register can be set up to give other bits at the tail from a given shift
  // after the last capture, and the controller feeds them back to the head.
  logic                  change_on = 1'b0;
  int                    change_from = 0;
  logic [CHAIN_BITS-1:0] change_image = '0;
  int                    shift_count = 0;

  always @(posedge clk) begin
    if (chain_capture) shift_count <= 0;
    else if (chain_shift) shift_count <= shift_count + 1;
  end

  assign link[N_SRAMS] = chain_in;
  assign chain_out = (change_on && shift_count >= change_from) ?
      change_image[shift_count%CHAIN_BITS] : link[0];

  for (genvar s = 0; s < N_SRAMS; s++) begin : gen_sram
    zmb_repair_reg #(
        .BITS(SRAM_BITS)
    ) u_repair_reg (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_shift    (chain_shift),
        .i_shift_in (link[s+1]),
        .o_shift_out(link[s]),
        .i_capture  (chain_capture),
        .i_update   (chain_update),
        .i_clear    (chain_clear),
        .o_repair   (repair[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Counters and checks
  // ---------------------------------------------------------------------------
  int    cycle = 0;
  int    reads_total = 0;
  int    checks = 0;
  int    errors = 0;
  string test_name;

  always @(posedge clk) begin
    cycle++;
    if (fuse_read) reads_total++;
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at %0t (cycle %0d): %s", $time, cycle, what);
    end
  endtask

  task automatic check_value(input longint seen, input longint expected, input string what);
    check(seen == expected, $sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  class repair_item;
    rand bit       row0_en      [N_SRAMS];
    rand bit [8:0] row0         [N_SRAMS];
    rand bit       row1_en      [N_SRAMS];
    rand bit [8:0] row1         [N_SRAMS];
    rand bit       col_en       [N_SRAMS];
    rand bit [5:0] col          [N_SRAMS];
    rand int       used_percent;
    bits_q         image;

    constraint c_used {used_percent inside {[0 : 100]};}

    function void post_randomize();
      sram_repair_t fields;
      image.delete();
      for (int s = 0; s < N_SRAMS; s++) begin
        fields = '0;
        if ($urandom_range(99) < used_percent) begin
          fields.row0_en = row0_en[s];
          fields.row0    = row0_en[s] ? row0[s] : '0;
          fields.row1_en = row1_en[s];
          fields.row1    = row1_en[s] ? row1[s] : '0;
          fields.col_en  = col_en[s];
          fields.col     = col_en[s] ? col[s] : '0;
        end
        for (int b = 0; b < SRAM_BITS; b++) image.push_back(fields[b]);
      end
    endfunction
  endclass

  repair_item item = new();

  function automatic bits_q random_image(input int used_percent);
    if (!item.randomize() with {used_percent == local:: used_percent;})
      $fatal(1, "randomize failed");
    return item.image;
  endfunction

  // A repair that is not empty and whose session fits in room fuses
  function automatic bits_q image_fitting(input int room, input int used_percent);
    bits_q image;
    for (int attempt = 0; attempt < 400; attempt++) begin
      image = random_image(used_percent - used_percent * attempt / 400);
      if (!all_zero(image) && session(image).size() <= room) return image;
    end
    $fatal(1, "no image fits in %0d fuses", room);
    return image;
  endfunction

  function automatic bits_q zero_image();
    bits_q image;
    repeat (CHAIN_BITS) image.push_back(1'b0);
    return image;
  endfunction

  function automatic bits_q pins();
    bits_q image;
    for (int s = 0; s < N_SRAMS; s++) begin
      for (int b = 0; b < SRAM_BITS; b++) image.push_back(repair[s][b]);
    end
    return image;
  endfunction

  function automatic bits_q fuse_array();
    bits_q fuses;
    for (int f = 0; f < FUSE_BITS; f++) fuses.push_back(efuse.fuse_value(f, 1'b0, 1'b0));
    return fuses;
  endfunction

  function automatic bits_q margin_array();
    bits_q fuses;
    for (int f = 0; f < FUSE_BITS; f++) fuses.push_back(efuse.blown_state(f));
    return fuses;
  endfunction

  function automatic string image_text(input bits_q image);
    string text;
    text = "";
    for (int i = image.size() - 1; i >= 0; i--) text = {text, image[i] ? "1" : "0"};
    return text;
  endfunction

  // A session of any payload length with random payload fuses and a right
  // CRC, which fails its decode unless the payload happens to be a good one
  function automatic bits_q filler_session(input int length);
    bits_q        fuses;
    bit    [31:0] header;
    bit    [15:0] crc;
    header = make_header(length);
    for (int i = 0; i < 32; i++) fuses.push_back(header[i]);
    repeat (length) fuses.push_back(1'($urandom()));
    crc = crc16(fuses);
    for (int i = 15; i >= 0; i--) fuses.push_back(crc[i]);
    return fuses;
  endfunction

  task automatic place(input bits_q fuses, input int start);
    foreach (fuses[i]) efuse.preload(start + i, fuses[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  task automatic reg_put(input logic [7:0] addr, input logic [31:0] data, output bit hit);
    @(negedge clk);
    reg_write = 1'b1;
    reg_addr  = addr;
    reg_wdata = data;
    #1 hit = reg_hit;
    @(negedge clk);
    reg_write = 1'b0;
  endtask

  task automatic reg_set(input logic [7:0] addr, input logic [31:0] data);
    bit hit;
    reg_put(addr, data, hit);
    check(hit, $sformatf("write to offset 0x%02h is a hit", addr));
  endtask

  task automatic reg_get(input logic [7:0] addr, output logic [31:0] data);
    @(negedge clk);
    reg_read = 1'b1;
    reg_addr = addr;
    #1 data = reg_rdata;
    @(negedge clk);
    reg_read = 1'b0;
  endtask

  task automatic command(input int code, input int word = 0, input bit margin = 1'b0);
    reg_set(REG_COMMAND, {16'(word), 11'b0, margin, 4'(code)});
  endtask

  task automatic wait_idle(input int limit = 200000);
    logic [31:0] status;
    int          waited;
    waited = 0;
    forever begin
      reg_get(REG_STATUS, status);
      if (!status[ST_BUSY]) break;
      waited++;
      if (waited > limit) begin
        check(1'b0, "controller stays busy");
        break;
      end
    end
  endtask

  task automatic expect_result(input int code, input int result, input string what);
    logic [31:0] value;
    reg_get(REG_RESULT, value);
    check_value(value[7:0], result, {what, ": RESULT"});
    check_value(value[11:8], code, {what, ": RESULT command"});
  endtask

  function automatic int status_bit(input logic [31:0] status, input int index);
    return int'(status[index]);
  endfunction

  // ---------------------------------------------------------------------------
  // Resets and loads
  // ---------------------------------------------------------------------------
  int release_cycle;
  int release_reads;

  task automatic block_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n         = 1'b1;
    release_cycle = cycle;
    release_reads = reads_total;
  endtask

  task automatic wait_valid(output int cycles, output int words);
    int waited;
    waited = 0;
    while (!repair_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        check(1'b0, "o_repair_valid never rises");
        break;
      end
    end
    cycles = cycle - release_cycle;
    words  = reads_total - release_reads;
  endtask

  // Compares the outcome of the autoload or LOAD that just ended with the
  // model's walk over the fuses
  task automatic check_load(input int code, input string what, input bit target = 1'b0);
    load_outcome        outcome;
    logic        [31:0] value;
    int                 cycles;
    int                 words;
    int                 passes;
    real                limit;
    bits_q              expected;

    wait_valid(cycles, words);
    outcome  = load(fuse_array(), CHAIN_BITS);
    expected = outcome.found ? outcome.image : zero_image();
    @(negedge clk);

    check(repair_valid, {what, ": o_repair_valid"});
    check(!repair_error, {what, ": o_repair_error low"});
    check(pins() == expected, $sformatf(
          "%s: repair pins\n  seen     %s\n  expected %s",
          what,
          image_text(
              pins()
          ),
          image_text(
              expected
          )
          ));
    expect_result(code, RES_OK, what);

    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_NO_SESSION), !outcome.found, {what, ": NO_SESSION"});
    check_value(status_bit(value, ST_FALLBACK), outcome.fallback, {what, ": FALLBACK"});
    check_value(status_bit(value, ST_HEADER_ERROR), outcome.list_end == END_HEADER_ERROR, {
                what, ": HEADER_ERROR"});
    check_value(status_bit(value, ST_LIST_FULL), outcome.list_end == END_FULL, {what, ": LIST_FULL"
                });
    check_value(status_bit(value, ST_LOADED), outcome.list_end != END_HEADER_ERROR, {
                what, ": LOADED"});
    check_value(status_bit(value, ST_APPLY_RERUN), 0, {what, ": APPLY_RERUN"});
    check_value(status_bit(value, ST_REPAIR_VALID), 1, {what, ": REPAIR_VALID"});
    check_value(status_bit(value, ST_BUSY), 0, {what, ": BUSY"});

    reg_get(REG_SESSIONS, value);
    check_value(value[7:0], outcome.passed, {what, ": sessions passed"});
    check_value(value[15:8], outcome.failed, {what, ": sessions failed"});
    check_value(value[31:16], outcome.found ? outcome.last_start : 0, {what, ": applied start"});
    reg_get(REG_FUSE_END, value);
    check_value(value, outcome.fuse_end, {what, ": FUSE_END"});

    passes = outcome.found ? 1 : 0;
    limit  = 1.05 * (CHAIN_BITS * passes + words * (T_FUSE_ACC + 1)) + 64;
    check(real'(cycles) <= limit, $sformatf(
          "%s: load took %0d cycles, bound %0.1f", what, cycles, limit));
    if (target) begin
      $display("TARGET autoload_cycles value=%0d limit=%0.1f %s", cycles, limit,
               (real'(cycles) <= limit) ? "PASS" : "FAIL");
    end
    $display("%s: %0d passed, %0d failed, end %0d, %0d cycles for %0d words (bound %0.1f)", what,
             outcome.passed, outcome.failed, outcome.fuse_end, cycles, words, limit);
  endtask

  task automatic autoload_check(input string what, input bit target = 1'b0);
    block_reset();
    check_load(0, what, target);
  endtask

  task automatic load_check(input string what);
    @(negedge clk);
    command(CMD_LOAD);
    release_cycle = cycle - 1;
    release_reads = reads_total;
    @(negedge clk);
    check_load(CMD_LOAD, what);
  endtask

  // ---------------------------------------------------------------------------
  // Chain access by the tester
  // ---------------------------------------------------------------------------
  task automatic node_pulse(ref logic strobe);
    @(negedge clk);
    strobe = 1'b1;
    @(negedge clk);
    strobe = 1'b0;
  endtask

  task automatic tester_shift(input bits_q image, output bits_q unloaded);
    unloaded.delete();
    foreach (image[i]) begin
      @(negedge clk);
      node_shift   = 1'b1;
      node_scan_in = image[i];
      #1 unloaded.push_back(node_scan_out);
    end
    @(negedge clk);
    node_shift   = 1'b0;
    node_scan_in = 1'b0;
  endtask

  task automatic tester_apply(input bits_q image, input bit update = 1'b1);
    bits_q unloaded;
    command(CMD_CHAIN_ACCESS);
    tester_shift(image, unloaded);
    if (update) node_pulse(node_update);
    command(CMD_CHAIN_RELEASE);
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAM
  // ---------------------------------------------------------------------------
  class program_run;
    int cycles;
    int pulses;
    int words;
    int start;
    int end_after;
    logic [31:0] result;
    int pulse_addresses[$];
  endclass

  task automatic run_program(output program_run run, input bit with_key = 1'b1);
    logic [31:0] value;
    int          start_cycle;
    int          start_reads;
    int          start_pulses;
    int          start_log;
    run = new();
    reg_get(REG_FUSE_END, value);
    run.start = value;
    if (with_key) reg_set(REG_KEY, PROGRAM_KEY);
    start_pulses = efuse.pulse_total;
    start_log    = efuse.pulse_log.size();
    @(negedge clk);
    reg_write   = 1'b1;
    reg_addr    = REG_COMMAND;
    reg_wdata   = CMD_PROGRAM;
    start_cycle = cycle;
    start_reads = reads_total;
    @(negedge clk);
    reg_write = 1'b0;
    @(negedge clk);
    while (dut.busy) @(negedge clk);
    run.cycles = cycle - start_cycle;
    run.words  = reads_total - start_reads;
    run.pulses = efuse.pulse_total - start_pulses;
    for (int i = start_log; i < efuse.pulse_log.size(); i++)
      run.pulse_addresses.push_back(efuse.pulse_log[i]);
    reg_get(REG_RESULT, run.result);
    reg_get(REG_FUSE_END, value);
    run.end_after = value;
  endtask

  function automatic real program_bound(input int pulses, input int words, input int width,
                                        input int setup);
    int sum;
    sum = pulses * (width + T_FUSE_REC) + setup + 3 * CHAIN_BITS + words * (T_FUSE_ACC + 1);
    return 1.05 * sum + 64;
  endfunction

  // A good PROGRAM leaves the session at the old end, blown at margin, and
  // pulses no fuse outside it
  task automatic check_program(input program_run run, input bits_q image, input string what,
                               input bit target = 1'b0);
    bits_q expected;
    bits_q blown;
    real   limit;
    expected = session(image);
    blown    = margin_array();
    check_value(run.result[7:0], RES_OK, {what, ": RESULT"});
    check_value(run.result[11:8], CMD_PROGRAM, {what, ": RESULT command"});
    check_value(run.end_after, run.start + expected.size(), {what, ": FUSE_END after"});
    foreach (expected[i]) begin
      if (blown[run.start+i] != expected[i]) begin
        check(1'b0, $sformatf(
              "%s: fuse %0d is %0d at margin, session has %0d",
              what,
              run.start + i,
              blown[run.start+i],
              expected[i]
              ));
      end
    end
    checks++;
    foreach (run.pulse_addresses[i]) begin
      check(
          run.pulse_addresses[i] >= run.start && run.pulse_addresses[i] < run.start + expected.size(),
          $sformatf("%s: pulse at fuse %0d outside the session", what, run.pulse_addresses[i]));
    end
    check(pins() == image, {what, ": repair pins unchanged by PROGRAM"});
    limit = program_bound(run.pulses, run.words, int'(pulse_width), int'(prog_setup));
    check(real'(run.cycles) <= limit, $sformatf(
          "%s: PROGRAM took %0d cycles, bound %0.1f", what, run.cycles, limit));
    if (target) begin
      $display("TARGET program_cycles value=%0d limit=%0.1f %s", run.cycles, limit,
               (real'(run.cycles) <= limit) ? "PASS" : "FAIL");
    end
    $display("%s: session of %0d fuses at %0d, %0d pulses, %0d words, %0d cycles (bound %0.1f)",
             what, expected.size(), run.start, run.pulses, run.words, run.cycles, limit);
  endtask

  task automatic check_refusal(input int code, input int result, input string what);
    int pulses_before;
    pulses_before = efuse.pulse_total;
    wait_idle();
    expect_result(code, result, what);
    check_value(efuse.pulse_total, pulses_before, {what, ": no pulse"});
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_autoload_empty();
    logic [31:0] value;
    autoload_check("empty array");
    reg_get(REG_STATUS, value);
    check_value(value[ST_COMMAND_MSB:ST_COMMAND_LSB], 0, "autoload command code");
    check(pins() == zero_image(), "cleared chain applied");
    load_check("LOAD of the empty array");
  endtask

  task automatic test_autoload_sessions();
    bits_q fuses;
    int    start;
    // One session, then a growing list of random ones
    for (int round = 0; round < 6; round++) begin
      bits_q image;
      efuse.clear_all();
      start = 0;
      for (int s = 0; s <= round % 4; s++) begin
        image = random_image(round == 0 ? 30 : 70);
        fuses = session(image);
        if (start + fuses.size() > FUSE_BITS) break;
        place(fuses, start);
        start += fuses.size();
      end
      autoload_check($sformatf("list %0d", round), round == 3);
    end
    load_check("LOAD of the last list");
  endtask

  // As many small sessions as fit, the longest check pass for the array
  task automatic test_dense_list();
    bits_q fuses;
    bits_q image;
    int    start;
    efuse.clear_all();
    start = 0;
    forever begin
      image = random_image(2);
      fuses = session(image);
      if (start + fuses.size() > FUSE_BITS) break;
      place(fuses, start);
      start += fuses.size();
    end
    autoload_check($sformatf("dense list of %0d fuses", start), 1'b1);
    load_check("LOAD of the dense list");
  endtask

  task automatic test_moved_spare();
    bits_q        first;
    bits_q        second;
    bits_q        trial;
    bits_q        fuses;
    sram_repair_t fields;
    efuse.clear_all();
    first          = zero_image();
    second         = zero_image();

    // SRAM 1: a row on spare 0, later moved to spare 1 with a new row on spare 0
    fields         = '0;
    fields.row0_en = 1'b1;
    fields.row0    = 9'h0A3;
    for (int b = 0; b < SRAM_BITS; b++) first[SRAM_BITS+b] = fields[b];
    fields.row1_en = 1'b1;
    fields.row1    = 9'h0A3;
    fields.row0    = 9'h15C;
    for (int b = 0; b < SRAM_BITS; b++) second[SRAM_BITS+b] = fields[b];

    fuses = session(first);
    place(fuses, 0);
    place(session(second), fuses.size());
    autoload_check("spare moved between sessions");
    check(pins() == second, "only the newest session is applied");

    // A trial image left in the shift stages is not merged by LOAD
    trial = random_image(100);
    tester_apply(trial, 1'b0);
    load_check("LOAD after a trial image without update");
    check(pins() == second, "trial image not merged");
  endtask

  task automatic test_fallback();
    bits_q first;
    bits_q second;
    int    split;
    // Three sessions with the middle one spoilt: the newest applies, no fallback
    begin
      bits_q third;
      efuse.clear_all();
      first  = session(zero_image());
      second = session(image_fitting(90, 20));
      third  = session(image_fitting(FUSE_BITS - first.size() - second.size(), 30));
      second[32+$urandom_range(second.size()-49)] ^= 1'b1;
      place(first, 0);
      place(second, first.size());
      place(third, first.size() + second.size());
      autoload_check("middle session corrupted");
    end
    for (int round = 0; round < 6; round++) begin
      efuse.clear_all();
      do begin
        first  = session(random_image(30));
        second = session(random_image(30));
      end while (first.size() + second.size() > FUSE_BITS);
      // Rounds 4 and 5 spoil the older session, which is no fallback
      if (round >= 4) begin
        first[32+$urandom_range(first.size()-49)] ^= 1'b1;
        place(first, 0);
        place(second, first.size());
        autoload_check($sformatf("older session corrupted (%0d)", round));
        continue;
      end
      place(first, 0);
      case (round)
        0: second[32+$urandom_range(second.size()-49)] ^= 1'b1;  // payload fuse
        1: second[second.size()-1-$urandom_range(15)] ^= 1'b1;  // CRC fuse
        2: second[$urandom_range(31)] ^= 1'b1;  // header fuse
        default: begin
          // Session cut inside its CRC by a reset: its last fuses never blown
          split = second.size() - 1 - $urandom_range(14);
          for (int i = split; i < second.size(); i++) second[i] = 1'b0;
        end
      endcase
      place(second, first.size());
      autoload_check($sformatf("newest session corrupted (%0d)", round));
    end
  endtask

  // Random lists, each session spoilt or not, against the model
  task automatic test_autoload_random();
    bits_q fuses;
    int    start;
    int    kind;
    for (int round = 0; round < 12; round++) begin
      efuse.clear_all();
      start = 0;
      for (int s = 0; s < 5; s++) begin
        fuses = session(random_image($urandom_range(60)));
        if (start + fuses.size() > FUSE_BITS) break;
        kind = $urandom_range(9);
        case (kind)
          0: fuses[32+$urandom_range(fuses.size()-49)] ^= 1'b1;
          1: fuses[fuses.size()-1-$urandom_range(15)] ^= 1'b1;
          2: if (s > 0 && round % 3 == 0) fuses[$urandom_range(31)] ^= 1'b1;
          default: ;
        endcase
        place(fuses, start);
        start += fuses.size();
      end
      autoload_check($sformatf("random list %0d", round));
    end
  endtask

  // Sessions that end exactly k fuses before the end of the array
  task automatic test_list_full();
    int lefts[$] = '{0, 1, 2, 8, 16, 31, 32, 33, 47};
    foreach (lefts[l]) begin
      int    room;
      bits_q first;
      efuse.clear_all();
      room  = FUSE_BITS - lefts[l];
      first = session(random_image(40));
      if (first.size() + 48 > room) first.delete();
      place(first, 0);
      place(filler_session(room - first.size() - 48), first.size());
      // Leftover fuses that look like a header must not matter
      for (int f = room; f < FUSE_BITS && lefts[l] < 32; f++) efuse.preload(f, 1'b1);
      autoload_check($sformatf("array with %0d fuses left", lefts[l]), lefts[l] == 0);
    end
  endtask

  // One fuse of the applied session reads differently in the apply pass
  task automatic test_flaky();
    bits_q        image;
    bits_q        fuses;
    int           fuse;
    logic  [31:0] value;
    for (int round = 0; round < 5; round++) begin
      efuse.clear_all();
      image = random_image(80);
      fuses = session(image);
      place(fuses, 0);

      // Round 0 and 1: a literal fuse that holds 1; round 2: the kind fuse of
      // a run; round 3: a fuse that never settles; round 4: fails twice
      fuse = -1;
      for (int t = 0; (32 + 9 * t) < fuses.size() - 16 && fuse < 0; t++) begin
        bit kind;
        kind = fuses[32+9*t];
        if (round == 2 && kind == TOKEN_RUN) fuse = 32 + 9 * t;
        if (round != 2 && kind == TOKEN_LITERAL) fuse = 32 + 9 * t + 1;
      end
      if (fuse < 0) continue;
      $display("flaky round %0d: fuse %0d of a %0d-fuse session", round, fuse, fuses.size());

      block_reset();
      if (round == 3) begin
        efuse.inject(fuse, FLAKY, 0);
        wait (repair_valid);
        @(negedge clk);
        reg_get(REG_RESULT, value);
        check(value[7:0] == RES_OK || value[7:0] == RES_APPLY_FAILED,
              "flaky fuse: OK or APPLY_FAILED");
        $display("flaky round %0d: result %0d", round, value[7:0]);
        if (value[7:0] == RES_OK) begin
          check(pins() == image || pins() == zero_image(),
                "flaky fuse: never a wrong image as good");
          check(!repair_error, "flaky fuse: no error with OK");
        end else begin
          check(repair_error && pins() == zero_image(), "flaky fuse: cleared chain with error");
        end
        continue;
      end

      // The fuse reads right in the check pass and 0 from the apply pass on
      // Enum constants are compared by name, which both simulators resolve
      while (dut.state_r.name() != "S_APPLY_START") @(negedge clk);
      efuse.inject(fuse, UNBLOWABLE, 0);
      if (round != 4) begin
        while (dut.state_r.name() != "S_APPLY_FAIL") @(negedge clk);
        efuse.inject(fuse, NO_FAULT, 0);
      end
      wait (repair_valid);
      @(negedge clk);
      reg_get(REG_STATUS, value);
      check_value(status_bit(value, ST_APPLY_RERUN), 1, $sformatf("round %0d: APPLY_RERUN", round));
      reg_get(REG_RESULT, value);
      if (round == 4) begin
        check_value(value[7:0], RES_APPLY_FAILED, "apply failed twice: RESULT");
        check(repair_error, "apply failed twice: o_repair_error");
        check(pins() == zero_image(), "apply failed twice: cleared chain applied");
      end else begin
        check_value(value[7:0], RES_OK, $sformatf("round %0d: rerun result", round));
        check(!repair_error, "rerun: no error");
        check(pins() == image, $sformatf("round %0d: rerun applies the session", round));
      end
    end
  endtask

  task automatic test_busy_timeout();
    logic       [31:0] value;
    program_run        run;
    bits_q             image;
    int                late_requests;
    efuse.clear_all();
    place(session(random_image(60)), 0);
    efuse.set_stuck_busy(1'b1);
    efuse.errors_expected = 1'b1;
    block_reset();
    wait (repair_valid);
    @(negedge clk);
    reg_get(REG_RESULT, value);
    check_value(value[7:0], RES_BUSY_TIMEOUT, "stuck busy at autoload: RESULT");
    check(repair_error, "stuck busy at autoload: o_repair_error");
    check(pins() == zero_image(), "stuck busy at autoload: cleared chain applied");
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_LOADED), 0, "stuck busy at autoload: LOADED");

    command(CMD_READ_FUSE, 1);
    wait_idle();
    expect_result(CMD_READ_FUSE, RES_BUSY_TIMEOUT, "stuck busy at READ_FUSE");

    // PROGRAM that times out after its first pulse
    efuse.set_stuck_busy(1'b0);
    efuse.clear_all();
    autoload_check("autoload before the PROGRAM timeout");
    image = random_image(100);
    if (all_zero(image)) image[3] = 1'b1;
    tester_apply(image);
    late_requests = 0;
    fork
      run_program(run);
      begin
        @(posedge fuse_pulse);
        efuse.set_stuck_busy(1'b1);
        do @(negedge clk); while (!(done && timeout));
        while (dut.busy) begin
          if (req_valid && req_ready) late_requests++;
          @(negedge clk);
        end
      end
    join
    check_value(late_requests, 0, "stuck busy in PROGRAM: fuse requests taken after the timeout");
    check_value(run.result[7:0], RES_BUSY_TIMEOUT, "stuck busy in PROGRAM: RESULT");
    check(run.end_after == run.start + session(image).size(),
          "stuck busy in PROGRAM: FUSE_END moved");
    check(!prog_on && !fuse_prog_en, "stuck busy in PROGRAM: program enable low");
    check(pins() == image, "stuck busy in PROGRAM: pins unchanged");
    efuse.set_stuck_busy(1'b0);
  endtask

  // An image whose session CRC is zero, so that the last pulse of the
  // program pass is the only 1 of its last token. It ends with a literal, a
  // run of one zero and two literals of a single 1, and the 21 free bits of
  // the first three literals are solved for the CRC.
  function automatic bit [15:0] session_crc(input bits_q image);
    bits_q fuses;
    fuses = session(image);
    repeat (CRC_FUSES) void'(fuses.pop_back());
    return crc16(fuses);
  endfunction

  function automatic bits_q crc_zero_image();
    bits_q        image;
    int           lead;
    int           free_bits[ $];
    bit    [15:0] target;
    bit    [15:0] effect   [ $];
    bit    [15:0] pivot    [16];
    bit    [31:0] pivot_set[16];
    bit    [15:0] value;
    bit    [31:0] chosen;
    bit           placed;

    lead = CHAIN_BITS - 41;
    if (lead < 1 || lead > 256) $fatal(1, "no CRC-zero image for CHAIN_BITS %0d", CHAIN_BITS);
    image = zero_image();
    for (int l = 0; l < 3; l++) begin
      image[lead+8*l] = 1'b1;
      for (int b = 1; b < 8; b++) free_bits.push_back(lead + 8 * l + b);
    end
    image[lead+25] = 1'b1;
    image[lead+33] = 1'b1;

    // The CRC is affine in the free bits, which change no token
    target = session_crc(image);
    foreach (free_bits[i]) begin
      image[free_bits[i]] ^= 1'b1;
      effect.push_back(session_crc(image) ^ target);
      image[free_bits[i]] ^= 1'b1;
    end

    // Gaussian elimination over GF(2)
    foreach (pivot[b]) begin
      pivot[b]     = '0;
      pivot_set[b] = '0;
    end
    foreach (effect[i]) begin
      value  = effect[i];
      chosen = 32'(1) << i;
      placed = 1'b0;
      for (int b = 15; b >= 0 && !placed; b--) begin
        if (value[b]) begin
          if (pivot[b] == '0) begin
            pivot[b]     = value;
            pivot_set[b] = chosen;
            placed       = 1'b1;
          end else begin
            value ^= pivot[b];
            chosen ^= pivot_set[b];
          end
        end
      end
    end
    value  = target;
    chosen = '0;
    for (int b = 15; b >= 0; b--) begin
      if (value[b]) begin
        if (pivot[b] == '0) $fatal(1, "free bits do not reach CRC bit %0d", b);
        value ^= pivot[b];
        chosen ^= pivot_set[b];
      end
    end
    foreach (free_bits[i]) if (chosen[i]) image[free_bits[i]] ^= 1'b1;
    return image;
  endfunction

  // The last pulse of the program pass is taken with the sequencer idle and
  // busy stuck high, so that it times out in the cycle in which the program
  // pass hands over to the verify pass. Busy recovers at once, and the
  // command must give no request after the timeout and end with the fuse
  // stream off.
  task automatic test_timeout_at_verify();
    program_run        run;
    bits_q             image;
    bits_q             fuses;
    logic       [31:0] value;
    int                start;
    int                last_one;
    bit                asked;
    bit                timed_out;
    bit                at_handover;
    int                late_requests;
    int                late_reads;

    check_value(WATCHDOG_LIMIT, 4, "bench built with WATCHDOG_LIMIT 4");
    efuse.clear_all();
    autoload_check("empty part");
    reg_get(REG_FUSE_END, value);
    start = value;
    image = crc_zero_image();
    fuses = session(image);
    check_value(session_crc(image), 0, "session CRC solved to zero");
    last_one = -1;
    foreach (fuses[i]) if (fuses[i]) last_one = i;
    check_value(last_one, fuses.size() - CRC_FUSES - TOKEN_FUSES + 1,
                "last pulse is the only 1 of the last token");
    tester_apply(image);

    // Short pulses and no recovery leave the sequencer idle before the last
    // token arrives
    reg_set(REG_PULSE_WIDTH, 4);
    efuse.set_recovery(0);
    asked         = 1'b0;
    timed_out     = 1'b0;
    at_handover   = 1'b0;
    late_requests = 0;
    late_reads    = 0;
    fork
      run_program(run);
      begin
        do @(negedge clk); while (!dut.busy);
        while (dut.busy && !asked) begin
          if (req_valid && req_op == FUSE_PULSE && int'(req_addr) == start + last_one) begin
            asked = 1'b1;
            efuse.set_stuck_busy(1'b1);
          end else begin
            @(negedge clk);
          end
        end
        while (dut.busy && !timed_out) begin
          @(negedge clk);
          if (done && timeout) begin
            timed_out   = 1'b1;
            at_handover = dut.u_program.seg_finish;
            efuse.set_stuck_busy(1'b0);
          end
        end
        while (dut.busy) begin
          if (req_valid && req_ready) late_requests++;
          if (fuse_read || fuse_pulse) late_reads++;
          @(negedge clk);
        end
        check(!dut.stream_r && !dut.stream_inflight,
              "fuse stream off and no read open when the PROGRAM ends");
      end
    join
    check(asked, "last pulse of the program pass asked for");
    check(timed_out, "last pulse timed out");
    check(at_handover, "timeout in the cycle in which the verify pass would start");
    check_value(late_requests, 0, "fuse requests taken after the timeout");
    check_value(late_reads, 0, "fuse strobes after the timeout");
    check_value(run.result[7:0], RES_BUSY_TIMEOUT, "timeout at the verify start: RESULT");
    check_value(run.end_after, start + fuses.size(), "timeout at the verify start: FUSE_END");
    check(!prog_on && !fuse_prog_en, "timeout at the verify start: program enable low");
    repeat (20) begin
      @(negedge clk);
      if (dut.stream_r || dut.stream_inflight || fuse_read) begin
        check(1'b0, "fuse stream runs after the PROGRAM");
        break;
      end
    end
    efuse.set_recovery(T_FUSE_REC);
    load_check("LOAD after the timeout");
  endtask

  // ---------------------------------------------------------------------------
  // Image changed between rotations
  // ---------------------------------------------------------------------------
  typedef struct {
    int        start;
    int        size;
    bit [31:0] bits;
    bit        token;
  } segment_t;

  typedef segment_t segments_q[$];

  class pass_outcome;
    int    length;
    int    result;
    int    fail_addr;
    bits_q fuses;
  endclass

  // Segments of a session that carries the tokens of image under a header
  // of the sized length, offsets from the session start
  function automatic segments_q image_segments(input int length, input bits_q image);
    segments_q        segments;
    ints_q            tokens;
    bits_q            fuses;
    bit        [31:0] header;
    bit        [15:0] crc;
    segment_t         segment;
    header = make_header(length);
    tokens = encode(image);
    segments.push_back('{start: 0, size: HEADER_FUSES, bits: header, token: 1'b0});
    for (int i = 0; i < HEADER_FUSES; i++) fuses.push_back(header[i]);
    foreach (tokens[t]) begin
      segments.push_back('{start: HEADER_FUSES + TOKEN_FUSES * t, size: TOKEN_FUSES,
                         bits: 32'(tokens[t]), token: 1'b1});
      for (int i = 0; i < TOKEN_FUSES; i++) fuses.push_back(bit'((tokens[t] >> i) & 1));
    end
    crc = crc16(fuses);
    segment = '{
        start: HEADER_FUSES + TOKEN_FUSES * tokens.size(),
        size: CRC_FUSES,
        bits: '0,
        token: 1'b0
    };
    for (int i = 0; i < CRC_FUSES; i++) segment.bits[i] = crc[CRC_FUSES-1-i];
    segments.push_back(segment);
    return segments;
  endfunction

  function automatic bit misplaced(input segment_t segment, input int length);
    if (segment.token) return segment.start >= HEADER_FUSES + length;
    return segment.size == CRC_FUSES && segment.start != HEADER_FUSES + length;
  endfunction

  // PROGRAM on fuses that blow at their first pulse, with the chain giving
  // sized, programmed and verified in its three rotations
  function automatic pass_outcome changed_outcome(input bits_q sized, input bits_q programmed,
                                                  input bits_q verified, input int start);
    pass_outcome outcome;
    segments_q   segments;
    outcome           = new();
    outcome.length    = TOKEN_FUSES * encode(sized).size();
    outcome.result    = RES_OK;
    outcome.fail_addr = -1;
    repeat (HEADER_FUSES + outcome.length + CRC_FUSES) outcome.fuses.push_back(1'b0);

    segments = image_segments(outcome.length, programmed);
    foreach (segments[s]) begin
      if (misplaced(segments[s], outcome.length)) begin
        outcome.result    = RES_IMAGE_CHANGED;
        outcome.fail_addr = start + segments[s].start;
        return outcome;
      end
      for (int i = 0; i < segments[s].size; i++) begin
        if (segments[s].bits[i]) outcome.fuses[segments[s].start+i] = 1'b1;
      end
    end

    // A fuse that reads 0 where the session has 1 blows at its retry
    segments = image_segments(outcome.length, verified);
    foreach (segments[s]) begin
      if (misplaced(segments[s], outcome.length)) begin
        outcome.result    = RES_IMAGE_CHANGED;
        outcome.fail_addr = start + segments[s].start;
        return outcome;
      end
      for (int i = 0; i < segments[s].size; i++) begin
        if (outcome.fuses[segments[s].start+i] && !segments[s].bits[i]) begin
          outcome.result    = RES_FUSE_UNEXPECTED;
          outcome.fail_addr = start + segments[s].start + i;
          return outcome;
        end
        if (segments[s].bits[i]) outcome.fuses[segments[s].start+i] = 1'b1;
      end
    end
    return outcome;
  endfunction

  // The chain gives changed from the program rotation (rotation 1) or the
  // verify rotation (rotation 2) on
  task automatic program_changed(input bits_q sized, input bits_q changed, input int rotation,
                                 input int result, input string what);
    program_run         run;
    pass_outcome        outcome;
    bits_q              blown;
    logic        [31:0] value;
    int                 session_end;
    int                 pulse_last;
    real                limit;

    efuse.clear_all();
    autoload_check({what, ": empty part"});
    reg_get(REG_FUSE_END, value);
    outcome = changed_outcome(sized, (rotation == 1) ? changed : sized, changed, int'(value));
    check_value(outcome.result, result, {what, ": case set up"});
    session_end = int'(value) + HEADER_FUSES + outcome.length + CRC_FUSES;
    tester_apply(sized);
    foreach (changed[i]) change_image[i] = changed[i];
    change_from = rotation * CHAIN_BITS;
    change_on   = 1'b1;
    run_program(run);
    change_on = 1'b0;

    reg_get(REG_FAIL_ADDR, value);
    check_value(run.result[7:0], outcome.result, {what, ": RESULT"});
    if (outcome.result != RES_OK) check_value(value, outcome.fail_addr, {what, ": FAIL_ADDR"});
    check_value(run.end_after, session_end, {what, ": FUSE_END moved past the sized session"});
    check(!prog_on && !fuse_prog_en, {what, ": program enable low"});
    check(pins() == sized, {what, ": repair pins unchanged"});

    blown = margin_array();
    foreach (blown[f]) begin
      if (blown[f] != ((f >= run.start && f < session_end) ? outcome.fuses[f-run.start] : 1'b0)) begin
        check(1'b0, $sformatf("%s: fuse %0d is %0d at margin", what, f, blown[f]));
      end
    end
    checks++;
    // Pulses of the failing rotation stay below FAIL_ADDR. A verify rotation
    // follows a program pass that pulsed the whole session once.
    pulse_last = -1;
    foreach (run.pulse_addresses[i]) begin
      check(run.pulse_addresses[i] >= run.start, $sformatf(
            "%s: pulse at fuse %0d before the session", what, run.pulse_addresses[i]));
      if (rotation == 1 || i >= ones(session(sized))) begin
        if (run.pulse_addresses[i] > pulse_last) pulse_last = run.pulse_addresses[i];
      end
    end
    if (outcome.result != RES_OK) begin
      check(pulse_last < outcome.fail_addr, $sformatf(
            "%s: pulse at fuse %0d at or past FAIL_ADDR", what, pulse_last));
    end
    limit = program_bound(run.pulses, run.words, int'(pulse_width), int'(prog_setup));
    check(real'(run.cycles) <= limit, $sformatf(
          "%s: PROGRAM took %0d cycles, bound %0.1f", what, run.cycles, limit));
    $display("%s: result %0d at fuse %0d, %0d pulses, %0d cycles", what, run.result[7:0], value,
             run.pulses, run.cycles);
    autoload_check({what, ": autoload after"});
  endtask

  // A copy of image whose payload is longer (longer set) or shorter than
  // that of image: a few random bits set, or a random stretch cleared
  function automatic bits_q length_changed(input bits_q image, input bit longer);
    bits_q changed;
    int    tokens;
    int    position;
    int    stretch;
    tokens = encode(image).size();
    for (int attempt = 0; attempt < 1000; attempt++) begin
      changed = image;
      if (longer) begin
        repeat ($urandom_range(3, 1)) changed[$urandom_range(CHAIN_BITS-1)] = 1'b1;
      end else begin
        stretch  = $urandom_range(32, 8);
        position = $urandom_range(CHAIN_BITS - stretch);
        for (int i = position; i < position + stretch; i++) changed[i] = 1'b0;
      end
      if (longer ? (encode(changed).size() > tokens) : (encode(changed).size() < tokens)) begin
        return changed;
      end
    end
    $fatal(1, "no %s image found", longer ? "longer" : "shorter");
    return changed;
  endfunction

  // The program rotation gives a payload that runs past or ends short of the
  // sized one
  task automatic test_image_changed_program();
    bits_q sized;
    for (int round = 0; round < 4; round++) begin
      sized = image_fitting(FUSE_BITS - 60, 40);
      program_changed(sized, length_changed(sized, round % 2 == 0), 1, RES_IMAGE_CHANGED, $sformatf(
                      "program rotation %s (%0d)", (round % 2 == 0) ? "past" : "short", round));
    end
  endtask

  function automatic int ones(input bits_q bits);
    int count;
    count = 0;
    foreach (bits[i]) count += bits[i];
    return count;
  endfunction

  function automatic bits_q literal_one();
    bits_q bits;
    bits.push_back(1'b1);
    repeat (7) bits.push_back(1'b0);
    return bits;
  endfunction

  // The verify rotation gives a payload that runs past or ends short of the
  // programmed one. Its tokens cover the programmed ones fuse by fuse, so
  // the compare gives retries but no failure before the length check. Two
  // random changes follow, which the model decides.
  task automatic test_image_changed_verify();
    bits_q sized;
    bits_q changed;

    // Single-1 literals against literals alternating with runs of two
    sized.delete();
    changed.delete();
    while (sized.size() < CHAIN_BITS) sized.push_back(sized.size() % 8 == 0);
    while (changed.size() + 18 <= CHAIN_BITS) changed = {changed, literal_one(), 1'b0, 1'b0};
    while (changed.size() < CHAIN_BITS) changed.push_back(changed.size() % 10 == 0);
    program_changed(sized, changed, 2, RES_IMAGE_CHANGED, "verify rotation past");

    // Two single-1 literals and a run, against one literal and a longer run
    sized   = {literal_one(), literal_one()};
    changed = literal_one();
    while (sized.size() < CHAIN_BITS) sized.push_back(1'b0);
    while (changed.size() < CHAIN_BITS) changed.push_back(1'b0);
    program_changed(sized, changed, 2, RES_IMAGE_CHANGED, "verify rotation short");

    for (int round = 0; round < 2; round++) begin
      pass_outcome outcome;
      sized   = image_fitting(FUSE_BITS - 60, 40);
      changed = length_changed(sized, round == 0);
      outcome = changed_outcome(sized, sized, changed, 0);
      program_changed(sized, changed, 2, outcome.result, $sformatf(
                      "verify rotation random %0d", round));
    end
  endtask

  task automatic test_program();
    program_run        run;
    bits_q             image;
    bits_q             unloaded;
    logic       [31:0] value;
    autoload_check("empty part");
    for (int round = 0; round < 3; round++) begin
      reg_get(REG_FUSE_END, value);
      if (FUSE_BITS - value < 57) break;
      image = image_fitting(FUSE_BITS - value, round == 0 ? 100 : 40);
      tester_apply(image);
      run_program(run);
      if (run.end_after - run.start == 0) break;
      check_program(run, image, $sformatf("PROGRAM %0d", round), round == 0);

      // The shift stages again hold the image after the three rotations
      command(CMD_CHAIN_ACCESS);
      tester_shift(image, unloaded);
      command(CMD_CHAIN_RELEASE);
      check(unloaded == image, "shift stages hold the image after PROGRAM");
      autoload_check($sformatf("autoload after PROGRAM %0d", round));
      check(pins() == image, "autoload restores the programmed image");
    end
    reg_get(REG_FUSE_END, value);
    check(value > 0, "sessions programmed");
  endtask

  task automatic test_refusals();
    logic  [31:0] value;
    bit           hit;
    bits_q        image;
    int           code;
    int           unknown_codes[4] = '{0, 6, 9, 15};

    // Registers after reset
    autoload_check("empty part");
    reg_get(REG_PULSE_WIDTH, value);
    check_value(value, 320, "PULSE_WIDTH reset");
    reg_get(REG_PROG_TIMING, value);
    check_value(value, 32'h0010_0010, "PROG_TIMING reset");
    reg_get(REG_MAX_PULSES, value);
    check_value(value, 8, "MAX_PULSES reset");
    reg_set(REG_MAX_PULSES, 32'hFFFF_FFF3);
    reg_get(REG_MAX_PULSES, value);
    check_value(value, 3, "MAX_PULSES bits 3:0");
    reg_set(REG_MAX_PULSES, 8);
    reg_set(REG_KEY, 32'h1234_5678);
    reg_get(REG_KEY, value);
    check_value(value, 0, "KEY reads 0");
    reg_put(REG_STATUS, 32'hFFFF_FFFF, hit);
    check(!hit, "write to STATUS is no hit");
    reg_put(REG_FUSE_DATA, 32'hFFFF_FFFF, hit);
    check(!hit, "write to FUSE_DATA is no hit");
    reg_put(8'h0B, 32'h1, hit);
    check(!hit, "write to offset 0x0B is no hit");

    // Unknown codes
    foreach (unknown_codes[i]) begin
      code = unknown_codes[i];
      command(code);
      check_refusal(code, RES_REFUSED_UNKNOWN, $sformatf("code %0d", code));
    end

    // READ_FUSE
    command(CMD_READ_FUSE, LAST_WORD + 1);
    check_refusal(CMD_READ_FUSE, RES_REFUSED_ADDRESS, "READ_FUSE past the last word");
    efuse.preload(LAST_WORD * 32 + 5, 1'b1);
    command(CMD_READ_FUSE, LAST_WORD);
    check_refusal(CMD_READ_FUSE, RES_OK, "READ_FUSE of the last word");
    reg_get(REG_FUSE_DATA, value);
    check_value(value, efuse.read_word(16'(LAST_WORD * 32), 1'b0), "FUSE_DATA");
    command(CMD_READ_FUSE, LAST_WORD, 1'b1);
    check_refusal(CMD_READ_FUSE, RES_OK, "READ_FUSE at margin");
    reg_get(REG_FUSE_DATA, value);
    check_value(value, efuse.read_word(16'(LAST_WORD * 32), 1'b1), "FUSE_DATA at margin");
    reg_get(REG_COMMAND, value);
    check_value(value, {16'(LAST_WORD), 11'b0, 1'b1, 4'(CMD_READ_FUSE)}, "COMMAND reads back");
    efuse.clear_all();

    // Empty image
    reg_set(REG_KEY, PROGRAM_KEY);
    command(CMD_PROGRAM);
    check_refusal(CMD_PROGRAM, RES_REFUSED_EMPTY, "all-zero image");

    // Chain held
    image = random_image(100);
    command(CMD_CHAIN_ACCESS);
    check_refusal(CMD_CHAIN_ACCESS, RES_OK, "CHAIN_ACCESS");
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_CHAIN_ACCESS), 1, "CHAIN_ACCESS status");
    command(CMD_LOAD);
    check_refusal(CMD_LOAD, RES_REFUSED_CHAIN_HELD, "LOAD while held");
    reg_set(REG_KEY, PROGRAM_KEY);
    command(CMD_PROGRAM);
    check_refusal(CMD_PROGRAM, RES_REFUSED_CHAIN_HELD, "PROGRAM while held");
    command(CMD_CHAIN_RELEASE);
    check_refusal(CMD_CHAIN_RELEASE, RES_OK, "CHAIN_RELEASE");

    // Key, cleared by the refused PROGRAM above
    tester_apply(image);
    command(CMD_PROGRAM);
    check_refusal(CMD_PROGRAM, RES_REFUSED_KEY, "key cleared by the last PROGRAM write");
    reg_set(REG_KEY, PROGRAM_KEY ^ 32'h1);
    command(CMD_PROGRAM);
    check_refusal(CMD_PROGRAM, RES_REFUSED_KEY, "wrong key");

    // Dropped strobe, cleared by LOAD
    node_pulse(node_update);
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_DROPPED), 1, "DROPPED after a strobe without access");
    check(pins() == image, "dropped update does not reach the chain");
    reg_set(REG_KEY, PROGRAM_KEY);
    command(CMD_PROGRAM);
    check_refusal(CMD_PROGRAM, RES_REFUSED_DROPPED, "PROGRAM with DROPPED");
    load_check("LOAD clears DROPPED");
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_DROPPED), 0, "DROPPED cleared by LOAD");

    // Header error: not loaded
    efuse.clear_all();
    place(session(image), 0);
    efuse.preload(3, ~efuse.fuse_value(3, 1'b0, 1'b0));
    autoload_check("header error");
    tester_apply(image);
    reg_set(REG_KEY, PROGRAM_KEY);
    command(CMD_PROGRAM);
    check_refusal(CMD_PROGRAM, RES_REFUSED_NOT_LOADED, "PROGRAM after a header error");
    efuse.clear_all();
  endtask

  task automatic test_no_room();
    bits_q             image;
    bits_q             filler;
    bits_q             fuses;
    program_run        run;
    int                need;
    logic       [31:0] value;
    for (int round = 0; round < 2; round++) begin
      efuse.clear_all();
      image = random_image(100);
      if (all_zero(image)) image[5] = 1'b1;
      need   = session(image).size();
      // Filler sessions up to FUSE_BITS - need + 1 (one too many) or - need
      // (exact fit), with the fuses in between left as a zero header
      filler = filler_session(FUSE_BITS - need + 1 - round - 48);
      place(filler, 0);
      autoload_check($sformatf("room test %0d", round));
      reg_get(REG_FUSE_END, value);
      tester_apply(image);
      run_program(run);
      if (round == 0) begin
        check_value(run.result[7:0], RES_REFUSED_NO_ROOM, "one fuse too many");
        check_value(run.pulses, 0, "no pulse for NO_ROOM");
        check_value(run.end_after, value, "FUSE_END unchanged by NO_ROOM");
      end else begin
        check_program(run, image, "session that fits exactly");
        autoload_check("full array after the exact fit");
      end
    end
  endtask

  task automatic test_program_faults();
    bits_q             image;
    bits_q             expected;
    program_run        run;
    int                fuse;
    int                ones     [$];
    int                zeros    [$];
    logic       [31:0] value;
    for (int round = 0; round < 5; round++) begin
      efuse.clear_all();
      autoload_check($sformatf("fault %0d: empty part", round));
      image = random_image(100);
      if (all_zero(image)) image[7] = 1'b1;
      expected = session(image);
      ones.delete();
      zeros.delete();
      foreach (expected[i]) begin
        if (expected[i]) ones.push_back(i);
        else zeros.push_back(i);
      end
      case (round)
        0: begin
          fuse = ones[$urandom_range(ones.size()-1)];
          efuse.inject(fuse, WEAK, 3);
        end
        1: begin
          fuse = ones[$urandom_range(ones.size()-1)];
          efuse.inject(fuse, MARGIN_WEAK, 8);
        end
        2: begin
          fuse = ones[$urandom_range(ones.size()-1)];
          efuse.inject(fuse, UNBLOWABLE, 0);
        end
        3: begin
          fuse = zeros[$urandom_range(zeros.size()-1)];
          efuse.inject(fuse, PRE_BLOWN, 0);
        end
        default: begin
          fuse = ones[$urandom_range(ones.size()-1)];
          efuse.inject(fuse, MARGIN_WEAK, 2);
          reg_set(REG_MAX_PULSES, 1);
        end
      endcase
      tester_apply(image);
      run_program(run);
      reg_get(REG_FAIL_ADDR, value);
      case (round)
        0, 1: begin
          check_program(run, image, $sformatf("fault %0d", round));
          check_value(efuse.pulse_count(fuse), round == 0 ? 3 : 8, "pulses on the weak fuse");
        end
        2: begin
          check_value(run.result[7:0], RES_FUSE_NOT_BLOWN, "unblowable fuse");
          check_value(value, fuse, "FAIL_ADDR of the unblowable fuse");
          check_value(efuse.pulse_count(fuse), 8, "MAX_PULSES pulses on the unblowable fuse");
        end
        3: begin
          check_value(run.result[7:0], RES_FUSE_UNEXPECTED, "pre-blown fuse");
          check_value(value, fuse, "FAIL_ADDR of the pre-blown fuse");
        end
        default: begin
          check_value(run.result[7:0], RES_FUSE_NOT_BLOWN, "MAX_PULSES 1");
          check_value(value, fuse, "FAIL_ADDR with MAX_PULSES 1");
          check_value(efuse.pulse_count(fuse), 1, "one pulse with MAX_PULSES 1");
          reg_set(REG_MAX_PULSES, 8);
        end
      endcase
      check_value(run.end_after, run.start + expected.size(), "FUSE_END moved past the session");
      check(!prog_on && !fuse_prog_en, "program enable low after PROGRAM");
      check(pins() == image, "pins unchanged by PROGRAM");
      if (round >= 2) autoload_check($sformatf("autoload after failed PROGRAM %0d", round));
    end
  endtask

  task automatic test_overlap();
    logic       [31:0] value;
    program_run        run;
    bits_q             image;
    efuse.clear_all();
    place(session(image_fitting(100, 60)), 0);
    block_reset();
    repeat (3) @(negedge clk);
    command(CMD_LOAD);
    command(CMD_CHAIN_ACCESS);
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_CMD_REFUSED), 1, "CMD_REFUSED during the autoload");
    check_value(status_bit(value, ST_CHAIN_ACCESS), 0, "no access given during the autoload");
    check_value(status_bit(value, ST_BUSY), 1, "BUSY during the autoload");
    expect_result(0, RES_NONE, "RESULT during the autoload");
    reg_get(REG_COMMAND, value);
    check_value(value, 0, "COMMAND unchanged by ignored commands");
    check_load(0, "autoload with ignored commands");
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_CMD_REFUSED), 1, "CMD_REFUSED stays set");

    // A command during PROGRAM
    reg_get(REG_FUSE_END, value);
    image = image_fitting(FUSE_BITS - value, 100);
    tester_apply(image);
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_CMD_REFUSED), 0, "CMD_REFUSED cleared by an accepted command");
    fork
      run_program(run);
      begin
        repeat (50) @(negedge clk);
        command(CMD_READ_FUSE, 0);
        command(CMD_CHAIN_ACCESS);
        reg_get(REG_STATUS, value);
        check_value(status_bit(value, ST_CMD_REFUSED), 1, "CMD_REFUSED during PROGRAM");
        check_value(value[ST_COMMAND_MSB:ST_COMMAND_LSB], CMD_PROGRAM,
                    "COMMAND field during PROGRAM");
      end
    join
    check_program(run, image, "PROGRAM with ignored commands");
  endtask

  task automatic test_reset_in_pulse();
    bits_q        image;
    bits_q        fuses;
    int           cut;
    logic  [31:0] value;
    for (int round = 0; round < 5; round++) begin
      efuse.clear_all();
      if (round >= 2) place(session(image_fitting(120, 60)), 0);
      autoload_check($sformatf("reset round %0d: before", round));
      reg_get(REG_FUSE_END, value);
      image = image_fitting(FUSE_BITS - value, 100);
      tester_apply(image);
      fuses = session(image);
      cut   = 0;
      foreach (fuses[i]) cut += fuses[i];
      cut = (round == 0) ? 2 : (round == 1) ? cut : $urandom_range(cut, 1);
      reg_set(REG_KEY, PROGRAM_KEY);
      if (round == 4) begin
        // Cut the first re-pulse of a weak fuse in the verify pass
        int weak_fuse;
        reg_get(REG_FUSE_END, value);
        weak_fuse = -1;
        foreach (fuses[i]) if (fuses[i] && weak_fuse < 0 && i >= 40) weak_fuse = int'(value) + i;
        efuse.inject(weak_fuse, WEAK, 3);
        command(CMD_PROGRAM);
        cut = 0;
        while (cut < 2) begin
          @(posedge fuse_pulse);
          if (fuse_addr == weak_fuse) cut++;
        end
      end else begin
        command(CMD_PROGRAM);
        for (int p = 0; p < cut; p++) @(posedge fuse_pulse);
      end
      repeat ($urandom_range(3)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      #1 check(!fuse_pulse && !fuse_prog_en, "pulse and enable end in the first reset cycle");
      repeat (2) @(negedge clk);
      rst_n         = 1'b1;
      release_cycle = cycle;
      release_reads = reads_total;
      check_load(0, $sformatf("autoload after a reset in pulse %0d", cut));
    end
  endtask

  task automatic test_chain_access();
    bits_q        image;
    bits_q        unloaded;
    bits_q        other;
    logic  [31:0] value;
    autoload_check("empty part");
    image = random_image(100);

    // Without access: scan-out 0, strobes dropped
    tester_shift(image, unloaded);
    check(unloaded == zero_image(), "scan-out reads 0 without access");
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_DROPPED), 1, "DROPPED by shifts without access");

    // With access the node owns the chain, from the cycle after the write
    @(negedge clk);
    reg_write = 1'b1;
    reg_addr  = REG_COMMAND;
    reg_wdata = CMD_CHAIN_ACCESS;
    @(negedge clk);
    reg_write    = 1'b0;
    node_shift   = 1'b1;
    node_scan_in = image[0];
    #1 check(chain_shift && chain_in == image[0], "shift reaches the chain right after the write");
    @(negedge clk);
    node_shift = 1'b0;
    image.delete(0);
    image.push_back(1'b0);
    other = image;
    tester_shift(image, unloaded);
    node_pulse(node_update);
    command(CMD_CHAIN_RELEASE);
    check(pins() == other, "image applied through the node");
    node_pulse(node_capture);
    reg_get(REG_STATUS, value);
    check_value(status_bit(value, ST_CHAIN_ACCESS), 0, "access released");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    repeat (TEST_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", TEST_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "autoload_empty";
    // The fuse model sets itself up at time 0
    repeat (2) @(negedge clk);
    $display("test %s", test_name);
    case (test_name)
      "autoload_empty":        test_autoload_empty();
      "autoload_sessions":     test_autoload_sessions();
      "moved_spare":           test_moved_spare();
      "dense_list":            test_dense_list();
      "autoload_random":       test_autoload_random();
      "fallback":              test_fallback();
      "list_full":             test_list_full();
      "flaky":                 test_flaky();
      "busy_timeout":          test_busy_timeout();
      "timeout_at_verify":     test_timeout_at_verify();
      "image_changed_program": test_image_changed_program();
      "image_changed_verify":  test_image_changed_verify();
      "program":               test_program();
      "refusals":              test_refusals();
      "no_room":               test_no_room();
      "program_faults":        test_program_faults();
      "overlap":               test_overlap();
      "reset_in_pulse":        test_reset_in_pulse();
      "chain_access":          test_chain_access();
      default:                 check(1'b0, {"unknown test ", test_name});
    endcase
    repeat (5) @(negedge clk);
    if (!efuse.errors_expected) check_value(efuse.errors, 0, "fuse protocol errors");
    if (errors != 0) begin
      $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
      $fatal(1, "repair controller mismatch");
    end
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
