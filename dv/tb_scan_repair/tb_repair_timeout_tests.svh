// =============================================================================
// tb_repair_timeout_tests.svh: fuse watchdog sweeps across a PROGRAM
// =============================================================================

  // ===========================================================================
  // Fuse pin trace
  // ===========================================================================
  typedef struct {
    longint cycle;
    bit     pulse;
    int     addr;
  } rep_strobe_t;

  bit          rep_trace_on;
  longint      rep_trace_first;
  rep_strobe_t rep_trace_strobes[$];
  bit          rep_trace_busy    [$];
  bit          rep_trace_pulsing [$];
  bit          rep_trace_enable  [$];
  logic        rep_trace_pulse_d;

  // Pins are taken at the rising edge, as the macro takes them, so each entry
  // belongs to the cycle that the edge ends
  always @(posedge clk) begin
    if (rep_trace_on) begin
      if (fuse_read === 1'b1) begin
        rep_trace_strobes.push_back('{cycle: rep_cycle, pulse: 1'b0, addr: int'(fuse_addr)});
      end
      if (fuse_pulse === 1'b1 && rep_trace_pulse_d !== 1'b1) begin
        rep_trace_strobes.push_back('{cycle: rep_cycle, pulse: 1'b1, addr: int'(fuse_addr)});
      end
      rep_trace_busy.push_back(fuse_busy === 1'b1);
      rep_trace_pulsing.push_back(fuse_pulse === 1'b1);
      rep_trace_enable.push_back(fuse_prog_en === 1'b1);
    end
    rep_trace_pulse_d <= fuse_pulse;
  end

  task automatic rep_trace_start();
    rep_trace_strobes = {};
    rep_trace_busy    = {};
    rep_trace_pulsing = {};
    rep_trace_enable  = {};
    rep_trace_first   = rep_cycle;
    rep_trace_on      = 1'b1;
  endtask

  function automatic bit rep_trace_at(bit trace[$], longint cycle);
    longint index;
    index = cycle - rep_trace_first;
    if (index < 0 || index >= trace.size()) return 1'b0;
    return trace[index];
  endfunction

  // First cycle with the program enable high, or -1
  function automatic longint rep_trace_enable_rise();
    foreach (rep_trace_enable[i]) if (rep_trace_enable[i]) return rep_trace_first + i;
    return -1;
  endfunction

  // First cycle with the program enable low after it was high, or -1
  function automatic longint rep_trace_enable_fall();
    bit seen_high;
    seen_high = 1'b0;
    foreach (rep_trace_enable[i]) begin
      if (rep_trace_enable[i]) seen_high = 1'b1;
      else if (seen_high) return rep_trace_first + i;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Sessions of the sweeps
  // ===========================================================================
  function automatic logic [15:0] rep_session_crc(bit_list image);
    bit_list bits;
    bit_list payload;
    payload = rep_model.codec.encode(image);
    bits    = rep_model.codec.header(payload.size());
    foreach (payload[i]) bits.push_back(payload[i]);
    return rep_model.codec.crc_of(bits);
  endfunction

  // An image whose session CRC is zero, so that the program pass ends on the
  // single 1 of its last token and then waits for the encoder. The image
  // ends with three literals, a run of one zero and two literals of a single
  // 1. The CRC is affine in the 21 free bits of the first three literals,
  // which change no token, and these are solved for it over GF(2).
  function automatic bit_list rep_crc_zero_image();
    bit_list     image;
    int          lead;
    int          free_bits[$];
    logic [15:0] target;
    logic [15:0] effect   [$];
    logic [15:0] pivot    [16];
    logic [31:0] pivot_set[16];
    logic [15:0] value;
    logic [31:0] chosen;
    bit          placed;

    lead  = REP_CHAIN_BITS - 41;
    image = rep_model.zero_image();
    for (int l = 0; l < 3; l++) begin
      image[lead+8*l] = 1'b1;
      for (int b = 1; b < 8; b++) free_bits.push_back(lead + 8 * l + b);
    end
    image[lead+25] = 1'b1;
    image[lead+33] = 1'b1;

    // Effect of each free bit on the CRC
    target = rep_session_crc(image);
    foreach (free_bits[i]) begin
      image[free_bits[i]] = 1'b1;
      effect.push_back(rep_session_crc(image) ^ target);
      image[free_bits[i]] = 1'b0;
    end

    // Elimination
    foreach (pivot[b]) begin
      pivot[b]     = '0;
      pivot_set[b] = '0;
    end
    foreach (effect[i]) begin
      value  = effect[i];
      chosen = 32'd1 << i;
      placed = 1'b0;
      for (int b = 15; b >= 0 && !placed; b--) begin
        if (value[b]) begin
          if (pivot[b] == '0) begin
            pivot[b]     = value;
            pivot_set[b] = chosen;
            placed       = 1'b1;
          end else begin
            value  ^= pivot[b];
            chosen ^= pivot_set[b];
          end
        end
      end
    end
    value  = target;
    chosen = '0;
    for (int b = 15; b >= 0; b--) begin
      if (value[b] && pivot[b] != '0) begin
        value  ^= pivot[b];
        chosen ^= pivot_set[b];
      end
    end
    foreach (free_bits[i]) if (chosen[i]) image[free_bits[i]] = 1'b1;
    return image;
  endfunction

  // ===========================================================================
  // Clean PROGRAM as the time base
  // ===========================================================================
  // Cycles count from the first cycle of the program enable. The hand-over is
  // the index of the first verify read, the re-pulse that of the first pulse
  // after it.
  typedef struct {
    rep_strobe_t strobes[$];
    longint      enable_fall;
    int          handover;
    int          repulse;
  } rep_timeline_t;

  function automatic rep_timeline_t rep_timeline_of(longint rise);
    rep_timeline_t timeline;
    timeline.handover = -1;
    timeline.repulse  = -1;
    foreach (rep_trace_strobes[i]) begin
      rep_strobe_t strobe;
      strobe       = rep_trace_strobes[i];
      strobe.cycle = strobe.cycle - rise;
      timeline.strobes.push_back(strobe);
      if (!strobe.pulse && timeline.handover < 0) timeline.handover = i;
      if (strobe.pulse && timeline.handover >= 0 && timeline.repulse < 0) timeline.repulse = i;
    end
    timeline.enable_fall = rep_trace_enable_fall() - rise;
    return timeline;
  endfunction

  // ===========================================================================
  // One point
  // ===========================================================================
  int rep_timeout_recovery;
  int rep_timeout_width;

  // Fresh fuses with the older session at 0 and the weak fuse in the new
  // one, the autoload, then the new image through the chain node
  task automatic rep_timeout_setup(bit_list older, bit_list newer, int weak_fuse, string what);
    load_outcome outcome;
    longint      cycles;
    int          next;
    rep_fuse_clear();
    rep_preload_session(0, older, next);
    if (weak_fuse >= 0) efuse.inject(next + weak_fuse, WEAK, 2);
    efuse.set_recovery(rep_timeout_recovery);
    rep_reset_and_load(what, outcome, cycles);
    rep_check(outcome.passed == 1 && rep_same(rep_pins_image(), older),
              $sformatf("%s: autoload %s", what, outcome.describe()));
    rep_setup_registers();
    rep_write(REG_PULSE_WIDTH, 32'(rep_timeout_width));
    rep_load_image(newer);
    rep_sync_fuses();
  endtask

  // LOAD after the PROGRAM, against the model's reading of the fuses
  task automatic rep_timeout_load(bit_list older, bit_list newer, string what, bit write = 1'b1);
    load_outcome outcomes[$];
    load_outcome outcome;
    longint      cycles;
    rep_sync_fuses();
    rep_model.load_outcomes(outcomes);
    rep_expect_valid = outcomes.size() == 1;
    if (rep_expect_valid) begin
      rep_expect_image = outcomes[0].image;
      rep_check(rep_same(outcomes[0].image, older) || rep_same(outcomes[0].image, newer),
                $sformatf("%s: model applies neither session (%s)", what, outcomes[0].describe()));
    end
    if (write) rep_command(CMD_LOAD);
    repeat (2) @(negedge clk);
    rep_wait_valid(cycles);
    rep_wait_idle(cycles);
    rep_check_load(int'(CMD_LOAD), what, outcome);
  endtask

  // Busy sticks from cycle stuck of the PROGRAM, counted from the first cycle
  // of its program enable, and is released in the cycle after the enable
  // falls.
  task automatic rep_timeout_point(bit_list older, bit_list newer, int weak_fuse, rep_timeline_t clean,
                                   int stuck, string name, bit quick, output bit passed, output int expiry);
    program_outcome planned;
    logic    [31:0] value;
    longint         rise;
    longint         finish;
    longint         fall;
    longint         load_cycle;
    int             errors_before;
    int             macro_errors;
    int             allowed;
    int             next_strobe;
    int             pulses_given;
    int             late_strobes;
    bit             timeout;
    string          what;

    what          = $sformatf("%s, busy stuck at %0d%s", name, stuck, quick ? ", LOAD when idle" : "");
    errors_before = rep_errors;
    rep_timeout_setup(older, newer, weak_fuse, what);

    // Prediction from the clean run. A strobe of the first stuck cycle left
    // its flop before busy could be seen, so it is given. Any later one waits
    // for busy, and the watchdog ends the command. With no later strobe the
    // command needs the macro no more and ends OK.
    rep_write(REG_KEY, PROGRAM_KEY);
    planned      = rep_model.preview_program();
    next_strobe  = -1;
    pulses_given = 0;
    allowed      = 0;
    foreach (clean.strobes[i]) begin
      if (clean.strobes[i].cycle > stuck && next_strobe < 0) next_strobe = int'(clean.strobes[i].cycle);
      if (clean.strobes[i].cycle <= stuck && clean.strobes[i].pulse) pulses_given++;
      if (clean.strobes[i].cycle == stuck) allowed++;
    end
    timeout = next_strobe >= 0;

    // The network model does not follow a stuck macro
    controller.forget();
    rep_session_first = planned.start;
    rep_session_end   = planned.start + planned.session.size();
    rep_program_open  = 1'b1;
    rep_pulse_fuses   = {};
    rep_trace_start();
    rep_command(CMD_PROGRAM);
    while (fuse_prog_en !== 1'b1) @(negedge clk);
    rise = rep_cycle;
    while (rep_cycle < rise + stuck) @(negedge clk);
    macro_errors          = efuse.errors;
    efuse.errors_expected = 1'b1;
    efuse.set_stuck_busy(1'b1);

    // Busy stays high in the cycle in which the enable falls, because the
    // macro model takes an early fall with busy low as a hold violation. The
    // release right after lets a read still asked for go out at once.
    fork
      begin
        while (fuse_prog_en === 1'b1) @(negedge clk);
        @(negedge clk);
        efuse.set_stuck_busy(1'b0);
      end
    join_none

    // Result and FUSE_END, or a LOAD written as soon as STATUS reads idle, so
    // that it meets any read still open. RESULT and FUSE_END then come from
    // the LOAD.
    if (quick) begin
      rep_wait_idle(finish, 4 * WATCHDOG_LIMIT + 20000);
      rep_program_open = 1'b0;
      rep_command(CMD_LOAD);
      load_cycle = rep_cycle;
    end else begin
      rep_wait_idle(finish, 4 * WATCHDOG_LIMIT + 20000);
      rep_program_open = 1'b0;
      rep_read(REG_RESULT, value);
      rep_check(value[7:0] == 8'(timeout ? RES_BUSY_TIMEOUT : RES_OK) && value[11:8] == 4'(CMD_PROGRAM),
                $sformatf("%s: PROGRAM result %s, expected %s", what, result_name(int'(value[7:0])),
                          timeout ? "BUSY_TIMEOUT" : "OK"));
      rep_read(REG_FUSE_END, value);
      rep_check(int'(value[15:0]) == rep_session_end,
                $sformatf("%s: FUSE_END %0d, expected %0d past the session", what, value[15:0], rep_session_end));
      rep_check(rep_same(rep_pins_image(), newer), $sformatf("%s: pins changed by PROGRAM", what));
      repeat (40) @(negedge clk);
      load_cycle = rep_cycle;
    end

    // Pulses and the program enable
    rep_check(fuse_prog_en === 1'b0, $sformatf("%s: program enable high after the PROGRAM", what));
    rep_check(rep_pulse_fuses.size() == pulses_given,
              $sformatf("%s: %0d pulses, expected %0d", what, rep_pulse_fuses.size(), pulses_given));

    // The enable falls at the timeout: after WATCHDOG_LIMIT cycles of busy
    // outside a pulse, and within that wait after the first refused strobe
    fall = rep_trace_enable_fall();
    if (timeout) begin
      bit waited;
      waited = fall > rise + stuck;
      for (longint c = fall - WATCHDOG_LIMIT + 1; c < fall; c++) begin
        if (!rep_trace_at(rep_trace_busy, c) || rep_trace_at(rep_trace_pulsing, c)) waited = 1'b0;
      end
      rep_check(fall >= 0 && waited, $sformatf("%s: program enable fell at %0d before a wait of %0d busy cycles",
                                               what, fall - rise, WATCHDOG_LIMIT));
      rep_check(fall >= 0 && fall <= rise + next_strobe + WATCHDOG_LIMIT + 2,
                $sformatf("%s: program enable fell at %0d, after the wait for the strobe due at %0d", what,
                          fall - rise, next_strobe));
    end

    // No strobe after the first stuck cycle until the LOAD takes effect
    late_strobes = 0;
    foreach (rep_trace_strobes[i]) begin
      if (rep_trace_strobes[i].cycle > rise + stuck && rep_trace_strobes[i].cycle < load_cycle) begin
        late_strobes++;
        if (late_strobes == 1) begin
          rep_check(1'b0, $sformatf("%s: %s of fuse %0d at cycle %0d, program enable fell at %0d", what,
                                    rep_trace_strobes[i].pulse ? "pulse" : "read", rep_trace_strobes[i].addr,
                                    rep_trace_strobes[i].cycle - rise, fall - rise));
        end
      end
    end

    // The strobe of the first stuck cycle is a read or pulse while busy to
    // the macro model. That one error is taken back, every other one stands.
    efuse.errors_expected = 1'b0;
    rep_check(efuse.errors - macro_errors <= allowed,
              $sformatf("%s: %0d macro protocol errors, %0d allowed", what, efuse.errors - macro_errors, allowed));
    if (efuse.errors - macro_errors <= allowed) efuse.errors = macro_errors;

    // LOAD of what the fuses hold
    rep_model.key_ok   = 1'b0;
    rep_model.fuse_end = rep_session_end;
    rep_timeout_load(older, newer, {what, ", LOAD"}, !quick);
    rep_trace_on = 1'b0;

    passed = rep_errors == errors_before;
    expiry = timeout && fall >= 0 ? int'(fall - rise) : -1;
    if (!passed) begin
      $display("POINT %s: %s expected, enable fell at %0d, next strobe %0d, %0d pulses, %0d late strobes", what,
               timeout ? "BUSY_TIMEOUT" : "OK", fall >= 0 ? fall - rise : -1, next_strobe, pulses_given,
               late_strobes);
    end
  endtask

  // ===========================================================================
  // Sweeps
  // ===========================================================================
  // Waits longer than this are not walked back from the hand-over, because
  // the command is then stopped at an earlier pulse
  localparam int REP_TIMEOUT_REACH = WATCHDOG_LIMIT < 8 ? WATCHDOG_LIMIT : 8;

  task automatic rep_timeout_sweep(bit_list older, bit_list newer, int weak_fuse, string name,
                                   inout int points, inout int failed);
    program_outcome expected;
    rep_timeline_t  clean;
    longint         cycles;
    int             windows[$];
    int             last;
    int             last_strobe;
    int             failed_before;
    int             clean_errors;
    int             expiry;
    int             offset;
    int             offsets[$];
    string          offset_text;
    bit             passed;

    // Clean run
    clean_errors = rep_errors;
    rep_timeout_setup(older, newer, weak_fuse, {name, ", clean run"});
    rep_trace_start();
    rep_program({name, ", clean run"}, expected, cycles);
    rep_trace_on = 1'b0;
    rep_check(expected.result == int'(RES_OK), $sformatf("%s: model gives %s", name, expected.describe()));
    clean = rep_timeline_of(rep_trace_enable_rise());
    rep_check(clean.handover >= 3 && clean.handover + 3 < clean.strobes.size(),
              $sformatf("%s: %0d strobes, hand-over at %0d", name, clean.strobes.size(), clean.handover));
    rep_check(weak_fuse < 0 || clean.repulse >= 0, $sformatf("%s: no re-pulse of the weak fuse", name));
    rep_timeout_load(older, newer, {name, ", clean run, LOAD"});
    if (rep_errors != clean_errors) return;

    // Last three pulses to the fourth verify read, also with the LOAD written
    // when idle, then around the re-pulse, and around the last strobe, which
    // a stuck busy after it no longer meets
    last_strobe = int'(clean.strobes[clean.strobes.size()-1].cycle);
    windows.push_back(int'(clean.strobes[clean.handover-3].cycle) - REP_TIMEOUT_REACH - 2);
    windows.push_back(int'(clean.strobes[clean.handover+3].cycle) + 2);
    if (clean.repulse >= 0) begin
      windows.push_back(int'(clean.strobes[clean.repulse].cycle) - REP_TIMEOUT_REACH - 6);
      windows.push_back(int'(clean.strobes[clean.repulse+1].cycle) + 2 * (REP_T_FUSE_ACC + 1) + 2);
    end
    windows.push_back(last_strobe - 2);
    windows.push_back(last_strobe + 3);

    failed_before = failed;
    last          = -1;
    for (int w = 0; w < windows.size(); w += 2) begin
      for (int stuck = windows[w] > last ? windows[w] : last + 1; stuck <= windows[w+1]; stuck++) begin
        for (int quick = 0; quick < (w == 0 ? 2 : 1); quick++) begin
          rep_timeout_point(older, newer, weak_fuse, clean, stuck, name, quick[0], passed, expiry);
          if (w == 0 && !quick && expiry >= 0) begin
            offset = expiry - int'(clean.strobes[clean.handover].cycle);
            if (!(offset inside {offsets})) offsets.push_back(offset);
          end
          points++;
          if (!passed) failed++;
        end
        last = stuck;
      end
    end
    offsets.sort();
    offset_text = "";
    foreach (offsets[i]) offset_text = {offset_text, $sformatf(" %0d", offsets[i])};
    $display("SWEEP %s: stuck from %0d to %0d, %0d to %0d and %0d to %0d, %0d points failed", name, windows[0],
             windows[1], clean.repulse >= 0 ? windows[2] : 0, clean.repulse >= 0 ? windows[3] : 0,
             windows[windows.size()-2], windows[windows.size()-1], failed - failed_before);
    $display("SWEEP %s: enable fall from the first verify read:%s", name, offset_text);
  endtask

  // The CRC-zero session at every pulse width from the macro's shortest and
  // recovery below the watchdog, then an ordinary session
  task automatic rep_test_timeout_sweep();
    bit_list older;
    bit_list newer;
    bit_list session;
    int      weak_fuse;
    int      points;
    int      failed;
    rep_fresh_part("timeout_sweep");
    older = rep_one_repair(0, 77);
    newer = rep_crc_zero_image();
    rep_check(rep_session_crc(newer) == 16'h0000, "CRC-zero image has a CRC");
    session   = rep_model.codec.session(newer);
    weak_fuse = rep_fuse_with(session, 1'b1, 0, SESSION_HEADER_W + TOKEN_W);
    points    = 0;
    failed    = 0;

    for (int recovery = 0; recovery < WATCHDOG_LIMIT && recovery <= 2; recovery++) begin
      for (int width = PULSE_MIN; width < PULSE_MIN + 4; width++) begin
        rep_timeout_recovery = recovery;
        rep_timeout_width    = width;
        rep_timeout_sweep(older, newer, weak_fuse, $sformatf("CRC-zero session, width %0d, recovery %0d", width,
                                                             recovery), points, failed);
      end
    end

    newer                = rep_one_repair(REP_N_SRAMS - 1, 301);
    session              = rep_model.codec.session(newer);
    weak_fuse            = rep_fuse_with(session, 1'b1, 0, SESSION_HEADER_W + TOKEN_W);
    rep_timeout_recovery = 0;
    rep_timeout_width    = PULSE_MIN;
    rep_timeout_sweep(older, newer, weak_fuse, $sformatf("ordinary session, width %0d, recovery 0", PULSE_MIN),
                      points, failed);
    $display("timeout sweep: %0d points, %0d failed", points, failed);
    efuse.set_recovery(REP_T_FUSE_REC);
  endtask
