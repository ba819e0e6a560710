// =============================================================================
// tb_repair_chain_fault_tests.svh: PROGRAM over a faulty repair chain link
// =============================================================================

  // ===========================================================================
  // Link fault switch
  // ===========================================================================
  link_fault_e rep_link_kind;
  int          rep_link_index;
  bit          rep_link_on;
  bit          rep_link_armed;
  bit          rep_link_counting;
  int          rep_link_switch_at;
  int          rep_link_shifts;
  event        rep_link_change;

  // Shifts are counted from the capture of the armed PROGRAM. The fault goes
  // on one step after the edge of shift rep_link_switch_at, because the next
  // shift may come at the very next edge.
  always begin
    @(negedge clk);
    #(SAMPLE_OFFSET);
    if (rep_link_armed && dut.chain_capture === 1'b1) begin
      rep_link_armed    = 1'b0;
      rep_link_counting = 1'b1;
      rep_link_shifts   = 0;
      if (rep_link_switch_at == 0) begin
        @(posedge clk);
        #1;
        rep_link_on = 1'b1;
        ->rep_link_change;
      end
    end else if (rep_link_counting && dut.chain_shift === 1'b1) begin
      rep_link_shifts++;
      if (rep_link_shifts == rep_link_switch_at) begin
        @(posedge clk);
        #1;
        rep_link_on = 1'b1;
        ->rep_link_change;
      end
    end
  end

  // Force and release take constant names, so each link has its own process
  for (genvar s = 1; s < REP_N_SRAMS; s++) begin : g_rep_link
    always @(rep_link_change) begin
      if (rep_link_on && rep_link_index == s) begin
        case (rep_link_kind)
          LINK_STUCK_0: force dut.chain_link[s] = 1'b0;
          LINK_STUCK_1: force dut.chain_link[s] = 1'b1;
          LINK_FLIP:    force dut.chain_link[s] = ~dut.gen_sram[s].u_repair_reg.shift_r[0];
          default:      release dut.chain_link[s];
        endcase
      end else begin
        release dut.chain_link[s];
      end
    end
  end

  function automatic string rep_link_text(link_fault_e kind, int index, int rotation);
    string name;
    case (kind)
      LINK_STUCK_0: name = "stuck-0";
      LINK_STUCK_1: name = "stuck-1";
      LINK_FLIP:    name = "flipping";
      default:      name = "sound";
    endcase
    return $sformatf("%s link %0d from rotation %0d", name, index, rotation);
  endfunction

  // ===========================================================================
  // PROGRAM with the fault, and LOAD after it
  // ===========================================================================
  // The fault is released when the command has ended. On top of the checks of
  // every PROGRAM, the pulse count of every fuse from the session start up is
  // compared with the model, and no fuse at or past the sized session's end
  // may have been pulsed. The rotation that ended the command is completed.
  // A PROGRAM whose chain gave another image in any rotation must not end OK.
  task automatic rep_link_program(string what, link_fault_e kind, int index, int rotation,
                                  output program_outcome expected);
    longint      cycles;
    int          pulses_before  [];
    int          pulses_expected[];
    int          session_end;
    int          first_bad;
    int          past_end;
    bit_list     images         [3];
    bit          changed;
    logic [31:0] result;
    logic [31:0] fail_addr;
    logic [31:0] fuse_end;

    rep_sync_fuses();
    pulses_before   = new[REP_FUSE_BITS];
    pulses_expected = new[REP_FUSE_BITS];
    foreach (pulses_before[f]) begin
      pulses_before[f]   = efuse.pulses[f];
      pulses_expected[f] = efuse.pulses[f];
    end

    rep_model.set_link_fault(kind, index, rotation);
    rep_model.rotation_images(images);
    changed            = !rep_same(images[1], images[0]) || !rep_same(images[2], images[0]);
    rep_link_kind      = kind;
    rep_link_index     = index;
    rep_link_switch_at = (rotation - 1) * REP_CHAIN_BITS;
    rep_link_on        = 1'b0;
    rep_link_shifts    = 0;
    rep_link_counting  = 1'b0;
    rep_link_armed     = 1'b1;
    rep_program(what, expected, cycles);
    rep_link_armed    = 1'b0;
    rep_link_counting = 1'b0;
    rep_link_on       = 1'b0;
    ->rep_link_change;
    rep_model.set_link_fault(LINK_SOUND);
    @(negedge clk);

    rep_read(REG_RESULT, result);
    rep_read(REG_FAIL_ADDR, fail_addr);
    rep_read(REG_FUSE_END, fuse_end);
    $display("%s: %s, expected %s", what, rep_link_text(kind, index, rotation), expected.describe());
    $display("%s: seen %s fail_addr=%0d end=%0d pulses=%0d, %0d shifts in %0d cycles", what,
             result_name(int'(result[7:0])), fail_addr[15:0], fuse_end[15:0], rep_pulse_fuses.size(),
             rep_link_shifts, cycles);

    // Fuses
    foreach (expected.pulsed[i]) pulses_expected[expected.pulsed[i]]++;
    session_end = expected.start + expected.session.size();
    first_bad   = -1;
    past_end    = -1;
    for (int f = expected.start; f < REP_FUSE_BITS; f++) begin
      if (first_bad < 0 && efuse.pulses[f] != pulses_expected[f]) first_bad = f;
      if (past_end < 0 && f >= session_end &&
          (efuse.pulses[f] != pulses_before[f] || efuse.blown_state(f))) past_end = f;
    end
    rep_check(first_bad < 0, $sformatf("%s: fuse %0d has %0d pulses, expected %0d", what, first_bad,
                                       first_bad < 0 ? 0 : efuse.pulses[first_bad] - pulses_before[first_bad],
                                       first_bad < 0 ? 0 : pulses_expected[first_bad] - pulses_before[first_bad]));
    rep_check(past_end < 0, $sformatf("%s: fuse %0d at or past the session end %0d was pulsed", what,
                                      past_end, session_end));
    rep_check(fuse_prog_en === 1'b0, $sformatf("%s: program enable still high after the command", what));
    rep_check(!changed || result[7:0] != 8'(RES_OK),
              $sformatf("%s: PROGRAM ended OK while the chain gave another image", what));

    // Whole rotations, at least up to the one that ended the command
    if (expected.rotations > 0) begin
      rep_check(rep_link_shifts % REP_CHAIN_BITS == 0 &&
                rep_link_shifts >= expected.rotations * REP_CHAIN_BITS &&
                rep_link_shifts <= 3 * REP_CHAIN_BITS,
                $sformatf("%s: %0d chain shifts, expected whole rotations of %0d from %0d up to 3", what,
                          rep_link_shifts, REP_CHAIN_BITS, expected.rotations));
    end
  endtask

  // LOAD with the fault released, against every outcome that the model gives
  // from the fuses
  task automatic rep_link_load(string what, output load_outcome outcome);
    load_outcome outcomes[$];
    longint      seen;
    rep_sync_fuses();
    rep_model.load_outcomes(outcomes);
    rep_expect_valid = outcomes.size() == 1;
    if (rep_expect_valid) rep_expect_image = outcomes[0].image;
    rep_command(CMD_LOAD);
    repeat (4) @(negedge clk);
    rep_wait_valid(seen);
    rep_wait_idle(seen);
    rep_check_load(int'(CMD_LOAD), what, outcome);
    $display("%s: %s", what, outcome.describe());
  endtask

  // ===========================================================================
  // Images
  // ===========================================================================
  // Random repairs in SRAMs first to last, every one of them in use
  function automatic bit_list rep_link_repairs(int first, int last);
    sram_repair_t   repairs[REP_N_SRAMS];
    rep_sram_repair item;
    item = new();
    for (int s = 0; s < REP_N_SRAMS; s++) begin
      repairs[s] = '0;
      if (s >= first && s <= last) begin
        void'(item.randomize());
        repairs[s] = '{col: item.col, col_en: item.col_en, row1: item.row1, row1_en: item.row1_en,
                       row0: item.row0, row0_en: 1'b1};
      end
    end
    return rep_image(repairs);
  endfunction

  function automatic bit_list rep_link_fill(bit_list image, int first, bit value);
    bit_list filled;
    filled = image;
    for (int i = first; i < REP_CHAIN_BITS; i++) filled[i] = value;
    return filled;
  endfunction

  // Zeros up to a literal of ones that ends at the link, so the tokens below
  // the link do not depend on it
  function automatic bit_list rep_link_aligned(int index);
    bit_list image;
    image = rep_model.zero_image();
    for (int i = 0; i < TOKEN_VALUE_W; i++) image[index*REP_REPAIR_BITS-TOKEN_VALUE_W+i] = 1'b1;
    return image;
  endfunction

  // Above the link, a literal of ones and a literal of the bits of
  // h - 257, for h bits above the link. Zeroed there, they read as a run of
  // 256 and a run of h - 256, both covering the blown fuses, and the stream
  // ends two tokens early.
  function automatic bit_list rep_link_two_runs(int index);
    bit_list image;
    int      boundary;
    int      rest;
    image    = rep_link_aligned(index);
    boundary = index * REP_REPAIR_BITS;
    rest     = REP_CHAIN_BITS - boundary - 257;
    for (int i = 0; i < TOKEN_VALUE_W; i++) begin
      image[boundary+i]               = 1'b1;
      image[boundary+TOKEN_VALUE_W+i] = bit'(rest >> i);
    end
    return image;
  endfunction

  // The link that rep_link_two_runs needs: h from 257 to 512 and h - 257 odd
  function automatic int rep_link_two_runs_index();
    for (int s = 1; s < REP_N_SRAMS; s++) begin
      int above;
      above = REP_CHAIN_BITS - s * REP_REPAIR_BITS;
      if (above >= 257 && above <= 512 && (above - 257) % 2 == 1) return s;
    end
    return -1;
  endfunction

  // One 1 at the start of every literal above the link
  function automatic bit_list rep_link_sparse(int index);
    bit_list image;
    image = rep_link_aligned(index);
    for (int i = index * REP_REPAIR_BITS; i < REP_CHAIN_BITS; i++) begin
      image[i] = (i - index * REP_REPAIR_BITS) % TOKEN_VALUE_W == 0;
    end
    return image;
  endfunction

  // Above the link, literals of seven ones and a zero. Inverted, they read as
  // a run of 7 and literals one bit later, which is the same token count
  // unless the bits above the link are a multiple of 8.
  function automatic bit_list rep_link_seven_ones(int index);
    bit_list image;
    image = rep_link_aligned(index);
    for (int i = index * REP_REPAIR_BITS; i < REP_CHAIN_BITS; i++) begin
      image[i] = (i - index * REP_REPAIR_BITS) % TOKEN_VALUE_W != TOKEN_VALUE_W - 1;
    end
    return image;
  endfunction

  // A literal of ones, a run of 256 and a last 1. Zeroed from the link on,
  // the last literal reads as a run of 1, so the length is kept.
  function automatic bit_list rep_link_last_one();
    bit_list image;
    int      first;
    image = rep_model.zero_image();
    first = REP_CHAIN_BITS - RUN_MAX - 1;
    for (int i = first - TOKEN_VALUE_W; i < first; i++) image[i] = 1'b1;
    image[REP_CHAIN_BITS-1] = 1'b1;
    return image;
  endfunction

  // The first link at or above the end of that literal of ones
  function automatic int rep_link_last_one_index();
    if (REP_CHAIN_BITS - RUN_MAX - 1 < TOKEN_VALUE_W) return -1;
    for (int s = 1; s < REP_N_SRAMS; s++) begin
      if (s * REP_REPAIR_BITS >= REP_CHAIN_BITS - RUN_MAX - 1) return s;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Rounds
  // ===========================================================================
  // want_result -1 leaves the outcome to the model. want_stop says where an
  // IMAGE_CHANGED stops the stream.
  typedef enum int {
    REP_STOP_ANY,
    REP_STOP_PAST,
    REP_STOP_SHORT,
    REP_STOP_SIGNATURE
  } rep_link_stop_e;

  typedef struct {
    link_fault_e    kind;
    int             index;
    int             rotation;
    int             max_pulses;
    bit             older;
    int             want_result;
    int             want_rotations;
    rep_link_stop_e want_stop;
  } rep_link_case_t;

  task automatic rep_link_round(string what, rep_link_case_t link_case, bit_list image);
    program_outcome expected;
    program_outcome again;
    load_outcome    outcome;
    bit_list        older;
    bit_list        pins;
    longint         cycles;
    int             next;
    int             payload_end;
    int             session_end;

    rep_fuse_clear();
    older = rep_one_repair(0, 17);
    if (link_case.older) rep_preload_session(0, older, next);
    rep_reset_and_load({what, ": start"}, outcome, cycles);
    rep_setup_registers();
    if (link_case.max_pulses >= 0) begin
      rep_write(REG_MAX_PULSES, 32'(link_case.max_pulses));
      rep_model.max_pulses = link_case.max_pulses;
    end
    rep_load_image(image);
    rep_check(rep_same(rep_pins_image(), image), $sformatf("%s: pins%s after the update, expected%s", what,
                                                           rep_image_text(rep_pins_image()),
                                                           rep_image_text(image)));

    rep_link_program(what, link_case.kind, link_case.index, link_case.rotation, expected);
    payload_end = expected.start + expected.session.size() - SESSION_CRC_W;
    session_end = expected.start + expected.session.size();

    // The stimulus reaches the case that the round is for
    if (link_case.want_result >= 0) begin
      rep_check(expected.result == link_case.want_result && expected.rotations == link_case.want_rotations,
                $sformatf("%s: the model gives %s in rotation %0d, the round is for %s in rotation %0d",
                          what, result_name(expected.result), expected.rotations,
                          result_name(link_case.want_result), link_case.want_rotations));
    end
    case (link_case.want_stop)
      REP_STOP_PAST: begin
        rep_check(expected.fail_addr == payload_end && !expected.by_signature,
                  $sformatf("%s: the model stops at fuse %0d, the round is for a stream past the payload end %0d",
                            what, expected.fail_addr, payload_end));
      end
      REP_STOP_SHORT: begin
        rep_check(expected.fail_addr < payload_end,
                  $sformatf("%s: the model stops at fuse %0d, the round is for a stream short of the payload end %0d",
                            what, expected.fail_addr, payload_end));
      end
      REP_STOP_SIGNATURE: begin
        rep_check(expected.fail_addr == payload_end && expected.by_signature,
                  $sformatf("%s: the model stops at fuse %0d, the round is for a signature at the CRC %0d",
                            what, expected.fail_addr, payload_end));
      end
      default: ;
    endcase

    // The fuses as the next LOAD sees them
    rep_link_load({what, ": LOAD"}, outcome);
    pins = rep_pins_image();
    if (expected.result == int'(RES_IMAGE_CHANGED)) begin
      rep_check(outcome.fuse_end == session_end && outcome.failed >= 1 &&
                (outcome.no_session || outcome.applied_start != expected.start),
                $sformatf("%s: the partial session at %0d was not skipped: %s", what, expected.start,
                          outcome.describe()));
      rep_check(link_case.older ? outcome.fallback && outcome.applied_start == 0 && rep_same(pins, older) :
                                  outcome.no_session && rep_same(pins, rep_model.zero_image()),
                $sformatf("%s: LOAD after IMAGE_CHANGED gives %s pins%s", what, outcome.describe(),
                          rep_image_text(pins)));
    end
    rep_check(rep_same(pins, image) || link_case.older && rep_same(pins, older) ||
              (outcome.no_session || outcome.result != int'(RES_OK)) && rep_same(pins, rep_model.zero_image()),
              $sformatf("%s: LOAD applied pins%s, which the tester never loaded", what, rep_image_text(pins)));

    // The LOAD replaced the update stages, so the repair is shifted in again
    // for a sound PROGRAM after the partial session
    rep_load_image(image);
    rep_program({what, ": sound PROGRAM"}, again, cycles);
    rep_check(again.start == session_end, $sformatf("%s: the next session starts at %0d, expected %0d", what,
                                                    again.start, session_end));
    if (again.result == int'(RES_OK)) begin
      rep_link_load({what, ": LOAD after the sound PROGRAM"}, outcome);
      rep_check(rep_same(rep_pins_image(), image) && outcome.applied_start == session_end,
                $sformatf("%s: pins%s after the sound session, expected%s", what,
                          rep_image_text(rep_pins_image()), rep_image_text(image)));
    end
  endtask

  function automatic rep_link_case_t rep_link_new(link_fault_e kind, int index, int rotation, int want_result,
                                                  int want_rotations, rep_link_stop_e want_stop = REP_STOP_ANY);
    rep_link_case_t link_case;
    link_case.kind           = kind;
    link_case.index          = index;
    link_case.rotation       = rotation;
    link_case.max_pulses     = -1;
    link_case.older          = 1'b0;
    link_case.want_result    = want_result;
    link_case.want_rotations = want_rotations;
    link_case.want_stop      = want_stop;
    return link_case;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  localparam int REP_LINK_ROUNDS = 3;

  // Links near the tail, in the middle and at the head
  function automatic int rep_link_pick(int round);
    case (round)
      0:       return 1;
      1:       return (REP_N_SRAMS + 1) / 2;
      default: return REP_N_SRAMS - 1;
    endcase
  endfunction

  // Switched on between the size and the program rotation. A link that gives
  // ones where the image has zeros makes the stream run past the sized
  // payload, and one that gives zeros where it has ones makes it end short.
  task automatic rep_test_link_program_pass(link_fault_e kind, bit past);
    rep_link_case_t link_case;
    bit_list        image;
    string          name;
    name = "link_stuck";
    if (kind == LINK_FLIP) name = "link_flip";
    if (past) name = {name, "_past"};
    else name = {name, "_short"};
    rep_fresh_part(name);
    for (int round = 0; round < REP_LINK_ROUNDS; round++) begin
      int index;
      index = rep_link_pick(round);
      if (past) begin
        image = rep_link_repairs(0, index - 1);
      end else if (kind == LINK_FLIP) begin
        image = rep_link_fill(rep_link_repairs(0, index - 1), index * REP_REPAIR_BITS, 1'b1);
      end else begin
        image = rep_link_repairs(0, REP_N_SRAMS - 1);
      end
      link_case       = rep_link_new(kind, index, 2, int'(RES_IMAGE_CHANGED), 2,
                                     past ? REP_STOP_PAST : REP_STOP_SHORT);
      link_case.older = round == 0;
      rep_link_round($sformatf("%s round %0d", name, round), link_case, image);
    end
  endtask

  // Switched on between the program and the verify rotation
  task automatic rep_test_link_verify_stuck();
    rep_link_case_t link_case;
    int             head;
    int             index;
    head  = REP_N_SRAMS - 1;
    index = rep_link_two_runs_index();
    rep_fresh_part("link_verify_stuck");

    // The verify stream ends short after two more pulses, which MAX_PULSES 1
    // does not allow, and 0 counts as 1
    rep_check(index > 0, "no link with room for two runs above it on this top");
    if (index > 0) begin
      link_case       = rep_link_new(LINK_STUCK_0, index, 3, int'(RES_IMAGE_CHANGED), 3, REP_STOP_SHORT);
      link_case.older = 1'b1;
      rep_link_round("stuck-0 over two literals", link_case, rep_link_two_runs(index));
      for (int max_pulses = 0; max_pulses <= 1; max_pulses++) begin
        link_case            = rep_link_new(LINK_STUCK_0, index, 3, int'(RES_FUSE_NOT_BLOWN), 3);
        link_case.max_pulses = max_pulses;
        rep_link_round($sformatf("stuck-0, MAX_PULSES %0d", max_pulses), link_case, rep_link_two_runs(index));
      end
    end

    // A link stuck at the value that passes over it changes nothing
    link_case = rep_link_new(LINK_STUCK_0, 2, 3, int'(RES_OK), 3);
    rep_link_round("stuck-0 over zeros", link_case, rep_link_repairs(0, 1));

    // Same payload length. The further pulses blow the ones that the stuck
    // link adds, so only the signature stops the stream at the CRC.
    link_case = rep_link_new(LINK_STUCK_1, head, 3, int'(RES_IMAGE_CHANGED), 3, REP_STOP_SIGNATURE);
    rep_link_round("stuck-1 over sparse literals", link_case, rep_link_sparse(head));

    // Here the verify image's CRC also covers the blown fuses, so without the
    // signature the session would end OK and the LOAD would apply SRAMs 10
    // and 11 all ones, which the tester never shifted in
    rep_check(REP_N_SRAMS == 12 && REP_REPAIR_BITS == 27, "the CRC-keeping image needs 12 SRAMs of 27 bits");
    if (REP_N_SRAMS == 12 && REP_REPAIR_BITS == 27) begin
      logic [26:0] words[3] = '{27'h7f80000, 27'h50351d1, 27'h230222f};
      bit_list     image;
      image = rep_model.zero_image();
      for (int s = 0; s < 3; s++) begin
        for (int b = 0; b < REP_REPAIR_BITS; b++) image[(9+s)*REP_REPAIR_BITS+b] = words[s][b];
      end
      link_case       = rep_link_new(LINK_STUCK_1, 10, 3, int'(RES_IMAGE_CHANGED), 3, REP_STOP_SIGNATURE);
      link_case.older = 1'b1;
      rep_link_round("stuck-1 that keeps length and CRC", link_case, image);
      link_case.older = 1'b0;
      rep_link_round("stuck-1 that keeps length and CRC, no older session", link_case, image);
    end
  endtask

  // Switched on between the size and the program rotation over images whose
  // payload length the fault keeps
  task automatic rep_test_link_signature();
    rep_link_case_t link_case;
    int             index;
    rep_fresh_part("link_signature");

    for (int round = 0; round < REP_LINK_ROUNDS; round++) begin
      index           = rep_link_pick(round);
      link_case       = rep_link_new(LINK_STUCK_1, index, 2, int'(RES_IMAGE_CHANGED), 2, REP_STOP_SIGNATURE);
      link_case.older = round == 1;
      rep_link_round($sformatf("stuck-1 over sparse literals, link %0d", index), link_case,
                     rep_link_sparse(index));
    end

    for (int round = 0; round < REP_LINK_ROUNDS; round++) begin
      index = rep_link_pick(round);
      rep_check((REP_CHAIN_BITS - index * REP_REPAIR_BITS) % TOKEN_VALUE_W != 0,
                $sformatf("link %0d has a multiple of 8 bits above it", index));
      link_case       = rep_link_new(LINK_FLIP, index, 2, int'(RES_IMAGE_CHANGED), 2, REP_STOP_SIGNATURE);
      link_case.older = round == 0;
      rep_link_round($sformatf("flip over seven ones, link %0d", index), link_case, rep_link_seven_ones(index));
    end

    index = rep_link_last_one_index();
    rep_check(index > 0, "no link below a run of 256 and a last 1 on this top");
    if (index > 0) begin
      link_case = rep_link_new(LINK_STUCK_0, index, 2, int'(RES_IMAGE_CHANGED), 2, REP_STOP_SIGNATURE);
      rep_link_round($sformatf("stuck-0 over a last 1, link %0d", index), link_case, rep_link_last_one());
      link_case       = rep_link_new(LINK_STUCK_0, REP_N_SRAMS - 1, 2, int'(RES_IMAGE_CHANGED), 2,
                                     REP_STOP_SIGNATURE);
      link_case.older = 1'b1;
      rep_link_round($sformatf("stuck-0 over a last 1, link %0d", REP_N_SRAMS - 1), link_case,
                     rep_link_last_one());
    end
  endtask

  // An inverted bit never covers the fuses that its token blew, so the first
  // token that differs fails its compare before the length shows
  task automatic rep_test_link_verify_flip();
    rep_link_case_t link_case;
    rep_fresh_part("link_verify_flip");
    for (int round = 0; round < REP_LINK_ROUNDS; round++) begin
      link_case       = rep_link_new(LINK_FLIP, rep_link_pick(round), 3, int'(RES_FUSE_UNEXPECTED), 3);
      link_case.older = round == 0;
      rep_link_round($sformatf("flip round %0d", round), link_case, rep_link_repairs(0, REP_N_SRAMS - 1));
    end
    link_case = rep_link_new(LINK_FLIP, REP_N_SRAMS - 1, 3, int'(RES_FUSE_UNEXPECTED), 3);
    rep_link_round("flip over sparse literals", link_case, rep_link_sparse(REP_N_SRAMS - 1));
  endtask

  // ===========================================================================
  // Campaign class
  // ===========================================================================
  // A link stuck or flipping from the program or the verify rotation, released
  // when the command has ended
  task automatic rep_link_campaign_program(int index, output program_outcome expected);
    link_fault_e kind;
    int          link;
    int          rotation;
    kind     = link_fault_e'($urandom_range(int'(LINK_FLIP), int'(LINK_STUCK_0)));
    link     = $urandom_range(REP_N_SRAMS - 1, 1);
    rotation = $urandom_range(3, 2);
    rep_link_program($sformatf("fault %0d", index), kind, link, rotation, expected);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================
  task automatic run_chain_fault_test(input string name, output bit known);
    known      = 1'b1;
    rep_checks = 0;
    rep_errors = 0;
    case (name)
      "sr_rep_link_stuck_past":   rep_test_link_program_pass(LINK_STUCK_1, 1'b1);
      "sr_rep_link_stuck_short":  rep_test_link_program_pass(LINK_STUCK_0, 1'b0);
      "sr_rep_link_flip_past":    rep_test_link_program_pass(LINK_FLIP, 1'b1);
      "sr_rep_link_flip_short":   rep_test_link_program_pass(LINK_FLIP, 1'b0);
      "sr_rep_link_verify_stuck": rep_test_link_verify_stuck();
      "sr_rep_link_verify_flip":  rep_test_link_verify_flip();
      "sr_rep_link_signature":    rep_test_link_signature();
      default:                    known = 1'b0;
    endcase
    if (known) rep_finish();
  endtask
