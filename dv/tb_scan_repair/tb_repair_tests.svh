// =============================================================================
// tb_repair_tests.svh: repair tests of the scan and repair harness
// =============================================================================

  import tb_repair_model_pkg::*;
  import zmb_efuse_pkg::*;

  // ===========================================================================
  // Harness view
  // ===========================================================================
  localparam int REP_N_SRAMS     = N_SRAMS;
  localparam int REP_REPAIR_BITS = SRAM_REPAIR_BITS;
  localparam int REP_CHAIN_BITS  = N_SRAMS * SRAM_REPAIR_BITS;
  localparam int REP_FUSE_BITS   = FUSE_BITS;
  localparam int REP_T_FUSE_ACC  = T_FUSE_ACC;
  localparam int REP_T_FUSE_REC  = T_FUSE_REC;
  localparam int REP_HW          = 32 / BUS_WIDTH;
  localparam int REP_CHAIN_NODE  = 1;

  // Short pulses keep the runs brief. The macro model needs PULSE_MIN cycles.
  localparam int REP_PULSE_WIDTH = 6;
  localparam int REP_PROG_SETUP  = 5;
  localparam int REP_PROG_HOLD   = 5;

  // ===========================================================================
  // Checks and state
  // ===========================================================================
  int      rep_checks;
  int      rep_errors;
  longint  rep_cycle;
  bit      rep_active;
  bit      rep_access;
  bit      rep_program_open;
  int      rep_session_first;
  int      rep_session_end;
  bit      rep_expect_valid;
  bit_list rep_expect_image;
  int      rep_pulses_seen;
  int      rep_fuse_words;
  int      rep_pulse_fuses   [$];

  function automatic void rep_check(bit ok, string what);
    rep_checks++;
    checks++;
    if (!ok) begin
      rep_errors++;
      fail(what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Repair pins as a chain image
  // ---------------------------------------------------------------------------
  // The pure helpers below are called from hundreds of places, so they stay
  // calls in the C++ model of the testbench instead of being inlined at each
  function automatic bit_list rep_image_of(logic [REP_N_SRAMS-1:0][REP_REPAIR_BITS-1:0] pins);
    /*verilator no_inline_task*/
    bit_list image;
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      for (int b = 0; b < REP_REPAIR_BITS; b++) image.push_back(pins[s][b]);
    end
    return image;
  endfunction

  function automatic bit_list rep_pins_image();
    return rep_image_of(sram_repair);
  endfunction

  function automatic bit rep_same(bit_list a, bit_list b);
    /*verilator no_inline_task*/
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string rep_image_text(bit_list image);
    /*verilator no_inline_task*/
    string text;
    text = "";
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      logic [31:0] pins;
      pins = '0;
      for (int b = 0; b < REP_REPAIR_BITS; b++) pins[b] = image[s*REP_REPAIR_BITS+b];
      text = {text, $sformatf(" %07h", pins)};
    end
    return text;
  endfunction

  // ===========================================================================
  // Invariants
  // ===========================================================================
  sram_repair_t rep_pins_d [REP_N_SRAMS];
  logic         rep_valid_d;
  logic         rep_pulse_d;

  always @(posedge clk) begin
    rep_cycle <= rep_cycle + 1;

    if (fuse_read === 1'b1) rep_fuse_words++;

    // Pulses only inside a PROGRAM, on the fuses of its session
    if (fuse_pulse === 1'b1 && rep_pulse_d !== 1'b1) begin
      rep_pulses_seen++;
      rep_pulse_fuses.push_back(int'(fuse_addr));
      if (rep_active) begin
        rep_check(rep_program_open, $sformatf("pulse on fuse %0d outside a PROGRAM", fuse_addr));
        rep_check(int'(fuse_addr) >= rep_session_first &&
                  int'(fuse_addr) < rep_session_end,
                  $sformatf("pulse on fuse %0d outside the session [%0d, %0d)",
                            fuse_addr, rep_session_first, rep_session_end));
      end
    end
    rep_pulse_d <= fuse_pulse;

    // Repair valid only with the applied session on the pins, which then
    // change only by an update of the tester
    if (rep_active && sn.repair_valid === 1'b1) begin
      if (rep_valid_d !== 1'b1 && rep_expect_valid) begin
        rep_check(rep_same(rep_pins_image(), rep_expect_image),
                  $sformatf("repair valid rose with pins%s, expected%s", rep_image_text(rep_pins_image()),
                            rep_image_text(rep_expect_image)));
      end
      if (rep_valid_d === 1'b1 && !rep_access) begin
        for (int s = 0; s < REP_N_SRAMS; s++) begin
          if (sram_repair[s] !== rep_pins_d[s])
            rep_check(1'b0, $sformatf("repair pins of SRAM %0d changed while repair valid", s));
        end
      end
    end
    for (int s = 0; s < REP_N_SRAMS; s++) rep_pins_d[s] <= sram_repair[s];
    rep_valid_d <= sn.repair_valid;
  end

  // Fuse port rules that hold in every test
  a_rep_pulse_enable :
  assert property (@(posedge clk) fuse_pulse |-> fuse_prog_en)
  else rep_check(1'b0, "fuse pulse without program enable");

  a_rep_fuse_address :
  assert property (@(posedge clk) (fuse_pulse || fuse_read) |-> int'(fuse_addr) < REP_FUSE_BITS)
  else rep_check(1'b0, $sformatf("fuse address %0d not below FUSE_BITS", fuse_addr));

  a_rep_reset_ends_pulse :
  assert property (@(posedge clk) !sn.rst_n |-> !fuse_pulse && !fuse_prog_en)
  else rep_check(1'b0, "pulse or program enable high in a block reset cycle");

  // Reset clears both stages, so the pins are zero from the first reset edge on
  logic rep_rst_d;

  always @(posedge clk) begin
    if (rep_active && sn.rst_n === 1'b0 && rep_rst_d === 1'b0) begin
      if (!rep_same(rep_pins_image(), rep_model.zero_image()))
        rep_check(1'b0, "repair pins not zero during the block reset");
      if (sn.repair_valid === 1'b1) rep_check(1'b0, "repair valid high during the block reset");
    end
    rep_rst_d <= sn.rst_n;
  end

  // ===========================================================================
  // SRAMs behind the repair pins
  // ===========================================================================
  // Generate blocks take only constant indices, so every SRAM serves the
  // requests posted here by the tests
  typedef enum int {
    REP_SRAM_CLEAR,
    REP_SRAM_INJECT,
    REP_SRAM_PROPOSE,
    REP_SRAM_CHECK
  } rep_sram_op_e;

  rep_sram_op_e rep_sram_op;
  int           rep_sram_target;
  int           rep_sram_row;
  int           rep_sram_col;
  bit           rep_sram_value;
  int           rep_sram_served;
  event         rep_sram_go;
  bit           rep_sram_ok       [REP_N_SRAMS];
  sram_repair_t rep_sram_proposal [REP_N_SRAMS];

  for (genvar s = 0; s < REP_N_SRAMS; s++) begin : g_rep_sram
    zmb_sram_model rep_sram (.i_repair(sram_repair[s]));

    always @(rep_sram_go) begin
      bit passed;
      case (rep_sram_op)
        REP_SRAM_CLEAR:   rep_sram.clear_faults();
        REP_SRAM_INJECT:  if (rep_sram_target == s) rep_sram.inject(rep_sram_row, rep_sram_col, rep_sram_value);
        REP_SRAM_PROPOSE: rep_sram_ok[s] = rep_sram.propose_repair(rep_sram_proposal[s]);
        default: begin
          rep_sram.self_check(passed);
          rep_sram_ok[s] = passed;
        end
      endcase
      rep_sram_served++;
    end
  end

  task automatic rep_sram_request(rep_sram_op_e op, int target = 0, int row = 0, int col = 0, bit value = 1'b0);
    rep_sram_op     = op;
    rep_sram_target = target;
    rep_sram_row    = row;
    rep_sram_col    = col;
    rep_sram_value  = value;
    rep_sram_served = 0;
    ->rep_sram_go;
    wait (rep_sram_served == REP_N_SRAMS);
  endtask

  // ===========================================================================
  // Bus access
  // ===========================================================================
  function automatic logic [15:0] rep_instrument(logic [7:0] offset);
    /*verilator no_inline_task*/
    return 16'h0100 + offset;
  endfunction

  task automatic rep_write(logic [7:0] offset, logic [31:0] value);
    bus.write_reg(6'd0, rep_instrument(offset), value);
  endtask

  task automatic rep_read(logic [7:0] offset, output logic [31:0] value);
    bus.read_reg(6'd0, rep_instrument(offset), value);
  endtask

  task automatic rep_command(command_e code, int word = 0, bit margin = 1'b0);
    command_t command;
    command        = '0;
    command.code   = code;
    command.margin = margin;
    command.word   = 16'(word);
    rep_write(REG_COMMAND, command);
  endtask

  // Polls STATUS until BUSY is low. end_cycle is the cycle of the first
  // read that saw it low.
  task automatic rep_wait_idle(output longint end_cycle, input int limit = 200000);
    logic [31:0] status;
    longint      first;
    longint      start;
    tb_sn_pkg::value_q values;
    start = rep_cycle;
    forever begin
      bus.read_start(6'd0, rep_instrument(REG_STATUS), 1, 1'b0, first);
      end_cycle = rep_cycle - REP_HW;
      bus.read_collect(first, 1, values);
      status = values[0];
      if (!status[ST_BUSY]) begin
        controller.idle_seen();
        break;
      end
      if (rep_cycle - start > limit) begin
        rep_check(1'b0, "controller still busy after the limit");
        break;
      end
    end
  endtask

  task automatic rep_wait_valid(output longint seen_cycle, input int limit = 200000);
    int cycles;
    cycles = 0;
    while (sn.repair_valid !== 1'b1 && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    seen_cycle = rep_cycle;
    rep_check(sn.repair_valid === 1'b1, "repair valid did not rise");
  endtask

  // ---------------------------------------------------------------------------
  // Repair chain node
  // ---------------------------------------------------------------------------
  task automatic rep_chain_node_setup();
    bus.set_frame_words(1);
    bus.write_reg(6'(REP_CHAIN_NODE), zmb_sn_pkg::NODE_ENABLE, 32'd1);
  endtask

  // Shifts image bit 0 in first and returns the bits read from the tail
  task automatic rep_scan_image(bit_list image, output bit_list tail);
    tb_sn_pkg::value_q words;
    longint            first;
    foreach (image[i]) words.push_back(32'(image[i]));
    first = bus.words_in + REP_HW;
    bus.scan(image.size(), words);
    bus.wait_output(first + image.size());
    tail = {};
    foreach (image[i]) tail.push_back(bus.out_words[first+i][0]);
  endtask

  // The strobe comes as the payload word leaves the node, and the stages
  // change one edge later
  task automatic rep_update();
    bus.update(6'(REP_CHAIN_NODE), 1);
    repeat (REP_CHAIN_NODE + 3) @(negedge clk);
  endtask

  task automatic rep_capture();
    bus.capture(6'(REP_CHAIN_NODE), 2);
    repeat (REP_CHAIN_NODE + 3) @(negedge clk);
  endtask

  task automatic rep_chain_access();
    rep_command(CMD_CHAIN_ACCESS);
    rep_access = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic rep_chain_release();
    rep_command(CMD_CHAIN_RELEASE);
    repeat (2) @(negedge clk);
    rep_access = 1'b0;
  endtask

  // Tester repair through the node: access, shift, update and release
  task automatic rep_load_image(bit_list image);
    bit_list tail;
    rep_chain_node_setup();
    rep_chain_access();
    rep_scan_image(image, tail);
    rep_update();
    rep_chain_release();
  endtask

  // ===========================================================================
  // Fuses
  // ===========================================================================
  task automatic rep_fuse_clear();
    efuse.clear_all();
  endtask

  task automatic rep_preload_bits(int start, bit_list bits);
    foreach (bits[i]) if (bits[i]) efuse.preload(start + i, 1'b1);
  endtask

  // Returns the fuse after the session
  task automatic rep_preload_session(int start, bit_list image, output int next);
    bit_list bits;
    bits = rep_model.codec.session(image);
    rep_preload_bits(start, bits);
    next = start + bits.size();
  endtask

  // The model reads the macro state (blown, pulses, faults) before each
  // prediction; only outputs of the design are checked against it.
  function automatic void rep_sync_fuses();
    for (int f = 0; f < REP_FUSE_BITS; f++) begin
      rep_model.fuses.preloaded[f] = efuse.preloaded[f];
      rep_model.fuses.pulses[f]    = efuse.pulses[f];
      rep_model.fuses.fault[f]     = efuse.fault[f];
      rep_model.fuses.fault_n[f]   = efuse.fault_pulses[f];
    end
  endfunction

  // ===========================================================================
  // Resets and autoload
  // ===========================================================================
  task automatic rep_begin(string name);
    $display("repair test %s", name);
    rep_active = 1'b1;
  endtask

  // Block reset with the prediction of the autoload that follows armed
  task automatic rep_block_reset_start(int cycles = 2);
    load_outcome outcomes[$];
    rep_sync_fuses();
    rep_model.block_reset();
    rep_model.load_outcomes(outcomes);
    rep_expect_valid = outcomes.size() == 1;
    if (rep_expect_valid) rep_expect_image = outcomes[0].image;
    rep_access       = 1'b0;
    rep_program_open = 1'b0;
    bus.block_reset(cycles);
  endtask

  // Observed outcome of the last autoload or LOAD, from the registers and pins
  task automatic rep_observe_load(output load_outcome seen, output logic [31:0] status,
                                  output logic [31:0] result);
    logic [31:0] sessions;
    logic [31:0] fuse_end;
    rep_read(REG_STATUS, status);
    rep_read(REG_RESULT, result);
    rep_read(REG_SESSIONS, sessions);
    rep_read(REG_FUSE_END, fuse_end);
    seen               = new();
    seen.result        = int'(result[7:0]);
    seen.repair_error  = status[ST_REPAIR_ERROR];
    seen.no_session    = status[ST_NO_SESSION];
    seen.fallback      = status[ST_FALLBACK];
    seen.header_error  = status[ST_HEADER_ERROR];
    seen.apply_rerun   = status[ST_APPLY_RERUN];
    seen.list_full     = status[ST_LIST_FULL];
    seen.loaded        = status[ST_LOADED];
    seen.passed        = int'(sessions[7:0]);
    seen.failed        = int'(sessions[15:8]);
    seen.applied_start = int'(sessions[31:16]);
    seen.fuse_end      = int'(fuse_end[15:0]);
    seen.image         = rep_pins_image();
  endtask

  // Compares the autoload or LOAD that just ended with every outcome the
  // model allows, and takes the matching one as the new model state
  task automatic rep_check_load_step(int command, string what, output load_outcome matched);
    load_outcome outcomes[$];
    load_outcome seen;
    logic [31:0] status;
    logic [31:0] result;
    bit          found;
    rep_sync_fuses();
    rep_model.load_outcomes(outcomes);
    rep_observe_load(seen, status, result);
    found   = 1'b0;
    matched = null;
    foreach (outcomes[i]) begin
      if (!found && outcomes[i].same(seen) &&
          (outcomes[i].result != int'(RES_OK) || outcomes[i].no_session ||
           outcomes[i].applied_start == seen.applied_start)) begin
        found   = 1'b1;
        matched = outcomes[i];
      end
    end
    rep_check(found, $sformatf("%s: outcome %s pins%s not among the %0d the model allows", what,
                               seen.describe(), rep_image_text(seen.image), outcomes.size()));
    if (!found) foreach (outcomes[i]) $display("  allowed: %s pins%s", outcomes[i].describe(),
                                             rep_image_text(outcomes[i].image));
    rep_check(result[11:8] == 4'(command),
              $sformatf("%s: RESULT command %0d, expected %0d", what, result[11:8], command));
    rep_check(status[ST_BUSY] == 1'b0 && status[ST_REPAIR_VALID] == 1'b1,
              $sformatf("%s: STATUS 0x%08h busy or not valid", what, status));
    rep_check(status[ST_REPAIR_ERROR] == (sn.repair_error === 1'b1) &&
              sn.repair_valid === 1'b1,
              $sformatf("%s: repair valid and error ports disagree with STATUS 0x%08h", what, status));
    rep_check(status[ST_CHAIN_ACCESS] == rep_model.chain_held,
              $sformatf("%s: CHAIN_ACCESS %0b", what, status[ST_CHAIN_ACCESS]));
    rep_check(status[ST_COMMAND_MSB:ST_COMMAND_LSB] == 4'(command),
              $sformatf("%s: STATUS command %0d, expected %0d", what,
                        status[ST_COMMAND_MSB:ST_COMMAND_LSB], command));
    if (matched == null) matched = seen;
    controller.adopt_load(matched);
    rep_check(status[ST_DROPPED] == rep_model.dropped, $sformatf("%s: DROPPED %0b", what, status[ST_DROPPED]));
  endtask

  // Block reset, autoload and its check. cycles is the autoload time.
  task automatic rep_reset_and_load(string what, output load_outcome matched, output longint cycles);
    longint start;
    longint seen;
    rep_block_reset_start();
    start = rep_cycle;
    rep_wait_valid(seen);
    cycles = seen - start;
    rep_check_load(int'(CMD_NONE), what, matched);
  endtask

  task automatic rep_setup_registers();
    rep_write(REG_PULSE_WIDTH, REP_PULSE_WIDTH);
    rep_write(REG_PROG_TIMING, {16'(REP_PROG_HOLD), 16'(REP_PROG_SETUP)});
  endtask

  // ===========================================================================
  // PROGRAM
  // ===========================================================================
  // Writes the key and PROGRAM, waits for the end and checks result, pulses,
  // FAIL_ADDR and FUSE_END against the model. cycles is the command time.
  task automatic rep_program_step(string what, output program_outcome expected, output longint cycles,
                                  input bit with_key);
    logic [31:0] value;
    longint      start;
    longint      finish;
    int          pulses_before;
    int          words_before;

    rep_sync_fuses();
    if (with_key) rep_write(REG_KEY, PROGRAM_KEY);
    expected          = rep_model.preview_program();
    rep_session_first = expected.start;
    rep_session_end   = expected.start + expected.session.size();
    rep_program_open  = 1'b1;
    pulses_before     = rep_pulses_seen;
    rep_pulse_fuses   = {};
    words_before      = rep_fuse_words;

    rep_command(CMD_PROGRAM);
    start = rep_cycle;
    rep_wait_idle(finish);
    cycles           = finish - start;
    rep_program_open = 1'b0;
    expected.words_read      = rep_fuse_words - words_before;

    rep_read(REG_RESULT, value);
    rep_check(value[7:0] == 8'(expected.result) && value[11:8] == 4'(CMD_PROGRAM),
              $sformatf("%s: PROGRAM result %s (0x%0h), expected %s", what, result_name(int'(value[7:0])),
                        value, result_name(expected.result)));
    rep_read(REG_FUSE_END, value);
    rep_check(int'(value[15:0]) == expected.fuse_end,
              $sformatf("%s: FUSE_END %0d, expected %0d", what, value[15:0], expected.fuse_end));
    rep_read(REG_FAIL_ADDR, value);
    rep_check(int'(value[15:0]) == expected.fail_addr,
              $sformatf("%s: FAIL_ADDR %0d, expected %0d", what, value[15:0], expected.fail_addr));
    rep_read(REG_STATUS, value);
    rep_check(!value[ST_BUSY] && value[ST_COMMAND_MSB:ST_COMMAND_LSB] == 4'(CMD_PROGRAM) &&
              !value[ST_CMD_REFUSED], $sformatf("%s: STATUS 0x%08h after PROGRAM", what, value));
    rep_read(REG_KEY, value);
    rep_check(value == 32'd0, $sformatf("%s: KEY reads 0x%08h", what, value));
    rep_check(rep_pulse_fuses.size() == expected.pulsed.size(),
              $sformatf("%s: %0d pulses, expected %0d", what, rep_pulse_fuses.size(), expected.pulsed.size()));
    for (int i = 0; i < rep_pulse_fuses.size() && i < expected.pulsed.size(); i++) begin
      if (rep_pulse_fuses[i] != expected.pulsed[i]) begin
        rep_check(1'b0, $sformatf("%s: pulse %0d on fuse %0d, expected %0d", what, i, rep_pulse_fuses[i],
                                  expected.pulsed[i]));
        break;
      end
    end
    rep_check(rep_same(rep_pins_image(), rep_model.update_stage),
              $sformatf("%s: pins changed by PROGRAM", what));

    // A session that passed its verify reads back exactly at margin
    if (expected.result == int'(RES_OK)) begin
      foreach (expected.session[i]) begin
        if (efuse.blown_state(expected.start + i) != expected.session[i]) begin
          rep_check(1'b0, $sformatf("%s: fuse %0d reads %0b at margin after PROGRAM", what, expected.start + i,
                                    efuse.blown_state(expected.start + i)));
          break;
        end
      end
    end
    rep_sync_fuses();
  endtask

  // The load check and PROGRAM are long and called from many places. They
  // run in one server process each, so their code is built once instead of
  // at every call.
  event           rep_load_go;
  bit             rep_load_busy;
  int             rep_load_command;
  string          rep_load_what;
  load_outcome    rep_load_matched;

  event           rep_program_go;
  bit             rep_program_busy;
  string          rep_program_what;
  bit             rep_program_key;
  program_outcome rep_program_expected;
  longint         rep_program_cycles;

  initial begin
    forever begin
      @(rep_load_go);
      rep_check_load_step(rep_load_command, rep_load_what, rep_load_matched);
      rep_load_busy = 1'b0;
    end
  end

  initial begin
    forever begin
      @(rep_program_go);
      rep_program_step(rep_program_what, rep_program_expected, rep_program_cycles, rep_program_key);
      rep_program_busy = 1'b0;
    end
  end

  task automatic rep_check_load(int command, string what, output load_outcome matched);
    rep_load_command = command;
    rep_load_what    = what;
    rep_load_busy    = 1'b1;
    ->rep_load_go;
    wait (!rep_load_busy);
    matched = rep_load_matched;
  endtask

  task automatic rep_program(string what, output program_outcome expected, output longint cycles,
                             input bit with_key = 1'b1);
    rep_program_what = what;
    rep_program_key  = with_key;
    rep_program_busy = 1'b1;
    ->rep_program_go;
    wait (!rep_program_busy);
    expected = rep_program_expected;
    cycles   = rep_program_cycles;
  endtask

  // Chain image after three rotations: capture, then read back through the
  // node without an update
  task automatic rep_check_shift_stage(bit_list expected, string what);
    bit_list tail;
    rep_chain_node_setup();
    rep_chain_access();
    rep_scan_image(expected, tail);
    rep_check(rep_same(tail, expected), $sformatf("%s: shift stage%s, expected%s", what,
                                                  rep_image_text(tail), rep_image_text(expected)));
    rep_chain_release();
  endtask

  task automatic rep_expect_result(int code, int command, string what);
    logic [31:0] value;
    rep_read(REG_RESULT, value);
    rep_check(value[7:0] == 8'(code) && value[11:8] == 4'(command),
              $sformatf("%s: RESULT %s command %0d, expected %s command %0d", what,
                        result_name(int'(value[7:0])), value[11:8], result_name(code), command));
  endtask

  task automatic rep_expect_status_bit(int position, bit value, string what);
    logic [31:0] status;
    rep_read(REG_STATUS, status);
    rep_check(status[position] == value, $sformatf("%s: STATUS bit %0d is %0b (0x%08h)", what, position,
                                                   status[position], status));
  endtask

  task automatic rep_run_command(command_e code, int result, string what, int word = 0, bit margin = 1'b0);
    longint finish;
    rep_command(code, word, margin);
    rep_wait_idle(finish);
    rep_expect_result(result, int'(code), what);
  endtask

  // ===========================================================================
  // Images
  // ===========================================================================
  class rep_sram_repair;
    rand bit [8:0] row0;
    rand bit [8:0] row1;
    rand bit [5:0] col;
    rand bit       row0_en;
    rand bit       row1_en;
    rand bit       col_en;
    constraint c_distinct {row0_en && row1_en -> row0 != row1;}
  endclass

  function automatic bit_list rep_image(sram_repair_t repairs[REP_N_SRAMS]);
    /*verilator no_inline_task*/
    bit_list image;
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      for (int b = 0; b < REP_REPAIR_BITS; b++) image.push_back(b < $bits(sram_repair_t) ? repairs[s][b] : 1'b0);
    end
    return image;
  endfunction

  function automatic bit_list rep_random_image(int density);
    sram_repair_t   repairs[REP_N_SRAMS];
    rep_sram_repair item;
    item = new();
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      repairs[s] = '0;
      if ($urandom_range(99) < density) begin
        void'(item.randomize());
        repairs[s] = '{col: item.col, col_en: item.col_en, row1: item.row1, row1_en: item.row1_en,
                       row0: item.row0, row0_en: item.row0_en};
      end
    end
    return rep_image(repairs);
  endfunction

  // One SRAM repaired, so a few sessions fit the small arrays
  function automatic bit_list rep_small_image();
    sram_repair_t   repairs[REP_N_SRAMS];
    rep_sram_repair item;
    int             sram;
    item = new();
    sram = $urandom_range(REP_N_SRAMS - 1);
    for (int s = 0; s < REP_N_SRAMS; s++) repairs[s] = '0;
    void'(item.randomize());
    repairs[sram] = '{col: item.col, col_en: item.col_en, row1: item.row1, row1_en: item.row1_en,
                      row0: item.row0, row0_en: 1'b1};
    return rep_image(repairs);
  endfunction

  function automatic bit_list rep_one_repair(int sram, int row);
    sram_repair_t repairs[REP_N_SRAMS];
    for (int s = 0; s < REP_N_SRAMS; s++) repairs[s] = '0;
    repairs[sram].row0_en = 1'b1;
    repairs[sram].row0    = 9'(row);
    return rep_image(repairs);
  endfunction


  // ===========================================================================
  // Test steps
  // ===========================================================================
  task automatic rep_fresh_part(string name);
    rep_begin(name);
    rep_fuse_clear();
    rep_sram_request(REP_SRAM_CLEAR);
  endtask

  // Tester repair through the node, then the key and PROGRAM
  task automatic rep_load_and_program(bit_list image, string what, output program_outcome expected,
                                      output longint cycles);
    rep_load_image(image);
    rep_check(rep_same(rep_pins_image(), image), $sformatf("%s: pins%s after the update, expected%s", what,
                                                           rep_image_text(rep_pins_image()), rep_image_text(image)));
    rep_program(what, expected, cycles);
  endtask

  // Index of the n-th fuse of a session that holds value
  function automatic int rep_fuse_with(bit_list session, bit value, int n, int first = 0, int last = -1);
    /*verilator no_inline_task*/
    int seen;
    seen = 0;
    if (last < 0) last = session.size() - 1;
    for (int i = first; i <= last; i++) begin
      if (session[i] == value) begin
        if (seen == n) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int rep_count_ones(bit_list bits);
    /*verilator no_inline_task*/
    int ones;
    ones = 0;
    foreach (bits[i]) ones += bits[i];
    return ones;
  endfunction

  // Filler session of any payload length, with a right header and CRC. Its
  // zero payload decodes only when the literals give exactly CHAIN_BITS.
  function automatic bit_list rep_filler(int length);
    bit_list     bits;
    logic [15:0] crc;
    bits = rep_model.codec.header(length);
    for (int i = 0; i < length; i++) bits.push_back(1'b0);
    crc = rep_model.codec.crc_of(bits);
    for (int i = SESSION_CRC_W - 1; i >= 0; i--) bits.push_back(crc[i]);
    return bits;
  endfunction

  // ===========================================================================
  // Autoload
  // ===========================================================================
  task automatic rep_test_autoload_empty();
    load_outcome outcome;
    longint      cycles;
    logic [31:0] value;
    rep_fresh_part("autoload_empty");
    rep_reset_and_load("empty array", outcome, cycles);
    rep_check(outcome.no_session && outcome.loaded && outcome.fuse_end == 0,
              $sformatf("empty array: %s", outcome.describe()));

    // Reset values
    rep_read(REG_COMMAND, value);
    rep_check(value == 32'd0, $sformatf("COMMAND 0x%08h after reset", value));
    rep_read(REG_PULSE_WIDTH, value);
    rep_check(value == 32'(PULSE_WIDTH_RESET), $sformatf("PULSE_WIDTH %0d after reset", value));
    rep_read(REG_PROG_TIMING, value);
    rep_check(value == {PROG_HOLD_RESET, PROG_SETUP_RESET}, $sformatf("PROG_TIMING 0x%08h after reset", value));
    rep_read(REG_MAX_PULSES, value);
    rep_check(value == 32'(MAX_PULSES_RESET), $sformatf("MAX_PULSES %0d after reset", value));
    rep_read(REG_FAIL_ADDR, value);
    rep_check(value == 32'd0, $sformatf("FAIL_ADDR 0x%08h after reset", value));
    rep_read(REG_FUSE_DATA, value);
    rep_check(value == 32'd0, $sformatf("FUSE_DATA 0x%08h after reset", value));

    // Bits above a field
    rep_write(REG_MAX_PULSES, 32'hFFFF_FFF3);
    rep_read(REG_MAX_PULSES, value);
    rep_check(value == 32'h3, $sformatf("MAX_PULSES reads 0x%08h after 0xFFFFFFF3", value));
    rep_write(REG_PULSE_WIDTH, 32'hABCD_1234);
    rep_read(REG_PULSE_WIDTH, value);
    rep_check(value == 32'h1234, $sformatf("PULSE_WIDTH reads 0x%08h", value));
    rep_write(REG_KEY, PROGRAM_KEY);
    rep_read(REG_KEY, value);
    rep_check(value == 32'd0, $sformatf("KEY reads 0x%08h", value));

    // A write to a read-only register is refused by the node
    bus.write_reg(6'd0, zmb_sn_pkg::NODE_STATUS, 32'hF);
    rep_write(REG_FUSE_END, 32'h55);
    bus.read_reg(6'd0, zmb_sn_pkg::NODE_STATUS, value);
    rep_check(value[zmb_sn_pkg::STATUS_WRITE_REFUSED], "write to FUSE_END not refused by the node");
    rep_read(REG_FUSE_END, value);
    rep_check(value == 32'd0, $sformatf("FUSE_END 0x%08h after a refused write", value));
    rep_read(REG_RESULT, value);
    rep_check(value == 32'h0000_0001, $sformatf("RESULT 0x%08h after the autoload", value));
  endtask

  task automatic rep_test_autoload_one();
    load_outcome outcome;
    longint      cycles;
    logic [31:0] status;
    logic [31:0] result;
    bit_list     image;
    int          next;
    rep_fresh_part("autoload_one");
    image = rep_random_image(100);
    rep_preload_session(0, image, next);

    // Access in the first cycle after the reset, while the autoload runs
    rep_block_reset_start();
    rep_read(REG_STATUS, status);
    rep_read(REG_RESULT, result);
    rep_check(status[ST_BUSY] && !status[ST_REPAIR_VALID] && sn.repair_valid !== 1'b1,
              $sformatf("STATUS 0x%08h during the autoload", status));
    rep_check(result == 32'd0, $sformatf("RESULT 0x%08h during the autoload, expected NONE", result));
    rep_wait_valid(cycles);
    rep_check_load(int'(CMD_NONE), "one session", outcome);
    rep_check(rep_same(rep_pins_image(), image) && outcome.passed == 1 && outcome.fuse_end == next,
              $sformatf("one session: %s", outcome.describe()));

    // The shift stages hold the image too
    rep_check_shift_stage(image, "one session");
  endtask

  // Review R1: the newer session moves a repair to the other spare row and
  // puts a new row on the first; nothing of the older one may be merged in
  task automatic rep_test_moved_spare();
    sram_repair_t   older [REP_N_SRAMS];
    sram_repair_t   newer [REP_N_SRAMS];
    sram_repair_t   third [REP_N_SRAMS];
    bit_list        image_older;
    bit_list        image_newer;
    bit_list        image_third;
    load_outcome    outcome;
    program_outcome programmed;
    longint         cycles;
    int             next;
    rep_fresh_part("moved_spare");
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      older[s] = '0;
      newer[s] = '0;
      third[s] = '0;
    end
    older[REP_N_SRAMS-1] = '{col: 6'd0, col_en: 1'b0, row1: 9'd0, row1_en: 1'b0, row0: 9'd301, row0_en: 1'b1};
    newer[REP_N_SRAMS-1] = '{col: 6'd0, col_en: 1'b0, row1: 9'd301, row1_en: 1'b1, row0: 9'd34, row0_en: 1'b1};
    third[REP_N_SRAMS-1] = '{col: 6'd17, col_en: 1'b1, row1: 9'd0, row1_en: 1'b0, row0: 9'd301, row0_en: 1'b1};
    older[0]             = '{col: 6'd5, col_en: 1'b1, row1: 9'd0, row1_en: 1'b0, row0: 9'd0, row0_en: 1'b0};
    image_older          = rep_image(older);
    image_newer          = rep_image(newer);
    image_third          = rep_image(third);
    rep_preload_session(0, image_older, next);
    rep_preload_session(next, image_newer, next);
    rep_reset_and_load("moved spare", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image_newer) && outcome.passed == 2 && !outcome.fallback,
              $sformatf("moved spare: pins%s, expected%s", rep_image_text(rep_pins_image()),
                        rep_image_text(image_newer)));

    // The same move written by PROGRAM
    rep_setup_registers();
    rep_load_and_program(image_third, "third session", programmed, cycles);
    rep_reset_and_load("third session", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image_third) && outcome.passed == 3,
              $sformatf("third session: pins%s", rep_image_text(rep_pins_image())));
  endtask

  // Review R1: a trial image shifted in without an update is not kept by LOAD
  task automatic rep_test_load_trial_image();
    bit_list     image;
    bit_list     trial;
    bit_list     tail;
    load_outcome outcome;
    longint      cycles;
    int          next;
    int          low_seen;
    rep_fresh_part("load_trial_image");
    image = rep_random_image(100);
    rep_preload_session(0, image, next);
    rep_reset_and_load("before the trial", outcome, cycles);

    trial = rep_random_image(100);
    foreach (trial[i]) trial[i] = trial[i] | image[i];
    rep_chain_node_setup();
    rep_chain_access();
    rep_scan_image(trial, tail);
    rep_check(rep_same(tail, image), "trial: the chain did not return the applied image");

    // Capture under access takes the trial back out of the shift stages
    rep_capture();
    rep_scan_image(trial, tail);
    rep_check(rep_same(tail, image), "trial: capture did not copy the update stages");
    rep_chain_release();
    rep_check(rep_same(rep_pins_image(), image), "trial: pins changed without an update");

    // LOAD drops repair valid until it ends
    rep_expect_valid = 1'b1;
    rep_expect_image = image;
    rep_command(CMD_LOAD);
    low_seen = 0;
    repeat (4) begin
      @(negedge clk);
      if (sn.repair_valid === 1'b0) low_seen++;
    end
    rep_check(low_seen > 0, "LOAD: repair valid stayed high");
    rep_wait_valid(cycles);
    rep_wait_idle(cycles);
    rep_check_load(int'(CMD_LOAD), "LOAD after the trial", outcome);
    rep_check(rep_same(rep_pins_image(), image), "LOAD after the trial: pins differ from the session");
    rep_check_shift_stage(image, "LOAD after the trial");
  endtask

  // Review R1: newest session broken, the one before it is applied
  task automatic rep_test_fallback();
    bit_list     images[3];
    bit_list     session;
    int          starts[4];
    load_outcome outcome;
    longint      cycles;
    int          fuse;
    rep_fresh_part("fallback");
    for (int kind = 0; kind < 3; kind++) begin
      rep_fuse_clear();
      starts[0] = 0;
      // Sessions of one literal and one run, so three fit the small array
      for (int i = 0; i < 3; i++) begin
        images[i]    = rep_model.zero_image();
        images[i][i] = 1'b1;
        rep_preload_session(starts[i], images[i], starts[i+1]);
      end
      session = rep_model.codec.session(images[2]);

      // A zero fuse of the newest session blown: in its payload, in its CRC,
      // or in its header, which ends the list there
      case (kind)
        0: fuse = rep_fuse_with(session, 1'b0, 3, SESSION_HEADER_W, session.size() - SESSION_CRC_W - 1);
        1: fuse = rep_fuse_with(session, 1'b0, 0, session.size() - SESSION_CRC_W);
        default: fuse = rep_fuse_with(session, 1'b0, 0, 8, 23);
      endcase
      efuse.preload(starts[2] + fuse, 1'b1);
      rep_reset_and_load($sformatf("fallback %0d", kind), outcome, cycles);
      rep_check(rep_same(rep_pins_image(), images[1]),
                $sformatf("fallback %0d: pins%s, expected the second session%s", kind,
                          rep_image_text(rep_pins_image()), rep_image_text(images[1])));
      if (kind < 2) rep_check(outcome.fallback && outcome.failed == 1 && outcome.passed == 2,
                              $sformatf("fallback %0d: %s", kind, outcome.describe()));
      else rep_check(outcome.header_error && !outcome.loaded && outcome.failed == 1 && outcome.fallback,
                     $sformatf("fallback %0d: %s", kind, outcome.describe()));
    end
  endtask

  task automatic rep_test_autoload_time();
    load_outcome outcome;
    longint      cycles;
    longint      bound;
    int          words_before;
    int          next;
    bit_list     image;
    string       verdict;
    rep_fresh_part("autoload_time");
    next  = 0;
    image = rep_small_image();
    while (next + rep_model.codec.session_fuses(image) <= REP_FUSE_BITS - SESSION_HEADER_W) begin
      rep_preload_session(next, image, next);
      image = rep_random_image(50);
    end
    words_before = rep_fuse_words;
    rep_reset_and_load("autoload time", outcome, cycles);
    bound = rep_model.load_bound(outcome.apply_passes, rep_fuse_words - words_before, REP_T_FUSE_ACC);
    verdict = cycles <= bound ? "PASS" : "FAIL";
    $display("TARGET autoload_time value=%0d limit=%0d %s", cycles, bound, verdict);
    $display("autoload time: %0d sessions, %0d fuse words read, %0d by the model's count, %0d apply passes",
             outcome.passed + outcome.failed, rep_fuse_words - words_before, outcome.words_read,
             outcome.apply_passes);
    rep_check(cycles <= bound, $sformatf("autoload took %0d cycles, bound %0d", cycles, bound));
  endtask
  // ===========================================================================
  // PROGRAM
  // ===========================================================================
  task automatic rep_program_target(string name, program_outcome expected, longint cycles,
                                    int pulse_width = REP_PULSE_WIDTH, int prog_setup = REP_PROG_SETUP);
    longint bound;
    string  verdict;
    bound = rep_model.program_bound(expected.pulses, pulse_width, REP_T_FUSE_REC, prog_setup,
                                    expected.words_read, REP_T_FUSE_ACC);
    verdict = cycles <= bound ? "PASS" : "FAIL";
    $display("TARGET %s value=%0d limit=%0d %s", name, cycles, bound, verdict);
    $display("%s: %0d pulses, %0d fuse words read, %0d session fuses", name, expected.pulses,
             expected.words_read, expected.session.size());
    rep_check(cycles <= bound, $sformatf("%s: PROGRAM took %0d cycles, bound %0d", name, cycles, bound));
  endtask

  // Review R2: PROGRAM time at one pulse a fuse and at many
  task automatic rep_test_program_time();
    program_outcome expected;
    load_outcome    outcome;
    longint         cycles;
    bit_list        image;
    bit_list        session;
    int             start;
    rep_fresh_part("program_time");
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();

    // One repair bit, one pulse a fuse
    image    = rep_model.zero_image();
    image[0] = 1'b1;
    rep_load_and_program(image, "one bit", expected, cycles);
    rep_check(expected.result == int'(RES_OK), "one bit: model expected no OK");
    rep_program_target("program_time_one_pulse", expected, cycles);
    rep_reset_and_load("after one bit", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image), "one bit: autoload did not restore the image");

    // Every fuse needs MAX_PULSES pulses
    rep_fuse_clear();
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();
    rep_write(REG_MAX_PULSES, 32'd15);
    rep_model.max_pulses = 15;
    image   = rep_model.zero_image();
    image[3] = 1'b1;
    image[REP_CHAIN_BITS-1] = 1'b1;
    session = rep_model.codec.session(image);
    start   = rep_model.fuse_end;
    foreach (session[i]) if (session[i]) efuse.inject(start + i, WEAK, 15);
    rep_load_and_program(image, "weak fuses", expected, cycles);
    rep_check(expected.result == int'(RES_OK) && expected.pulses == 15 * rep_count_ones(session),
              $sformatf("weak fuses: model gives %s", expected.describe()));
    rep_program_target("program_time_many_pulses", expected, cycles);
    rep_reset_and_load("after weak fuses", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image), "weak fuses: autoload did not restore the image");

    // A dense image, many fuses at one pulse
    rep_fuse_clear();
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();
    image = rep_model.zero_image();
    for (int i = 0; i < REP_CHAIN_BITS && rep_model.codec.session_fuses(image) < REP_FUSE_BITS - 20; i++) begin
      image[i] = 1'($urandom_range(1));
    end
    rep_load_and_program(image, "dense image", expected, cycles);
    rep_program_target("program_time_dense", expected, cycles);

    // The same image at the reset pulse width and timing
    rep_fuse_clear();
    rep_reset_and_load("empty array", outcome, cycles);
    rep_load_and_program(image, "dense image at reset timing", expected, cycles);
    rep_program_target("program_time_reset_width", expected, cycles, int'(PULSE_WIDTH_RESET),
                       int'(PROG_SETUP_RESET));
  endtask

  // Review R3: list ends at the last fuse, with 1 to 31 fuses left, at a
  // header that runs past the array, and PROGRAM one fuse short of room
  task automatic rep_test_array_full();
    bit_list        image;
    bit_list        filler;
    bit_list        good;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    int             next;
    int             length;
    rep_fresh_part("array_full");
    image = rep_one_repair(0, 77);
    good  = rep_model.codec.session(image);

    for (int left = 0; left <= 33; left++) begin
      length = REP_FUSE_BITS - left - good.size() - SESSION_OVERHEAD;
      if (length < 0) continue;
      rep_fuse_clear();
      filler = rep_filler(length);
      rep_preload_bits(0, filler);
      rep_preload_bits(filler.size(), good);
      rep_reset_and_load($sformatf("%0d fuses left", left), outcome, cycles);
      rep_check(outcome.fuse_end == REP_FUSE_BITS - left && outcome.list_full == (left < SESSION_HEADER_W) &&
                outcome.loaded && rep_same(rep_pins_image(), image),
                $sformatf("%0d fuses left: %s", left, outcome.describe()));
    end

    // A header whose session would pass the last fuse
    rep_fuse_clear();
    rep_preload_bits(0, good);
    rep_preload_bits(good.size(), rep_model.codec.header(REP_FUSE_BITS - good.size() - SESSION_OVERHEAD + 1));
    rep_reset_and_load("session past the array", outcome, cycles);
    rep_check(outcome.header_error && !outcome.loaded && outcome.fuse_end == good.size() &&
              rep_same(rep_pins_image(), image), $sformatf("session past the array: %s", outcome.describe()));

    // PROGRAM with one fuse too few, then with exactly enough
    for (int spare = -1; spare <= 0; spare++) begin
      rep_fuse_clear();
      image  = rep_one_repair(1, 200);
      good   = rep_model.codec.session(image);
      filler = rep_filler(REP_FUSE_BITS - good.size() - spare - SESSION_OVERHEAD);
      rep_preload_bits(0, filler);
      rep_reset_and_load($sformatf("room %0d", spare), outcome, cycles);
      rep_setup_registers();
      rep_load_and_program(image, $sformatf("room %0d", spare), expected, cycles);
      rep_check(expected.result == (spare < 0 ? int'(RES_REFUSED_NO_ROOM) : int'(RES_OK)),
                $sformatf("room %0d: model gives %s", spare, expected.describe()));
      rep_reset_and_load($sformatf("room %0d after PROGRAM", spare), outcome, cycles);
      if (spare == 0) rep_check(outcome.list_full && outcome.fuse_end == REP_FUSE_BITS &&
                                rep_same(rep_pins_image(), image),
                                $sformatf("exact room: %s", outcome.describe()));
    end
  endtask

  // Review R4: a fuse that reads differently from read to read, in a literal
  // and in a run token, under repeated autoloads and LOADs
  task automatic rep_test_flaky();
    bit_list     older;
    bit_list     image;
    bit_list     session;
    bit_list     payload;
    load_outcome outcome;
    longint      cycles;
    int          start;
    int          next;
    int          fuse;
    string       seen[$];
    rep_fresh_part("flaky");
    older = rep_one_repair(0, 5);
    image = rep_model.zero_image();
    for (int i = 0; i < 8; i++) image[REP_REPAIR_BITS+i] = 1'($urandom_range(1)) | (i == 0);
    for (int i = 0; i < 3; i++) image[REP_CHAIN_BITS-1-i] = 1'b1;
    session = rep_model.codec.session(image);
    payload = rep_model.codec.encode(image);

    for (int kind = 0; kind < 2; kind++) begin
      int token;
      rep_fuse_clear();
      rep_preload_session(0, older, start);
      rep_preload_session(start, image, next);

      // A set value fuse in the first literal, or in the first run token
      fuse = -1;
      for (token = 0; token < payload.size() / TOKEN_W && fuse < 0; token++) begin
        if (payload[token*TOKEN_W] == (kind == 0 ? TOKEN_LITERAL : TOKEN_RUN)) begin
          for (int i = 1; i < TOKEN_W && fuse < 0; i++) if (payload[token*TOKEN_W+i]) fuse = token * TOKEN_W + i;
        end
      end
      rep_check(fuse >= 0, $sformatf("flaky %0d: no set value fuse found", kind));
      if (fuse < 0) continue;
      efuse.inject(start + SESSION_HEADER_W + fuse, FLAKY, 0);
      seen = {};
      for (int run = 0; run < 12; run++) begin
        if (run % 3 == 2) begin
          rep_command(CMD_LOAD);
          repeat (2) @(negedge clk);
          rep_wait_valid(cycles);
          rep_wait_idle(cycles);
          rep_check_load(int'(CMD_LOAD), $sformatf("flaky %0d LOAD %0d", kind, run), outcome);
        end else begin
          rep_reset_and_load($sformatf("flaky %0d autoload %0d", kind, run), outcome, cycles);
        end
        if (!(outcome.describe() inside {seen})) seen.push_back(outcome.describe());
        rep_check(outcome.repair_error || rep_same(outcome.image, image) || rep_same(outcome.image, older),
                  $sformatf("flaky %0d: a wrong image reported as good", kind));
      end
      $display("flaky %0d in a %s token: %0d different outcomes", kind, kind == 0 ? "literal" : "run",
               seen.size());
      foreach (seen[i]) $display("  %s", seen[i]);
    end
  endtask

  // Review R4: block reset in a re-pulse of a margin-weak fuse, then autoload
  task automatic rep_test_reset_in_repulse();
    bit_list     image;
    bit_list     session;
    load_outcome outcome;
    longint      cycles;
    int          fuse;
    int          waited;
    string       seen[$];
    rep_fresh_part("reset_in_repulse");
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();
    image   = rep_random_image(100);
    session = rep_model.codec.session(image);
    fuse    = rep_fuse_with(session, 1'b1, 3, SESSION_HEADER_W);
    efuse.inject(fuse, MARGIN_WEAK, 4);
    rep_load_image(image);
    rep_sync_fuses();
    rep_write(REG_KEY, PROGRAM_KEY);
    rep_session_first = 0;
    rep_session_end   = session.size();
    rep_program_open  = 1'b1;
    rep_command(CMD_PROGRAM);

    // Second pulse on the weak fuse, two cycles in
    waited = 0;
    while (!(fuse_pulse === 1'b1 && int'(fuse_addr) == fuse && efuse.pulses[fuse] >= 1) &&
           waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    rep_check(waited < 100000, "no re-pulse of the weak fuse");
    repeat (2) @(negedge clk);
    rep_reset_and_load("after the cut re-pulse", outcome, cycles);
    rep_check(efuse.errors == 0, "macro protocol errors after the cut pulse");
    rep_check(outcome.passed == 1 && rep_same(rep_pins_image(), image),
              $sformatf("after the cut re-pulse: %s", outcome.describe()));

    // The fuse left part-blown reads either way
    efuse.inject(fuse, FLAKY, 0);
    seen = {};
    for (int run = 0; run < 8; run++) begin
      rep_reset_and_load($sformatf("part-blown fuse autoload %0d", run), outcome, cycles);
      if (!(outcome.describe() inside {seen})) seen.push_back(outcome.describe());
    end
    $display("part-blown fuse: %0d different outcomes", seen.size());
  endtask
  // ===========================================================================
  // Commands
  // ===========================================================================
  // Review R5: a strobe without access is dropped, and PROGRAM then refused
  task automatic rep_test_dropped();
    bit_list        image;
    bit_list        tail;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    rep_fresh_part("dropped");
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();
    image = rep_random_image(100);
    rep_load_image(image);

    for (int kind = 0; kind < 3; kind++) begin
      rep_chain_node_setup();
      case (kind)
        0: begin
          rep_scan_image(rep_random_image(100), tail);
          rep_check(!rep_model.codec.is_zero(image) && rep_model.codec.is_zero(tail),
                    "dropped shift: node read back chain bits without access");
        end
        1: rep_update();
        default: rep_capture();
      endcase
      rep_check(rep_same(rep_pins_image(), image), $sformatf("dropped strobe %0d changed the pins", kind));
      rep_expect_status_bit(ST_DROPPED, 1'b1, $sformatf("dropped strobe %0d", kind));
      rep_program($sformatf("after dropped strobe %0d", kind), expected, cycles);
      rep_check(expected.result == int'(RES_REFUSED_DROPPED), "model did not refuse for DROPPED");

      // LOAD clears DROPPED and takes the fuses, which are blank
      rep_command(CMD_LOAD);
      repeat (2) @(negedge clk);
      rep_wait_valid(cycles);
      rep_wait_idle(cycles);
      rep_check_load(int'(CMD_LOAD), $sformatf("LOAD after dropped strobe %0d", kind), outcome);
      rep_expect_status_bit(ST_DROPPED, 1'b0, "DROPPED after LOAD");
      rep_load_image(image);
    end
    rep_program("after the LOAD", expected, cycles);
    rep_check(expected.result == int'(RES_OK), "model refused the PROGRAM after LOAD");
    rep_reset_and_load("after PROGRAM", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image), "dropped: autoload did not restore the image");
  endtask

  // Every result code that a command can end with
  task automatic rep_test_results();
    bit_list        image;
    bit_list        session;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    logic [31:0]    value;
    int             fuse;
    int             next;
    bit             failed_seen;
    rep_fresh_part("results");
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();

    // Unknown codes, and LOAD and PROGRAM while access is held
    for (int code = 0; code < 16; code++) begin
      if (code inside {[1 : 5]}) continue;
      rep_command(command_e'(code));
      rep_wait_idle(cycles);
      rep_expect_result(int'(RES_REFUSED_UNKNOWN), code, $sformatf("code %0d", code));
    end
    rep_chain_node_setup();
    rep_chain_access();
    rep_run_command(CMD_LOAD, int'(RES_REFUSED_CHAIN_HELD), "LOAD with access held");
    rep_program("PROGRAM with access held", expected, cycles, 1'b0);
    rep_check(expected.result == int'(RES_REFUSED_CHAIN_HELD), "model: PROGRAM with access held");
    rep_expect_status_bit(ST_CHAIN_ACCESS, 1'b1, "access held");
    rep_chain_release();
    rep_expect_result(int'(RES_OK), int'(CMD_CHAIN_RELEASE), "CHAIN_RELEASE");
    rep_expect_status_bit(ST_CHAIN_ACCESS, 1'b0, "access released");

    // Key, empty image, and the key cleared by a refused PROGRAM
    rep_program("PROGRAM without key", expected, cycles, 1'b0);
    rep_check(expected.result == int'(RES_REFUSED_KEY), "model: PROGRAM without key");
    rep_write(REG_KEY, PROGRAM_KEY ^ 32'h1);
    rep_program("PROGRAM with a wrong key", expected, cycles, 1'b0);
    rep_program("PROGRAM of the empty image", expected, cycles);
    rep_check(expected.result == int'(RES_REFUSED_EMPTY), "model: empty image");
    image = rep_small_image();
    rep_load_image(image);
    rep_program("PROGRAM after a refused one", expected, cycles, 1'b0);
    rep_check(expected.result == int'(RES_REFUSED_KEY), "model: key not cleared");

    // READ_FUSE on the last word and past it, normal and at margin
    rep_run_command(CMD_READ_FUSE, int'(RES_OK), "READ_FUSE of word 0", 0);
    rep_run_command(CMD_READ_FUSE, int'(RES_REFUSED_ADDRESS), "READ_FUSE past the end", rep_model.last_word() + 1);
    rep_run_command(CMD_READ_FUSE, int'(RES_REFUSED_ADDRESS), "READ_FUSE at 0xFFFF", 16'hFFFF);

    // Unblowable and pre-blown fuses
    for (int kind = 0; kind < 2; kind++) begin
      rep_sync_fuses();
      session = rep_model.codec.session(image);
      if (kind == 0) begin
        fuse = rep_fuse_with(session, 1'b1, 5);
        efuse.inject(rep_model.fuse_end + fuse, UNBLOWABLE, 0);
      end else begin
        fuse = rep_fuse_with(session, 1'b0, 7, SESSION_HEADER_W);
        efuse.inject(rep_model.fuse_end + fuse, PRE_BLOWN, 0);
      end
      rep_program($sformatf("fault %0d", kind), expected, cycles);
      rep_check(expected.result == (kind == 0 ? int'(RES_FUSE_NOT_BLOWN) : int'(RES_FUSE_UNEXPECTED)),
                $sformatf("model: fault %0d gives %s", kind, expected.describe()));
    end

    // READ_FUSE reads what the model holds
    for (int word = 0; word <= rep_model.last_word(); word++) begin
      for (int margin = 0; margin < 2; margin++) begin
        logic [31:0] wanted;
        rep_sync_fuses();
        wanted = rep_model.fuses.read_word(word, margin[0], 1'b0);
        rep_run_command(CMD_READ_FUSE, int'(RES_OK), $sformatf("READ_FUSE word %0d", word), word, margin[0]);
        rep_read(REG_FUSE_DATA, value);
        rep_check(value == wanted, $sformatf("FUSE_DATA of word %0d margin %0d is 0x%08h, expected 0x%08h", word,
                                             margin, value, wanted));
        rep_read(REG_COMMAND, value);
        rep_check(value[3:0] == 4'(CMD_READ_FUSE) && value[31:16] == 16'(word) && value[4] == margin[0],
                  $sformatf("COMMAND reads 0x%08h", value));
      end
    end

    // Autoload after the failed sessions, then one with a flaky fuse until
    // the apply pass fails twice
    rep_reset_and_load("after the failed sessions", outcome, cycles);
    rep_fuse_clear();
    image = rep_random_image(100);
    rep_preload_session(0, image, next);
    session = rep_model.codec.session(image);
    efuse.inject(rep_fuse_with(session, 1'b1, 10), FLAKY, 0);
    failed_seen = 1'b0;
    for (int run = 0; run < 60 && !failed_seen; run++) begin
      rep_reset_and_load($sformatf("flaky run %0d", run), outcome, cycles);
      failed_seen = outcome.result == int'(RES_APPLY_FAILED);
    end
    rep_check(failed_seen, "APPLY_FAILED not seen in 60 autoloads of a flaky session");
    rep_check(rep_model.codec.is_zero(rep_pins_image()) && sn.repair_error === 1'b1,
              "APPLY_FAILED: chain not cleared or no repair error");

    // Header error: not loaded, PROGRAM refused. Each refusal is then taken
    // away in order, with the next one still standing.
    rep_fuse_clear();
    efuse.preload(3, 1'b1);
    rep_reset_and_load("header error", outcome, cycles);
    rep_check(outcome.header_error && !outcome.loaded, $sformatf("header error: %s", outcome.describe()));
    rep_setup_registers();
    rep_chain_node_setup();
    rep_update();
    rep_chain_access();
    rep_program("held, no key, not loaded, dropped, empty", expected, cycles, 1'b0);
    rep_check(expected.result == int'(RES_REFUSED_CHAIN_HELD), "model: refusal order, held");
    rep_chain_release();
    rep_program("no key, not loaded, dropped, empty", expected, cycles, 1'b0);
    rep_check(expected.result == int'(RES_REFUSED_KEY), "model: refusal order, key");
    rep_program("not loaded, dropped, empty", expected, cycles);
    rep_check(expected.result == int'(RES_REFUSED_NOT_LOADED), "model: refusal order, not loaded");
    rep_fuse_clear();
    rep_preload_bits(0, rep_filler(REP_FUSE_BITS - SESSION_OVERHEAD - SESSION_HEADER_W));
    rep_reset_and_load("nearly full array", outcome, cycles);
    rep_setup_registers();
    rep_chain_node_setup();
    rep_update();
    rep_program("dropped, empty, no room", expected, cycles);
    rep_check(expected.result == int'(RES_REFUSED_DROPPED), "model: refusal order, dropped");
    rep_command(CMD_LOAD);
    rep_wait_idle(cycles);
    rep_check_load(int'(CMD_LOAD), "LOAD to clear DROPPED", outcome);
    rep_program("empty, no room", expected, cycles);
    rep_check(expected.result == int'(RES_REFUSED_EMPTY), "model: refusal order, empty");
    rep_load_image(image);
    rep_program("no room", expected, cycles);
    rep_check(expected.result == int'(RES_REFUSED_NO_ROOM), "model: refusal order, no room");

    // MAX_PULSES of 0 allows one pulse a fuse
    rep_fuse_clear();
    rep_reset_and_load("MAX_PULSES 0", outcome, cycles);
    rep_setup_registers();
    rep_write(REG_MAX_PULSES, 32'd0);
    rep_model.max_pulses = 0;
    image   = rep_small_image();
    session = rep_model.codec.session(image);
    efuse.inject(rep_fuse_with(session, 1'b1, 4), WEAK, 2);
    rep_load_image(image);
    rep_program("MAX_PULSES 0", expected, cycles);
    rep_check(expected.result == int'(RES_FUSE_NOT_BLOWN) && expected.pulses == rep_count_ones(session),
              $sformatf("model: MAX_PULSES 0 gives %s", expected.describe()));

    // Block reset takes the registers back to their reset values
    rep_write(REG_PULSE_WIDTH, 32'd77);
    rep_write(REG_PROG_TIMING, 32'h0009_0007);
    rep_write(REG_MAX_PULSES, 32'd3);
    bus.network_reset(2);
    rep_read(REG_PULSE_WIDTH, value);
    rep_check(value == 32'd77, $sformatf("PULSE_WIDTH %0d after a network reset", value));
    rep_read(REG_MAX_PULSES, value);
    rep_check(value == 32'd3, $sformatf("MAX_PULSES %0d after a network reset", value));
    rep_reset_and_load("register reset", outcome, cycles);
    rep_read(REG_PULSE_WIDTH, value);
    rep_check(value == 32'(PULSE_WIDTH_RESET), $sformatf("PULSE_WIDTH %0d after a block reset", value));
    rep_read(REG_PROG_TIMING, value);
    rep_check(value == {PROG_HOLD_RESET, PROG_SETUP_RESET}, $sformatf("PROG_TIMING 0x%08h after a block reset", value));
    rep_read(REG_MAX_PULSES, value);
    rep_check(value == 32'(MAX_PULSES_RESET), $sformatf("MAX_PULSES %0d after a block reset", value));

    // Busy stuck: autoload, READ_FUSE and PROGRAM end by the watchdog
    // The repair model knows no watchdog, so the network model predicts
    // nothing of the controller while busy sticks
    rep_fuse_clear();
    controller.forget(1'b1);
    efuse.set_stuck_busy(1'b1);
    rep_block_reset_start();
    rep_expect_valid = 1'b1;
    rep_expect_image = rep_model.zero_image();
    rep_wait_valid(cycles);
    rep_read(REG_RESULT, value);
    rep_check(value[7:0] == 8'(RES_BUSY_TIMEOUT), $sformatf("stuck busy autoload: RESULT 0x%08h", value));
    rep_check(sn.repair_error === 1'b1 && rep_model.codec.is_zero(rep_pins_image()),
              "stuck busy autoload: no repair error or chain not cleared");
    rep_expect_status_bit(ST_LOADED, 1'b0, "stuck busy autoload");
    rep_run_command(CMD_READ_FUSE, int'(RES_BUSY_TIMEOUT), "READ_FUSE with busy stuck", 1);
    efuse.set_stuck_busy(1'b0);
    controller.follow();
    rep_reset_and_load("busy released", outcome, cycles);
    rep_setup_registers();
    rep_load_image(image);
    rep_write(REG_KEY, PROGRAM_KEY);
    rep_sync_fuses();
    rep_session_first = 0;
    rep_session_end   = rep_model.codec.session_fuses(image);
    rep_program_open  = 1'b1;
    rep_command(CMD_PROGRAM);
    // Busy sticks once the macro has taken the pulse's first cycle
    while (fuse_pulse !== 1'b1) @(negedge clk);
    repeat (2) @(negedge clk);
    controller.forget();
    efuse.set_stuck_busy(1'b1);
    rep_wait_idle(cycles);
    rep_program_open = 1'b0;
    rep_expect_result(int'(RES_BUSY_TIMEOUT), int'(CMD_PROGRAM), "PROGRAM with busy stuck");
    rep_check(fuse_prog_en === 1'b0, "program enable high after the watchdog");
    efuse.set_stuck_busy(1'b0);
    repeat (20) @(negedge clk);
  endtask

  // A command written during a command, and during the autoload
  task automatic rep_test_cmd_during_cmd();
    bit_list        image;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    logic [31:0]    value;
    logic [31:0]    result_before;
    rep_fresh_part("cmd_during_cmd");
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();
    rep_write(REG_PULSE_WIDTH, 32'd60);
    image = rep_random_image(100);
    rep_load_image(image);

    rep_sync_fuses();
    rep_write(REG_KEY, PROGRAM_KEY);
    expected          = rep_model.preview_program();
    rep_session_first = expected.start;
    rep_session_end   = expected.start + expected.session.size();
    rep_program_open  = 1'b1;
    rep_command(CMD_PROGRAM);
    rep_read(REG_RESULT, value);
    rep_check(value[7:0] == 8'(RES_OK) && value[11:8] == 4'(CMD_CHAIN_RELEASE),
              $sformatf("RESULT 0x%08h while PROGRAM runs, expected the CHAIN_RELEASE before it", value));
    rep_read(REG_RESULT, result_before);

    rep_command(CMD_READ_FUSE, 0);
    rep_command(CMD_LOAD);
    rep_command(CMD_CHAIN_ACCESS);
    rep_command(command_e'(4'd9));
    rep_read(REG_STATUS, value);
    rep_check(value[ST_BUSY] && value[ST_CMD_REFUSED] && !value[ST_CHAIN_ACCESS] &&
              value[ST_COMMAND_MSB:ST_COMMAND_LSB] == 4'(CMD_PROGRAM),
              $sformatf("STATUS 0x%08h during PROGRAM after four more commands", value));
    rep_read(REG_RESULT, value);
    rep_check(value == result_before, $sformatf("RESULT 0x%08h changed by an ignored command", value));
    rep_read(REG_COMMAND, value);
    rep_check(value[3:0] == 4'(CMD_PROGRAM), $sformatf("COMMAND 0x%08h during PROGRAM", value));
    rep_wait_idle(cycles);
    rep_program_open = 1'b0;
    rep_expect_result(expected.result, int'(CMD_PROGRAM), "PROGRAM after the ignored commands");
    rep_expect_status_bit(ST_CMD_REFUSED, 1'b1, "CMD_REFUSED after the PROGRAM");
    rep_run_command(CMD_READ_FUSE, int'(RES_OK), "READ_FUSE after", 0);
    rep_expect_status_bit(ST_CMD_REFUSED, 1'b0, "CMD_REFUSED after an accepted command");
    rep_reset_and_load("after PROGRAM", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image), "cmd during cmd: autoload did not restore the image");

    // PROGRAM written during a LOAD is ignored, and still clears the key
    rep_setup_registers();
    rep_load_image(rep_small_image());
    rep_write(REG_KEY, PROGRAM_KEY);
    rep_command(CMD_LOAD);
    rep_command(CMD_PROGRAM);
    rep_expect_status_bit(ST_BUSY, 1'b1, "LOAD still running");
    rep_wait_idle(cycles);
    rep_check_load(int'(CMD_LOAD), "LOAD with a PROGRAM written in it", outcome);
    rep_model.key_ok = 1'b0;
    rep_load_image(rep_small_image());
    rep_program("PROGRAM after one ignored in a LOAD", expected, cycles, 1'b0);
    rep_check(expected.result == int'(RES_REFUSED_KEY), "model: key kept after an ignored PROGRAM");
  endtask

  // CHAIN_ACCESS and node strobes during the autoload
  task automatic rep_test_access_in_autoload();
    bit_list     image;
    bit_list     tail;
    load_outcome outcome;
    longint      cycles;
    logic [31:0] value;
    int          next;
    rep_fresh_part("access_in_autoload");
    image = rep_small_image();
    rep_preload_session(0, rep_small_image(), next);
    rep_preload_session(next, image, next);
    rep_block_reset_start();
    rep_command(CMD_CHAIN_ACCESS);
    rep_read(REG_STATUS, value);
    rep_check(value[ST_BUSY] && !value[ST_CHAIN_ACCESS] && value[ST_CMD_REFUSED],
              $sformatf("STATUS 0x%08h after CHAIN_ACCESS in the autoload", value));

    // A short shift and an update while the controller applies the session
    rep_chain_node_setup();
    tail = rep_random_image(100);
    tail = tail[0:15];
    rep_scan_image(tail, tail);
    rep_update();
    rep_check(sn.repair_valid !== 1'b1, "autoload ended before the node's strobes");
    rep_wait_valid(cycles);
    rep_check_load(int'(CMD_NONE), "autoload with access refused", outcome);
    rep_check(rep_same(rep_pins_image(), image), "autoload disturbed by the node's strobes");
    rep_expect_status_bit(ST_CMD_REFUSED, 1'b1, "CMD_REFUSED after the autoload");
    rep_expect_status_bit(ST_DROPPED, 1'b1, "DROPPED after strobes in the autoload");
  endtask

  // The network reset stops no command and keeps chain access
  task automatic rep_test_net_reset_in_cmd();
    bit_list        image;
    bit_list        tail;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    int             next;
    rep_fresh_part("net_reset_in_cmd");

    // In the autoload
    image = rep_random_image(100);
    rep_preload_session(0, image, next);
    rep_block_reset_start();
    repeat (20) @(negedge clk);
    bus.network_reset(3);
    rep_wait_valid(cycles);
    rep_check_load(int'(CMD_NONE), "network reset in the autoload", outcome);

    // In a PROGRAM
    rep_fuse_clear();
    rep_reset_and_load("empty array", outcome, cycles);
    rep_setup_registers();
    rep_write(REG_PULSE_WIDTH, 32'd40);
    image = rep_random_image(100);
    rep_load_image(image);
    rep_sync_fuses();
    rep_write(REG_KEY, PROGRAM_KEY);
    expected          = rep_model.preview_program();
    rep_session_first = expected.start;
    rep_session_end   = expected.start + expected.session.size();
    rep_program_open  = 1'b1;
    rep_pulse_fuses   = {};
    rep_command(CMD_PROGRAM);
    repeat (300) @(negedge clk);
    bus.network_reset(4);
    rep_wait_idle(cycles);
    rep_program_open = 1'b0;
    rep_expect_result(expected.result, int'(CMD_PROGRAM), "PROGRAM across a network reset");
    rep_check(rep_pulse_fuses.size() == expected.pulsed.size(),
              $sformatf("PROGRAM across a network reset: %0d pulses, expected %0d", rep_pulse_fuses.size(),
                        expected.pulsed.size()));
    rep_reset_and_load("after PROGRAM", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image), "network reset: autoload did not restore the image");

    // Access held across it: the node registers are set again
    image = rep_random_image(100);
    rep_chain_node_setup();
    rep_chain_access();
    bus.network_reset(2);
    rep_expect_status_bit(ST_CHAIN_ACCESS, 1'b1, "access after a network reset");
    rep_chain_node_setup();
    rep_scan_image(image, tail);
    rep_check(rep_same(tail, rep_model.update_stage),
              $sformatf("access after a network reset: tail%s, expected%s", rep_image_text(tail),
                        rep_image_text(rep_model.update_stage)));
    rep_update();
    rep_check(rep_same(rep_pins_image(), image),
              $sformatf("access after a network reset: pins%s after the update, expected%s",
                        rep_image_text(rep_pins_image()), rep_image_text(image)));
    rep_chain_release();
    rep_expect_status_bit(ST_DROPPED, 1'b0, "DROPPED after a network reset with access");
  endtask
  // ===========================================================================
  // Block reset in a pulse and in the autoload
  // ===========================================================================
  // The pulse is cut at its second cycle: the n-th pulse of a PROGRAM in the
  // header, in the payload and in the CRC
  task automatic rep_test_block_reset_pulse();
    bit_list        image;
    bit_list        session;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    int             targets[3];
    int             pulses;
    rep_fresh_part("block_reset_pulse");
    image   = rep_random_image(100);
    session = rep_model.codec.session(image);
    targets[0] = 2;
    targets[1] = rep_count_ones(session[0:SESSION_HEADER_W-1]) + 2;
    targets[2] = rep_count_ones(session) - 2;

    for (int where = 0; where < 3; where++) begin
      rep_fuse_clear();
      rep_reset_and_load("empty array", outcome, cycles);
      rep_setup_registers();
      rep_load_image(image);
      rep_sync_fuses();
      rep_write(REG_KEY, PROGRAM_KEY);
      rep_session_first = 0;
      rep_session_end   = session.size();
      rep_program_open  = 1'b1;
      pulses            = rep_pulses_seen;
      rep_command(CMD_PROGRAM);
      while (rep_pulses_seen - pulses < targets[where] + 1) @(negedge clk);
      rep_check(fuse_pulse === 1'b1, "block reset: not in a pulse");
      rep_reset_and_load($sformatf("block reset in pulse %0d", targets[where]), outcome, cycles);
      rep_check(efuse.errors == 0, "macro protocol errors after the cut pulse");
      if (where == 0) begin
        rep_check(outcome.header_error && !outcome.loaded, $sformatf("cut in the header: %s", outcome.describe()));
        rep_setup_registers();
        rep_load_image(image);
        rep_program("PROGRAM after a cut header", expected, cycles);
        rep_check(expected.result == int'(RES_REFUSED_NOT_LOADED), "model: PROGRAM after a cut header");
      end else begin
        rep_check(outcome.no_session && outcome.failed == 1 && outcome.loaded &&
                  outcome.fuse_end == session.size(), $sformatf("cut pulse %0d: %s", where, outcome.describe()));
      end
    end
  endtask

  task automatic rep_test_block_reset_autoload();
    bit_list     images[2];
    load_outcome outcome;
    longint      cycles;
    longint      start;
    int          next;
    int          last_addr;
    int          waited;
    int          caught;
    rep_fresh_part("block_reset_autoload");
    next = 0;
    for (int i = 0; i < 2; i++) begin
      images[i] = rep_small_image();
      rep_preload_session(next, images[i], next);
    end
    rep_reset_and_load("first autoload", outcome, cycles);

    for (int where = 0; where < 4; where++) begin
      rep_block_reset_start();
      start = rep_cycle;
      case (where)
        // Check pass, at its second word
        0: begin
          waited = 0;
          while (waited < 2) begin
            @(negedge clk);
            if (fuse_read === 1'b1) waited++;
          end
        end
        // Apply pass, once the reads go back to the applied session
        1, 2: begin
          last_addr = -1;
          forever begin
            @(negedge clk);
            if (fuse_read === 1'b1) begin
              if (int'(fuse_addr) < last_addr) break;
              last_addr = int'(fuse_addr);
            end
          end
          repeat (where == 1 ? 3 : REP_CHAIN_BITS / 2) @(negedge clk);
        end
        // One cycle before repair valid would rise
        default: repeat (cycles - 1) @(negedge clk);
      endcase
      rep_check(sn.repair_valid !== 1'b1, $sformatf("reset point %0d after the autoload's end", where));
      rep_reset_and_load($sformatf("reset in the autoload, point %0d", where), outcome, cycles);
      rep_check(rep_same(rep_pins_image(), images[1]), $sformatf("reset point %0d: wrong image", where));
    end

    // In a LOAD, halfway through its apply pass
    rep_command(CMD_LOAD);
    repeat (cycles - REP_CHAIN_BITS / 2) @(negedge clk);
    rep_check(sn.repair_valid !== 1'b1, "reset point in LOAD after its end");
    rep_reset_and_load("reset in a LOAD", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), images[1]), "reset in a LOAD: wrong image");

    // In the rerun of the apply pass: a flaky fuse of the newest session,
    // with autoloads until one is caught rerunning
    efuse.inject(next - SESSION_CRC_W - 3, FLAKY, 0);
    caught = 0;
    for (int run = 0; run < 40 && caught < 2; run++) begin
      int drops;
      rep_block_reset_start();
      drops     = 0;
      last_addr = -1;
      while (sn.repair_valid !== 1'b1 && drops < 2) begin
        @(negedge clk);
        if (fuse_read === 1'b1) begin
          if (int'(fuse_addr) < last_addr) drops++;
          last_addr = int'(fuse_addr);
        end
      end
      if (drops == 2) begin
        caught++;
        repeat (caught == 1 ? 2 : REP_CHAIN_BITS / 2) @(negedge clk);
        rep_check(sn.repair_valid !== 1'b1, "reset point in the rerun after the autoload's end");
        rep_block_reset_start();
      end
      rep_wait_valid(cycles);
      rep_check_load(int'(CMD_NONE), $sformatf("flaky autoload %0d", run), outcome);
    end
    rep_check(caught == 2, $sformatf("apply rerun caught %0d times in 40 autoloads", caught));
  endtask

  // ===========================================================================
  // SRAM repair flow
  // ===========================================================================
  // Faults are put where the spares can still cover them, some inside the
  // spares themselves
  task automatic rep_sram_faults(int style);
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      int row;
      int col;
      row = $urandom_range(511);
      col = $urandom_range(63);
      case ((s + style) % 5)
        0: rep_sram_request(REP_SRAM_INJECT, s, row, col, 1'($urandom_range(1)));
        1: begin
          for (int i = 0; i < 4; i++) rep_sram_request(REP_SRAM_INJECT, s, (row + 37 * i) % 512, col, 1'(i));
          rep_sram_request(REP_SRAM_INJECT, s, (row + 5) % 512, -1, 1'b0);
        end
        2: begin
          rep_sram_request(REP_SRAM_INJECT, s, 512, $urandom_range(63), 1'b1);
          rep_sram_request(REP_SRAM_INJECT, s, row, col, 1'b0);
        end
        3: begin
          rep_sram_request(REP_SRAM_INJECT, s, row, col, 1'b1);
          rep_sram_request(REP_SRAM_INJECT, s, (row + 1) % 512, (col + 1) % 64, 1'b1);
          rep_sram_request(REP_SRAM_INJECT, s, $urandom_range(511), 64, 1'b0);
        end
        default: ;
      endcase
    end
  endtask

  // The tester's repair analysis of every SRAM as one chain image
  task automatic rep_sram_analysis(output bit repairable, output bit_list image);
    sram_repair_t repairs[REP_N_SRAMS];
    rep_sram_request(REP_SRAM_PROPOSE);
    repairable = 1'b1;
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      repairs[s] = rep_sram_proposal[s];
      if (!rep_sram_ok[s]) repairable = 1'b0;
    end
    image = rep_image(repairs);
  endtask

  task automatic rep_sram_all_pass(output bit passed);
    rep_sram_request(REP_SRAM_CHECK);
    passed = 1'b1;
    for (int s = 0; s < REP_N_SRAMS; s++) if (!rep_sram_ok[s]) passed = 1'b0;
  endtask

  task automatic rep_test_sram_flow();
    bit_list        image;
    bit_list        tail;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    bit             repairable;
    bit             passed;
    rep_fresh_part("sram_flow");
    rep_reset_and_load("new part", outcome, cycles);
    rep_setup_registers();
    rep_sram_faults(0);
    rep_sram_all_pass(passed);
    rep_check(!passed, "SRAMs pass with their faults unrepaired");
    rep_sram_analysis(repairable, image);
    rep_check(repairable, "repair analysis found no repair");

    // Repair through the chain node
    rep_chain_node_setup();
    rep_chain_access();
    rep_scan_image(image, tail);
    rep_update();
    rep_chain_release();
    rep_sram_all_pass(passed);
    rep_check(passed, $sformatf("SRAMs fail with the repair%s", rep_image_text(rep_pins_image())));

    rep_program("SRAM repair", expected, cycles);
    rep_check(expected.result == int'(RES_OK), $sformatf("model: SRAM repair gives %s", expected.describe()));
    rep_reset_and_load("SRAM repair restored", outcome, cycles);
    rep_check(rep_same(rep_pins_image(), image), "SRAM repair: autoload gives other pins");
    rep_sram_all_pass(passed);
    rep_check(passed, "SRAMs fail after the autoload");

    // A second round of faults on top. Without room for its session the
    // autoload keeps the first repair.
    tail = image;
    rep_sram_faults(2);
    rep_sram_analysis(repairable, image);
    if (repairable) begin
      rep_load_image(image);
      rep_sram_all_pass(passed);
      rep_check(passed, "SRAMs fail with the second repair");
      rep_program("second SRAM repair", expected, cycles);
      rep_reset_and_load("second SRAM repair restored", outcome, cycles);
      if (expected.result == int'(RES_OK)) begin
        rep_check(rep_same(rep_pins_image(), image) && outcome.passed == 2, "second SRAM repair not restored");
      end else begin
        rep_check(rep_same(rep_pins_image(), tail), "first SRAM repair not kept");
      end
    end
  endtask
  // ===========================================================================
  // Repair campaign
  // ===========================================================================
  localparam int REP_CLASSES = 7;

  function automatic string rep_class_name(int kind);
    case (kind)
      0: return "pre_blown";
      1: return "unblowable";
      2: return "weak";
      3: return "margin_weak";
      4: return "flaky";
      5: return "sram_cells";
      default: return "chain_link";
    endcase
  endfunction

  // A random fuse of the session that holds value
  function automatic int rep_pick_fuse(bit_list session, bit value);
    int count;
    count = 0;
    foreach (session[i]) if (session[i] == value) count++;
    if (count == 0) return -1;
    return rep_fuse_with(session, value, $urandom_range(count - 1));
  endfunction

  // One seeded fault: an older repair may be in the fuses, a new repair is
  // made and programmed with the fault in place, and the next autoload must
  // give the new repair with OK or show an error status.
  task automatic rep_campaign_run(int index, output int kind, output string verdict);
    bit_list        older;
    bit_list        image;
    bit_list        session;
    load_outcome    outcome;
    program_outcome expected;
    longint         cycles;
    int             errors_before;
    int             next;
    int             fuse;
    int             pulses;
    bit             after_program;
    bit             repairable;
    bit             passed;
    bit             reported_good;

    void'($urandom(32'h5EED_0000 + index));
    kind          = index % REP_CLASSES;
    errors_before = rep_errors;
    rep_fuse_clear();
    rep_sram_request(REP_SRAM_CLEAR);
    older = rep_model.zero_image();
    if ($urandom_range(1)) begin
      older = rep_random_image(60);
      if (rep_model.codec.is_zero(older)) older[0] = 1'b1;
      rep_preload_session(0, older, next);
    end
    rep_reset_and_load("campaign start", outcome, cycles);
    rep_setup_registers();

    // The new repair
    if (kind == 5) begin
      rep_sram_faults($urandom_range(4));
      rep_sram_analysis(repairable, image);
      if (!repairable || rep_model.codec.is_zero(image)) begin
        verdict = repairable ? "repaired" : "error";
        $display("FAULT %0d %s %s: repair analysis %s", index, rep_class_name(kind), verdict,
                 repairable ? "found nothing to repair" : "found no repair");
        return;
      end
    end else begin
      image = rep_random_image(100);
      if (rep_model.codec.is_zero(image)) image[$urandom_range(REP_CHAIN_BITS - 1)] = 1'b1;
    end
    session       = rep_model.codec.session(image);
    after_program = 1'b0;
    pulses        = $urandom_range(10, 2);
    case (kind)
      0: fuse = rep_pick_fuse(session, 1'b0);
      5, 6: fuse = -1;
      default: fuse = rep_pick_fuse(session, 1'b1);
    endcase
    if (fuse >= 0 && rep_model.fuse_end + fuse < REP_FUSE_BITS) begin
      fuse += rep_model.fuse_end;
      case (kind)
        0: efuse.inject(fuse, PRE_BLOWN, 0);
        1: efuse.inject(fuse, UNBLOWABLE, 0);
        2: efuse.inject(fuse, WEAK, pulses);
        3: efuse.inject(fuse, MARGIN_WEAK, pulses);
        default: begin
          after_program = $urandom_range(1);
          if (!after_program) efuse.inject(fuse, FLAKY, $urandom_range(1) ? 0 : pulses);
        end
      endcase
    end

    rep_load_image(image);
    if (kind == 5) begin
      rep_sram_all_pass(passed);
      rep_check(passed, $sformatf("fault %0d: SRAMs fail with the proposed repair", index));
    end
    if (kind == 6) rep_link_campaign_program(index, expected);
    else rep_program($sformatf("fault %0d", index), expected, cycles);
    if (after_program) efuse.inject(fuse, FLAKY, 0);
    rep_reset_and_load($sformatf("fault %0d autoload", index), outcome, cycles);
    if (kind == 6) begin
      rep_check(rep_same(rep_pins_image(), image) || rep_same(rep_pins_image(), older) ||
                rep_model.codec.is_zero(rep_pins_image()),
                $sformatf("fault %0d: autoload applied pins%s, which the tester never loaded", index,
                          rep_image_text(rep_pins_image())));
    end

    // Verdict from what the tester sees
    reported_good = expected.result == int'(RES_OK) && outcome.result == int'(RES_OK) &&
        !outcome.repair_error && !outcome.fallback && !outcome.no_session && !outcome.header_error;
    if (kind == 5 && reported_good) begin
      rep_sram_all_pass(passed);
      if (!passed) reported_good = 1'b0;
      rep_check(passed, $sformatf("fault %0d: SRAMs fail after a good autoload", index));
    end
    if (rep_errors != errors_before) verdict = "miss";
    else if (reported_good && rep_same(rep_pins_image(), image)) verdict = "repaired";
    else if (reported_good) verdict = "miss";
    else verdict = "error";
    $display("FAULT %0d %s %s: program %s, autoload %s", index, rep_class_name(kind), verdict,
             result_name(expected.result), outcome.describe());
  endtask

  task automatic rep_test_campaign(int first, int count);
    int    runs    [REP_CLASSES];
    int    repaired[REP_CLASSES];
    int    flagged [REP_CLASSES];
    int    missed  [REP_CLASSES];
    int    kind;
    string verdict;
    rep_fresh_part("campaign");
    for (int k = 0; k < REP_CLASSES; k++) begin
      runs[k]     = 0;
      repaired[k] = 0;
      flagged[k]  = 0;
      missed[k]   = 0;
    end
    for (int index = first; index < first + count; index++) begin
      rep_campaign_run(index, kind, verdict);
      runs[kind]++;
      case (verdict)
        "repaired": repaired[kind]++;
        "error":    flagged[kind]++;
        default:    missed[kind]++;
      endcase
    end
    for (int k = 0; k < REP_CLASSES; k++) begin
      $display("CAMPAIGN %s runs=%0d repaired=%0d error=%0d missed=%0d", rep_class_name(k), runs[k],
               repaired[k], flagged[k], missed[k]);
      rep_check(missed[k] == 0, $sformatf("campaign: %0d misses of class %s", missed[k], rep_class_name(k)));
    end
  endtask

  task automatic rep_test_campaign_plusargs();
    int first;
    int count;
    first = 0;
    count = 1169;
    void'($value$plusargs("FIRST=%d", first));
    void'($value$plusargs("COUNT=%d", count));
    rep_test_campaign(first, count);
  endtask

  // The harness reports the verdict from its own counts, which hold these
  task automatic rep_finish();
    rep_check(efuse.errors == 0, $sformatf("%0d protocol errors of the fuse macro", efuse.errors));
    rep_active = 1'b0;
    $display("repair checks: %0d, failed %0d", rep_checks, rep_errors);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================
  task automatic run_repair_test(input string name, output bit known);
    known = 1'b1;
    rep_checks = 0;
    rep_errors = 0;
    case (name)
      "sr_rep_autoload_empty":       rep_test_autoload_empty();
      "sr_rep_autoload_one":         rep_test_autoload_one();
      "sr_rep_moved_spare":          rep_test_moved_spare();
      "sr_rep_load_trial_image":     rep_test_load_trial_image();
      "sr_rep_fallback":             rep_test_fallback();
      "sr_rep_program_time":         rep_test_program_time();
      "sr_rep_array_full":           rep_test_array_full();
      "sr_rep_flaky":                rep_test_flaky();
      "sr_rep_reset_in_repulse":     rep_test_reset_in_repulse();
      "sr_rep_dropped":              rep_test_dropped();
      "sr_rep_results":              rep_test_results();
      "sr_rep_cmd_during_cmd":       rep_test_cmd_during_cmd();
      "sr_rep_access_in_autoload":   rep_test_access_in_autoload();
      "sr_rep_net_reset_in_cmd":     rep_test_net_reset_in_cmd();
      "sr_rep_block_reset_pulse":    rep_test_block_reset_pulse();
      "sr_rep_block_reset_autoload": rep_test_block_reset_autoload();
      "sr_rep_sram_flow":            rep_test_sram_flow();
      "sr_rep_autoload_time":        rep_test_autoload_time();
      "sr_rep_campaign_small":       rep_test_campaign(0, 28);
      "sr_rep_campaign":             rep_test_campaign_plusargs();
      "sr_rep_timeout_sweep":        rep_test_timeout_sweep();
      default:                       known = 1'b0;
    endcase
    if (known) rep_finish();
  endtask
