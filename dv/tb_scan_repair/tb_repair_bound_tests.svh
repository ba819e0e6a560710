// =============================================================================
// tb_repair_bound_tests.svh: autoload time bound over worst fuse layouts
// =============================================================================

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int BOUND_RUN_TOKENS  = (REP_CHAIN_BITS + RUN_MAX - 1) / RUN_MAX;
  localparam int BOUND_ZERO_FUSES  = SESSION_OVERHEAD + BOUND_RUN_TOKENS * TOKEN_W;
  localparam int BOUND_MIX_LAYOUTS = 16;
  localparam int BOUND_SEED        = 32'h0B0D_0000;

  // ===========================================================================
  // Autoload time at the pins
  // ===========================================================================
  // The count starts at the first edge with the block reset high and stops
  // at the first edge that samples o_repair_valid high. Strobes are counted
  // at the same edges, the stopping one included.
  longint bound_cycles;
  int     bound_strobes;
  bit     bound_counting;

  always @(posedge clk) begin
    if (sn.rst_n !== 1'b1) begin
      bound_counting <= 1'b1;
      bound_cycles   <= 0;
      bound_strobes  <= 0;
    end else if (bound_counting) begin
      if (fuse_read === 1'b1) bound_strobes <= bound_strobes + 1;
      if (sn.repair_valid === 1'b1) bound_counting <= 1'b0;
      else bound_cycles <= bound_cycles + 1;
    end
  end

  // ===========================================================================
  // Fuse layout
  // ===========================================================================
  bit_list bound_fuses;
  string   bound_kinds   [$];
  int      bound_starts  [$];
  int      bound_sizes   [$];
  int      bound_literals[$];
  int      bound_runs    [$];
  bit      bound_good    [$];

  function automatic void bound_clear_layout();
    bound_fuses    = {};
    bound_kinds    = {};
    bound_starts   = {};
    bound_sizes    = {};
    bound_literals = {};
    bound_runs     = {};
    bound_good     = {};
  endfunction

  function automatic int bound_room();
    return REP_FUSE_BITS - bound_fuses.size();
  endfunction

  // A bad session keeps header and payload and has the last CRC fuse inverted
  function automatic void bound_add(string kind, bit_list payload, bit good);
    bit_list     bits;
    logic [15:0] crc;
    int          literals;
    bits = rep_model.codec.header(payload.size());
    foreach (payload[i]) bits.push_back(payload[i]);
    crc = rep_model.codec.crc_of(bits);
    for (int i = SESSION_CRC_W - 1; i >= 0; i--) bits.push_back(crc[i]);
    if (!good) bits[bits.size()-1] = !bits[bits.size()-1];

    literals = 0;
    for (int t = 0; t < payload.size() / TOKEN_W; t++) if (payload[t*TOKEN_W] == TOKEN_LITERAL) literals++;
    bound_kinds.push_back(kind);
    bound_starts.push_back(bound_fuses.size());
    bound_sizes.push_back(bits.size());
    bound_literals.push_back(literals);
    bound_runs.push_back(payload.size() / TOKEN_W - literals);
    bound_good.push_back(good);
    foreach (bits[i]) bound_fuses.push_back(bits[i]);
  endfunction

  // ===========================================================================
  // Payloads
  // ===========================================================================
  function automatic void bound_put_token(ref bit_list payload, input bit kind, input int value);
    payload.push_back(kind);
    for (int i = 0; i < TOKEN_VALUE_W; i++) payload.push_back(bit'(value >> i));
  endfunction

  // Runs of zeros only, the longest first, so the fewest tokens give the
  // shortest valid payload of the chain
  function automatic bit_list bound_zero_payload(int tokens);
    bit_list payload;
    int      left;
    left = REP_CHAIN_BITS;
    for (int t = 0; t < tokens; t++) begin
      int run;
      run = left - (tokens - 1 - t);
      if (run > RUN_MAX) run = RUN_MAX;
      bound_put_token(payload, TOKEN_RUN, run - 1);
      left -= run;
    end
    return payload;
  endfunction

  // One literal with its first bit set, so the image is not zero and the
  // session is as short as a nonzero one can be
  function automatic bit_list bound_small_image();
    bit_list image;
    int      shortest;
    shortest = SESSION_OVERHEAD + (1 + (REP_CHAIN_BITS - TOKEN_VALUE_W + RUN_MAX - 1) / RUN_MAX) * TOKEN_W;
    repeat (32) begin
      int position;
      image    = rep_model.zero_image();
      position = $urandom_range(REP_CHAIN_BITS - 1);
      image[position] = 1'b1;
      for (int i = 1; i < TOKEN_VALUE_W && position + i < REP_CHAIN_BITS; i++) image[position+i] = 1'($urandom());
      if (rep_model.codec.session_fuses(image) == shortest) return image;
    end
    image    = rep_model.zero_image();
    image[0] = 1'b1;
    return image;
  endfunction

  // A set bit at the start of every byte gives one literal per byte, the
  // longest session the encoder writes for the chain
  function automatic bit_list bound_literal_image();
    bit_list image;
    image = rep_model.zero_image();
    foreach (image[i]) image[i] = (i % TOKEN_VALUE_W == 0) ? 1'b1 : 1'($urandom());
    return image;
  endfunction

  // Literals and short runs in random order, as many tokens as asked. The
  // encoder never writes two runs in a row, but the decode rules accept them.
  function automatic bit_list bound_dense_payload(int tokens);
    bit_list payload;
    bit      kinds  [$];
    int      lengths[$];
    int      literals;
    int      runs;
    int      zeros;
    literals = (REP_CHAIN_BITS - tokens) / (TOKEN_VALUE_W - 1);
    if (literals > tokens) literals = tokens;
    forever begin
      runs  = tokens - literals;
      zeros = REP_CHAIN_BITS - literals * TOKEN_VALUE_W;
      if (zeros >= runs && zeros <= runs * RUN_MAX) break;
      literals--;
    end

    // Runs of one zero, the zeros left spread over them at random
    for (int i = 0; i < runs; i++) lengths.push_back(1);
    for (int left = zeros - runs; left > 0;) begin
      int pick;
      pick = $urandom_range(runs - 1);
      if (lengths[pick] < RUN_MAX) begin
        lengths[pick]++;
        left--;
      end
    end

    for (int i = 0; i < literals; i++) kinds.push_back(TOKEN_LITERAL);
    for (int i = 0; i < runs; i++) kinds.push_back(TOKEN_RUN);
    kinds.shuffle();
    foreach (kinds[i]) begin
      if (kinds[i] == TOKEN_LITERAL) bound_put_token(payload, TOKEN_LITERAL, $urandom_range(255));
      else bound_put_token(payload, TOKEN_RUN, lengths.pop_front() - 1);
    end
    return payload;
  endfunction

  function automatic int bound_dense_tokens(int room);
    return (room - SESSION_OVERHEAD) / TOKEN_W;
  endfunction

  // Zero sessions of the fewest tokens over room fuses. When the room left
  // over would still hold a header, some sessions take one more run each, so
  // the list ends with fewer fuses than a header.
  function automatic void bound_fill_zero(int room, bit good);
    int count;
    int extra;
    int tokens;
    count = room / BOUND_ZERO_FUSES;
    if (count == 0) return;
    extra  = room - count * BOUND_ZERO_FUSES;
    tokens = extra >= SESSION_HEADER_W ? (extra - SESSION_HEADER_W + TOKEN_W) / TOKEN_W : 0;
    for (int i = 0; i < count; i++) begin
      bound_add("zero", bound_zero_payload(BOUND_RUN_TOKENS + tokens / count + (i < tokens % count)), good);
    end
  endfunction

  function automatic void bound_add_image(string kind, bit_list image, bit good);
    bound_add(kind, rep_model.codec.encode(image), good);
  endfunction

  // ===========================================================================
  // Layouts
  // ===========================================================================
  function automatic int bound_small_fuses();
    return rep_model.codec.session_fuses(bound_small_image());
  endfunction

  function automatic int bound_literal_fuses();
    return rep_model.codec.session_fuses(bound_literal_image());
  endfunction

  function automatic void bound_build(string name);
    int short_fuses;
    int literal_fuses;
    short_fuses   = bound_small_fuses();
    literal_fuses = bound_literal_fuses();
    bound_clear_layout();
    case (name)
      // Shortest sessions only, the list ends at a zero header
      "small_zero": begin
        repeat (REP_FUSE_BITS / BOUND_ZERO_FUSES) bound_add("zero", bound_zero_payload(BOUND_RUN_TOKENS), 1'b1);
      end

      // Shortest sessions and a short nonzero one last, fewer than 32 left
      "small_full": begin
        bound_fill_zero(REP_FUSE_BITS - short_fuses, 1'b1);
        bound_add_image("small", bound_small_image(), 1'b1);
      end

      // Literal session first, then short sessions
      "literal_small": begin
        bound_add_image("literal", bound_literal_image(), 1'b1);
        bound_fill_zero(bound_room() - short_fuses, 1'b1);
        bound_add_image("small", bound_small_image(), 1'b1);
      end

      // One session of tokens over nearly the whole array, then a short one
      "dense_small": begin
        bound_add("dense", bound_dense_payload(bound_dense_tokens(REP_FUSE_BITS - short_fuses)), 1'b1);
        bound_add_image("small", bound_small_image(), 1'b1);
      end

      // Newest session fails its CRC, an older short one is applied
      "fallback_small": begin
        bound_fill_zero(REP_FUSE_BITS - 2 * short_fuses, 1'b1);
        bound_add_image("small", bound_small_image(), 1'b1);
        bound_add_image("small", bound_small_image(), 1'b0);
      end

      "fallback_literal": begin
        bound_fill_zero(REP_FUSE_BITS - literal_fuses - short_fuses, 1'b1);
        bound_add_image("small", bound_small_image(), 1'b1);
        bound_add_image("literal", bound_literal_image(), 1'b0);
      end

      // A zero session at fuse 0 takes the fewest words to apply
      "fallback_dense": begin
        bound_add("zero", bound_zero_payload(BOUND_RUN_TOKENS), 1'b1);
        bound_add("dense", bound_dense_payload(bound_dense_tokens(bound_room())), 1'b0);
      end

      // No session passes, so no apply pass runs
      "none_small": begin
        bound_fill_zero(REP_FUSE_BITS, 1'b0);
      end

      "none_literal": begin
        while (bound_room() >= literal_fuses) bound_add_image("literal", bound_literal_image(), 1'b0);
        bound_fill_zero(bound_room(), 1'b0);
      end

      "none_dense": begin
        bound_add("dense", bound_dense_payload(bound_dense_tokens(REP_FUSE_BITS)), 1'b0);
      end

      default: rep_check(1'b0, $sformatf("unknown bound layout %s", name));
    endcase
  endfunction

  // Random mix of every kind above, a fifth of the sessions failing
  function automatic void bound_build_mix();
    int short_fuses;
    short_fuses = bound_small_fuses();
    bound_clear_layout();
    forever begin
      bit      good;
      bit_list payload;
      string   kind;
      good = $urandom_range(4) != 0;
      case ($urandom_range(5))
        0: begin
          kind    = "zero";
          payload = bound_zero_payload(BOUND_RUN_TOKENS + $urandom_range(2));
        end
        1: begin
          kind    = "small";
          payload = rep_model.codec.encode(bound_small_image());
        end
        2: begin
          kind    = "random";
          payload = rep_model.codec.encode(rep_random_image($urandom_range(10, 100)));
        end
        3: begin
          kind    = "literal";
          payload = rep_model.codec.encode(bound_literal_image());
        end
        default: begin
          kind    = "dense";
          payload = bound_dense_payload($urandom_range(REP_CHAIN_BITS / TOKEN_VALUE_W + 8, 200));
        end
      endcase
      if (SESSION_OVERHEAD + payload.size() <= bound_room() - short_fuses) begin
        bound_add(kind, payload, good);
      end else if (bound_room() < 2 * short_fuses + SESSION_HEADER_W) begin
        break;
      end
    end
    if ($urandom_range(1)) bound_fill_zero(bound_room(), $urandom_range(3) != 0);
    else bound_add_image("small", bound_small_image(), $urandom_range(3) != 0);
  endfunction

  // ===========================================================================
  // Expected list walk from the layout
  // ===========================================================================
  function automatic void bound_expect(output int passed, output int failed, output int applied,
                                       output bit fallback, output int fuse_end, output bit list_full);
    passed   = 0;
    failed   = 0;
    applied  = -1;
    fallback = 1'b0;
    foreach (bound_good[i]) begin
      if (bound_good[i]) begin
        passed++;
        applied  = bound_starts[i];
        fallback = 1'b0;
      end else begin
        failed++;
        fallback = 1'b1;
      end
    end
    if (applied < 0) fallback = 1'b0;
    fuse_end  = bound_fuses.size();
    list_full = REP_FUSE_BITS - fuse_end < SESSION_HEADER_W;
  endfunction

  function automatic void bound_print_layout(string name);
    foreach (bound_starts[i]) begin
      $display("  %s session %0d: fuses %0d to %0d, %s, %0d literals, %0d runs, CRC %s", name, i,
               bound_starts[i], bound_starts[i] + bound_sizes[i] - 1, bound_kinds[i], bound_literals[i],
               bound_runs[i], bound_good[i] ? "good" : "bad");
    end
    $display("  %s: %0d fuses used, %0d left", name, bound_fuses.size(), bound_room());
  endfunction

  // Fuse words as the macro gives them, fuse 32w in bit 0 of word w
  function automatic void bound_dump_words(string name);
    for (int w = 0; w <= rep_model.last_word(); w++) begin
      logic [31:0] word;
      for (int i = 0; i < WORD_FUSES; i++) begin
        word[i] = w * WORD_FUSES + i < bound_fuses.size() ? bound_fuses[w*WORD_FUSES+i] : 1'b0;
      end
      $display("  %s word %0d: %08h", name, w, word);
    end
  endfunction

  // ===========================================================================
  // One autoload
  // ===========================================================================
  // The bound is the floor of the specified figure, since a cycle count
  // within it can be no larger
  function automatic longint bound_limit(int apply_passes, int strobes);
    return (105 * (longint'(REP_CHAIN_BITS) * apply_passes + longint'(strobes) * (REP_T_FUSE_ACC + 1))) / 100 + 64;
  endfunction

  task automatic bound_run(string label, output longint cycles, output longint limit);
    load_outcome outcome;
    load_outcome seen;
    logic [31:0] status;
    logic [31:0] result;
    longint      waited;
    int          apply_passes;
    int          passed;
    int          failed;
    int          applied;
    int          fuse_end;
    bit          fallback;
    bit          list_full;

    rep_fuse_clear();
    rep_preload_bits(0, bound_fuses);
    if ($test$plusargs("BOUND_DUMP")) bound_dump_words(label);
    rep_reset_and_load(label, outcome, waited);
    rep_observe_load(seen, status, result);

    // Figures of the bound
    apply_passes = status[ST_NO_SESSION] ? 0 : status[ST_APPLY_RERUN] ? 2 : 1;
    cycles       = bound_cycles;
    limit        = bound_limit(apply_passes, bound_strobes);
    rep_check(waited == cycles, $sformatf("%s: %0d cycles by the wait, %0d at the pins", label, waited, cycles));
    $display("%s: %0d cycles, bound %0d, margin %0d, %0d read strobes (%0d by the model), %0d apply passes",
             label, cycles, limit, limit - cycles, bound_strobes, outcome.words_read, apply_passes);
    $display("%s: %0d sessions, %0d passed, %0d failed, applied at %0d, FUSE_END %0d, STATUS 0x%08h", label,
             seen.passed + seen.failed, seen.passed, seen.failed, seen.applied_start, seen.fuse_end, status);
    bound_print_layout(label);
    rep_check(cycles <= limit, $sformatf("%s: autoload took %0d cycles, bound %0d", label, cycles, limit));

    // Outcome from the layout, apart from the model's check
    bound_expect(passed, failed, applied, fallback, fuse_end, list_full);
    rep_check(seen.result == int'(RES_OK) && seen.passed == passed && seen.failed == failed &&
              seen.fuse_end == fuse_end && seen.list_full == list_full && seen.fallback == fallback &&
              seen.no_session == (passed == 0) && !seen.header_error && seen.loaded && !seen.apply_rerun,
              $sformatf("%s: %s, layout gives passed=%0d failed=%0d end=%0d full=%0b fallback=%0b", label,
                        seen.describe(), passed, failed, fuse_end, list_full, fallback));
    if (passed > 0) begin
      rep_check(seen.applied_start == applied,
                $sformatf("%s: session at %0d applied, expected %0d", label, seen.applied_start, applied));
    end
  endtask

  function automatic void bound_target(string label, longint cycles, longint limit);
    $display("TARGET %s value=%0d limit=%0d %s", label, cycles, limit, cycles <= limit ? "PASS" : "FAIL");
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic bound_test_layouts();
    string  names[$];
    string  label;
    string  worst_label;
    longint cycles;
    longint limit;
    longint worst_cycles;
    longint worst_limit;
    rep_fresh_part("autoload_bound");
    names = {"small_zero", "small_full", "literal_small", "dense_small", "fallback_small", "fallback_literal",
             "fallback_dense", "none_small", "none_literal", "none_dense"};
    foreach (names[i]) begin
      label = $sformatf("autoload_bound_%s_acc%0d", names[i], REP_T_FUSE_ACC);
      void'($urandom(BOUND_SEED + i));
      bound_build(names[i]);
      bound_run(label, cycles, limit);
      bound_target(label, cycles, limit);
    end

    // Random mixes give one target, their smallest margin
    for (int i = 0; i < BOUND_MIX_LAYOUTS; i++) begin
      label = $sformatf("autoload_bound_mix%0d_acc%0d", i, REP_T_FUSE_ACC);
      void'($urandom(BOUND_SEED + 32'h100 + i));
      bound_build_mix();
      bound_run(label, cycles, limit);
      if (i == 0 || limit - cycles < worst_limit - worst_cycles) begin
        worst_label  = label;
        worst_cycles = cycles;
        worst_limit  = limit;
      end
    end
    $display("autoload bound mixes: smallest margin %0d in %s", worst_limit - worst_cycles, worst_label);
    bound_target($sformatf("autoload_bound_mix_acc%0d", REP_T_FUSE_ACC), worst_cycles, worst_limit);
  endtask

  task automatic run_bound_test(input string name, output bit known);
    known = 1'b1;
    rep_checks = 0;
    rep_errors = 0;
    case (name)
      "sr_rep_autoload_bound": bound_test_layouts();
      default:                 known = 1'b0;
    endcase
    if (known) rep_finish();
  endtask
