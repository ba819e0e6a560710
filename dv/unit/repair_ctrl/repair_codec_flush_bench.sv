// =============================================================================
// repair_codec_flush_bench.sv: encoder image ends, back-pressure and restarts
// =============================================================================

module repair_codec_flush_bench #(
    parameter int CHAIN_BITS = 108,
    parameter int TAIL_BITS  = 6,
    parameter int END_SET    = 2,
    parameter int ROUNDS     = 40
) (
    input  logic clk,
    input  logic start,
    output logic finished,
    output int   checks,
    output int   errors
);
  import zmb_repair_pkg::*;
  import repair_model_pkg::*;

  // The specification gives no cycle for o_done or o_session_done, so the
  // bench allows DONE_LIMIT cycles after the last take
  // verilog_format: off
  localparam int DONE_LIMIT   = 2;
  localparam int LINGER       = 4;
  localparam int PASS_CYCLES  = 40 * CHAIN_BITS + 400;
  localparam int END_TAKES    = 3;
  localparam int FAILED_LIMIT = 20;
  // verilog_format: on

  typedef enum int {
    RESTART_NONE,
    RESTART_BIT,
    RESTART_AFTER,
    RESTART_RESET
  } restart_e;

  // ---------------------------------------------------------------------------
  // Flow of one case
  // ---------------------------------------------------------------------------
  // Waits hold the take ready low for that many cycles of a valid offer. The
  // last three takes of a pass have their own waits, the last one first.
  class flow_plan;
    bit       session;
    bit       ready_early;
    bit       extra_bit;
    int       bit_delay;
    int       last_bit_delay;
    int       wait_end       [END_TAKES];
    int       wait_other;
    int       valid_percent;
    int       ready_percent;
    restart_e restart;
    int       restart_point;

    function new();
      session        = 1'b0;
      ready_early    = 1'b1;
      extra_bit      = 1'b0;
      bit_delay      = 0;
      last_bit_delay = 0;
      foreach (wait_end[j]) wait_end[j] = 0;
      wait_other    = 0;
      valid_percent = 100;
      ready_percent = 100;
      restart       = RESTART_NONE;
      restart_point = 0;
    endfunction

    function string describe();
      return $sformatf(
          "session %0d early %0d extra %0d bit delay %0d/%0d waits %0d,%0d,%0d other %0d valid %0d%% ready %0d%% restart %s at %0d",
          session,
          ready_early,
          extra_bit,
          bit_delay,
          last_bit_delay,
          wait_end[2],
          wait_end[1],
          wait_end[0],
          wait_other,
          valid_percent,
          ready_percent,
          restart.name(),
          restart_point
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One pass of the encoder
  // ---------------------------------------------------------------------------
  class pass_record;
    bits_q image;
    bit    session;
    int    base;
    ints_q expected_tokens;
    ints_q seen_tokens;
    bits_q expected_fuses;
    bits_q seen_fuses;
    int    bits_taken;
    int    last_take_cycle;
    int    takes_after_last_bit;
    int    last_bit_cycle;
    bit    done_seen;

    function new(input bits_q image_in, input bit session_in, input int base_in);
      image           = image_in;
      session         = session_in;
      base            = base_in;
      expected_tokens = encode(image);
      if (session) expected_fuses = session_of_tokens(expected_tokens);
      bits_taken           = 0;
      last_take_cycle      = -1;
      takes_after_last_bit = 0;
      last_bit_cycle       = -1;
      done_seen            = 1'b0;
    endfunction

    function bit all_taken();
      if (session) return seen_fuses.size() == expected_fuses.size();
      return seen_tokens.size() == expected_tokens.size();
    endfunction

    // Position of the next take counted from the end, 0 for the last
    function int from_end(input int offer_address, input bit offer_valid);
      int remaining;
      if (!session) return expected_tokens.size() - 1 - seen_tokens.size();
      remaining = expected_fuses.size() - (offer_valid ? offer_address - base : seen_fuses.size());
      if (remaining <= CRC_FUSES) return 0;
      return 1 + (remaining - CRC_FUSES - 1) / TOKEN_FUSES;
    endfunction

    function bit seen_is_prefix();
      if (session) begin
        if (seen_fuses.size() > expected_fuses.size()) return 1'b0;
        foreach (seen_fuses[i]) if (seen_fuses[i] != expected_fuses[i]) return 1'b0;
      end else begin
        if (seen_tokens.size() > expected_tokens.size()) return 1'b0;
        foreach (seen_tokens[i]) if (seen_tokens[i] != expected_tokens[i]) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  logic               rst_n = 1'b0;
  logic               enc_start = 1'b0;
  logic               enc_bit_valid = 1'b0;
  logic               enc_bit = 1'b0;
  logic               enc_bit_ready;
  logic               enc_token_valid;
  logic [TOKEN_W-1:0] enc_token;
  logic               enc_token_ready = 1'b0;
  logic               enc_done;
  logic               enc_session = 1'b0;
  logic [       31:0] enc_header = '0;
  logic [       15:0] enc_base = '0;
  logic               seg_valid;
  logic [       31:0] seg_bits;
  logic [        5:0] seg_len;
  logic [       15:0] seg_addr;
  logic               seg_ready = 1'b0;
  logic               session_done;

  zmb_repair_encoder #(
      .CHAIN_BITS(CHAIN_BITS)
  ) u_encoder (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (enc_start),
      .i_bit_valid   (enc_bit_valid),
      .i_bit         (enc_bit),
      .o_bit_ready   (enc_bit_ready),
      .o_token_valid (enc_token_valid),
      .o_token       (enc_token),
      .i_token_ready (enc_token_ready),
      .o_done        (enc_done),
      .i_session     (enc_session),
      .i_header      (enc_header),
      .i_base        (enc_base),
      .o_seg_valid   (seg_valid),
      .o_seg_bits    (seg_bits),
      .o_seg_len     (seg_len),
      .o_seg_addr    (seg_addr),
      .i_seg_ready   (seg_ready),
      .o_session_done(session_done)
  );

  function automatic string show(input ints_q tokens);
    string text;
    text = "";
    foreach (tokens[t])
    text = {text, $sformatf(" %s%0d", (tokens[t] & 1) ? "R" : "L", tokens[t] >> 1)};
    return text;
  endfunction

  function automatic string show_bits(input bits_q image);
    string text;
    text = "";
    foreach (image[i]) text = {text, image[i] ? "1" : "0"};
    return text;
  endfunction

  // Long images are shown by their last 40 bits
  function automatic string show_image(input bits_q image);
    bits_q tail;
    if (image.size() <= 40) return show_bits(image);
    tail = image[image.size()-40:image.size()-1];
    return {"...", show_bits(tail)};
  endfunction

  bit case_failed;
  int cases;
  int failed_cases;
  int run_then_one_cases;
  int literal_held_passes;
  int run_held_passes;
  int restarts_before_last_take;

  task automatic fail(input string what);
    errors++;
    case_failed = 1'b1;
    $display("ERROR at %0t: CHAIN_BITS %0d: %s", $time, CHAIN_BITS, what);
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Case run
  // ---------------------------------------------------------------------------
  // A bit or token taken in the cycle of a start belongs to the pass that the
  // start ends, and the bit is dropped with it. Segments are not taken in a
  // start cycle, because the header segment may already show the new header
  // and base. A reset ends its pass, and the start follows in the first cycle
  // after the reset.
  task automatic run_case(input bits_q first, input bits_q second, input flow_plan plan,
                          input string label);
    pass_record        current;
    int                cycle;
    int                pass_cycles;
    int                delay_count;
    int                offer_age;
    int                reset_left;
    int                linger_left;
    bit                restarted;
    bit                after_reset;
    bit                start_now;
    bit                start_next;
    bit                offer_valid;
    bit                offer_held;
    bit                take;
    bit                bit_take;
    bit                ready;
    int                offer_address;
    int                wait_cycles;
    int                from_end;
    logic       [31:0] held_bits;
    logic       [ 5:0] held_len;
    logic       [15:0] held_addr;
    int                base;

    // Later cases are skipped once the test has failed often enough
    if (failed_cases >= FAILED_LIMIT) return;

    case_failed = 1'b0;
    base        = plan.session ? $urandom_range(2000) : 0;
    current     = new(first, plan.session, base);
    cycle       = 0;
    pass_cycles = 0;
    delay_count = 0;
    offer_age   = 0;
    reset_left  = 0;
    linger_left = -1;
    restarted   = 1'b0;
    after_reset = 1'b0;
    start_next  = 1'b1;
    offer_held  = 1'b0;

    forever begin
      @(negedge clk);
      start_now  = start_next;
      start_next = 1'b0;

      // Restart points
      if (!restarted && !start_now && reset_left == 0) begin
        case (plan.restart)
          RESTART_BIT: begin
            if (current.bits_taken == plan.restart_point && delay_count >= (
                (current.bits_taken == CHAIN_BITS - 1) ? plan.last_bit_delay : plan.bit_delay))
              start_now = 1'b1;
          end
          RESTART_AFTER: begin
            if (current.last_bit_cycle >= 0 && cycle == current.last_bit_cycle + plan.restart_point)
              start_now = 1'b1;
          end
          RESTART_RESET: begin
            if (current.last_bit_cycle >= 0 && cycle == current.last_bit_cycle + plan.restart_point)
              reset_left = 2;
          end
          default: ;
        endcase
      end

      if ((start_now || reset_left == 2) && cycle > 0 && current.bits_taken == CHAIN_BITS &&
          !current.all_taken())
        restarts_before_last_take++;

      // Reset of two cycles, then a start in the first cycle after it
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
        if (reset_left == 0) start_next = 1'b1;
        restarted   = 1'b1;
        after_reset = 1'b1;
      end else begin
        rst_n = 1'b1;
      end

      // Bit offer
      enc_bit_valid = 1'b0;
      enc_bit       = 1'bx;
      if (rst_n && current.bits_taken < CHAIN_BITS && linger_left < 0 && cycle > 0) begin
        if (delay_count >= ((current.bits_taken == CHAIN_BITS - 1) ? plan.last_bit_delay :
                                plan.bit_delay) && chance(
                plan.valid_percent
            )) begin
          enc_bit_valid = 1'b1;
          enc_bit       = current.image[current.bits_taken];
        end
      end else if (rst_n && plan.extra_bit && !start_now && current.bits_taken == CHAIN_BITS) begin
        enc_bit_valid = 1'b1;
        enc_bit       = $urandom_range(1);
      end

      // Take offer
      offer_valid = rst_n && (plan.session ? seg_valid : enc_token_valid);
      offer_address = int'(seg_addr);
      from_end = current.from_end(offer_address, offer_valid);
      wait_cycles   = (from_end >= 0 && from_end < END_TAKES) ? plan.wait_end[from_end] :
          plan.wait_other;
      if (!rst_n || (start_now && (cycle == 0 || after_reset || plan.session))) ready = 1'b0;
      else if (linger_left >= 0) ready = 1'b1;
      else if (offer_valid) ready = (offer_age >= wait_cycles) && chance(plan.ready_percent);
      else ready = plan.ready_early && wait_cycles == 0;
      enc_start       = start_now;
      enc_session     = plan.session;
      enc_token_ready = !plan.session && ready;
      seg_ready       = plan.session && ready;
      if (start_now) begin
        enc_base   = 16'(base);
        enc_header = make_header(encode(cycle == 0 ? first : second).size() * TOKEN_FUSES);
      end

      // Handshakes of this cycle
      #1;
      bit_take = enc_bit_valid && enc_bit_ready;
      take     = ready && offer_valid;

      // An offer not taken stays, unchanged
      if (offer_held && rst_n && !start_now) begin
        if (plan.session) begin
          if (!seg_valid || seg_bits != held_bits || seg_len != held_len || seg_addr != held_addr)
            fail($sformatf(
                 "%s: segment at %0d withdrawn or changed while not taken", label, held_addr));
        end else if (!enc_token_valid || enc_token != held_bits[TOKEN_W-1:0]) begin
          fail($sformatf(
               "%s: token %03h withdrawn or changed while not taken", label, held_bits[TOKEN_W-1:0]
               ));
        end
      end

      // Done flags
      if (rst_n && pass_cycles > 0 && !after_reset) begin
        if (!plan.session && enc_done && (offer_valid || !current.all_taken()))
          fail($sformatf(
               "%s: done with %0d of %0d tokens taken%s",
               label,
               current.seen_tokens.size(),
               current.expected_tokens.size(),
               offer_valid ? " and a token offered" : ""
               ));
        if (plan.session && session_done && (offer_valid || !current.all_taken()))
          fail($sformatf(
               "%s: session done with %0d of %0d fuses taken%s",
               label,
               current.seen_fuses.size(),
               current.expected_fuses.size(),
               offer_valid ? " and a segment offered" : ""
               ));
        if (plan.session && enc_done && current.seen_fuses.size() + CRC_FUSES <
            current.expected_fuses.size())
          fail($sformatf("%s: done before the last token segment", label));
        if ((plan.session ? session_done : enc_done) && current.all_taken())
          current.done_seen = 1'b1;
        if (current.all_taken() && current.last_take_cycle >= 0 && !current.done_seen &&
            cycle - current.last_take_cycle > DONE_LIMIT) begin
          fail($sformatf(
               "%s: %s not raised %0d cycles after the last take",
               label,
               plan.session ? "session done" : "done",
               DONE_LIMIT
               ));
          current.done_seen = 1'b1;
        end
        if (current.done_seen && !(plan.session ? session_done : enc_done) && !start_now)
          fail($sformatf("%s: done fell before a start", label));
      end

      // Bits
      if (bit_take && !start_now) begin
        if (current.bits_taken >= CHAIN_BITS) begin
          fail($sformatf("%s: bit taken past the end of the image", label));
        end else begin
          current.bits_taken++;
          if (current.bits_taken == CHAIN_BITS) current.last_bit_cycle = cycle;
        end
        delay_count = 0;
      end else if (!enc_bit_valid) begin
        delay_count++;
      end

      // Takes
      if (take) begin
        if (current.all_taken()) begin
          fail($sformatf(
               "%s: %s taken after the last one", label, plan.session ? "segment" : "token"));
        end else if (plan.session) begin
          if (int'(seg_addr) != current.base + current.seen_fuses.size())
            fail($sformatf(
                 "%s: segment at %0d, expected %0d",
                 label,
                 seg_addr,
                 current.base + current.seen_fuses.size()
                 ));
          if (seg_len == 0 || seg_len > 32)
            fail($sformatf("%s: segment of %0d fuses", label, seg_len));
          for (int i = 0; i < seg_len && i < 32; i++) current.seen_fuses.push_back(seg_bits[i]);
        end else begin
          current.seen_tokens.push_back(int'(enc_token));
        end
        current.last_take_cycle = cycle;
        if (current.last_bit_cycle >= 0 && cycle > current.last_bit_cycle)
          current.takes_after_last_bit++;
        offer_age = 0;
      end else if (offer_valid) begin
        offer_age++;
      end
      if (linger_left >= 0 && offer_valid)
        fail($sformatf("%s: %s offered after done", label, plan.session ? "segment" : "token"));

      offer_held = offer_valid && !take && !start_now && rst_n;
      held_bits  = plan.session ? seg_bits : 32'(enc_token);
      held_len   = seg_len;
      held_addr  = seg_addr;

      @(posedge clk);
      cycle++;
      pass_cycles++;

      // Pass change at a start, the first one excepted
      if (start_now && (cycle > 1)) begin
        checks++;
        if (!current.seen_is_prefix())
          fail($sformatf("%s: stream before the restart is no prefix of the model's", label));
        current     = new(second, plan.session, base);
        restarted   = 1'b1;
        after_reset = 1'b0;
        pass_cycles = 0;
        delay_count = 0;
        offer_age   = 0;
        offer_held  = 1'b0;
        continue;
      end
      if (start_now) begin
        pass_cycles = 0;
        delay_count = 0;
        continue;
      end
      if (!rst_n) begin
        offer_held = 1'b0;
        continue;
      end

      // End of the case
      if (linger_left > 0) linger_left--;
      if (linger_left == 0) break;
      if (linger_left < 0 && current.done_seen && current.all_taken() && (restarted ||
                                                                          plan.restart ==
                                                                          RESTART_NONE))
        linger_left = LINGER;
      if (pass_cycles > PASS_CYCLES) begin
        fail($sformatf("%s: pass did not finish", label));
        break;
      end
      if (case_failed) break;
    end

    enc_bit_valid   = 1'b0;
    enc_token_ready = 1'b0;
    seg_ready       = 1'b0;
    rst_n           = 1'b1;
    checks++;
    if (plan.session) begin
      if (current.seen_fuses != current.expected_fuses)
        fail($sformatf("%s: session fuses differ from the model", label));
    end else if (current.seen_tokens != current.expected_tokens) begin
      fail($sformatf(
           "%s: tokens differ\n  expected%s\n  seen    %s",
           label,
           show(
               current.expected_tokens
           ),
           show(
               current.seen_tokens
           )
           ));
    end
    if (current.bits_taken != CHAIN_BITS)
      fail($sformatf("%s: %0d image bits taken", label, current.bits_taken));
    if (plan.restart != RESTART_NONE && !restarted) fail($sformatf("%s: no restart", label));
    cases++;
    if (run_then_one(first)) run_then_one_cases++;
    if (!plan.session && current.takes_after_last_bit == 2) begin
      if (current.seen_tokens[$] & 1) run_held_passes++;
      else literal_held_passes++;
    end
    if (case_failed) begin
      failed_cases++;
      $display("  image  %s", show_image(first));
      if (restarted) $display("  second %s", show_image(second));
      $display("  flow   %s", plan.describe());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Images
  // ---------------------------------------------------------------------------
  function automatic bits_q filled(input bit value);
    bits_q image;
    repeat (CHAIN_BITS) image.push_back(value);
    return image;
  endfunction

  function automatic bits_q random_image(input int ones_per_256);
    bits_q image;
    repeat (CHAIN_BITS) image.push_back($urandom_range(255) < ones_per_256);
    return image;
  endfunction

  // From the end: an optional 1, then zeros, then a literal of eight ones, so
  // the zeros start on a token boundary
  function automatic bits_q run_at_end(input int zeros, input bit last_one);
    bits_q image;
    image = filled(1'b0);
    if (last_one) image[CHAIN_BITS-1] = 1'b1;
    for (int i = 0; i < 8; i++) begin
      int position;
      position = CHAIN_BITS - 1 - int'(last_one) - zeros - i;
      if (position >= 0) image[position] = 1'b1;
    end
    return image;
  endfunction

  // Zeros, then a 1 that starts a literal at CHAIN_BITS - distance, then a
  // fill pattern
  function automatic bits_q literal_at_end(input int distance, input int pattern);
    bits_q image;
    image = filled(1'b0);
    for (int i = CHAIN_BITS - distance; i < CHAIN_BITS; i++) begin
      if (i < 0) continue;
      case (pattern)
        0: image[i] = 1'b0;
        1: image[i] = 1'b1;
        default: image[i] = (i % 2) == 0;
      endcase
    end
    if (CHAIN_BITS - distance >= 0) image[CHAIN_BITS-distance] = 1'b1;
    return image;
  endfunction

  // The last bit closes a run and a literal of one bit
  function automatic bit run_then_one(input bits_q image);
    ints_q tokens;
    tokens = encode(image);
    if (tokens.size() < 2 || CHAIN_BITS < 2) return 1'b0;
    return !(tokens[$] & 1) && (tokens[$-1] & 1) && image[CHAIN_BITS-1] && !image[CHAIN_BITS-2];
  endfunction

  // END_SET 0 keeps the all-zero and all-one images, 1 adds the runs around
  // RUN_MAX, and 2 adds short runs and literals that end with the image
  typedef bits_q images_q[$];

  function automatic images_q directed_ends();
    images_q images;
    images.push_back(filled(1'b0));
    images.push_back(filled(1'b1));
    if (END_SET == 0) return images;

    for (int zeros = 1; zeros <= 2 * RUN_MAX + 1; zeros++) begin
      if (zeros < RUN_MAX - 1 && !(END_SET == 2 && (zeros <= 2 || (zeros >= 7 && zeros <= 9))))
        continue;
      if (zeros > RUN_MAX + 2 && zeros != 2 * RUN_MAX + 1) continue;
      if (zeros + 1 <= CHAIN_BITS && zeros <= RUN_MAX + 2)
        images.push_back(run_at_end(zeros, 1'b1));
      if (zeros <= CHAIN_BITS) images.push_back(run_at_end(zeros, 1'b0));
    end
    if (END_SET == 1) return images;

    for (int distance = 7; distance <= 17; distance++) begin
      if ((distance > 9 && distance < 16) || distance > CHAIN_BITS) continue;
      for (int pattern = 0; pattern < 3; pattern++)
      images.push_back(literal_at_end(distance, pattern));
    end
    return images;
  endfunction

  // ---------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------
  function automatic flow_plan plain(input bit session, input bit early, input int wait_all,
                                     input int bit_delay);
    flow_plan plan;
    plan             = new();
    plan.session     = session;
    plan.ready_early = early;
    plan.wait_other  = wait_all;
    foreach (plan.wait_end[j]) plan.wait_end[j] = wait_all;
    plan.bit_delay      = bit_delay;
    plan.last_bit_delay = bit_delay;
    return plan;
  endfunction

  task automatic run_plain(input bits_q image, input string label);
    run_case(image, image, plain(1'b0, 1'b1, 0, 0), label);
    run_case(image, image, plain(1'b0, 1'b0, 0, 0), label);
    run_case(image, image, plain(1'b0, 1'b0, 2, 1), label);
    run_case(image, image, plain(1'b1, 1'b1, 0, 0), label);
    run_case(image, image, plain(1'b1, 1'b0, 2, 1), label);
  endtask

  // Every wait of 0, 1 and 3 cycles on the last three takes, with and
  // without a gap before the last bit, and an extra bit offered after it
  task automatic run_end_waits(input bits_q image, input string label);
    flow_plan plan;
    for (int session = 0; session < 2; session++) begin
      for (int code = 0; code < 27; code++) begin
        for (int gap = 0; gap < 2; gap++) begin
          plan                = plain(session[0], code % 2 == 0, 0, 0);
          plan.wait_end[0]    = (code % 3 == 2) ? 3 : code % 3;
          plan.wait_end[1]    = ((code / 3) % 3 == 2) ? 3 : (code / 3) % 3;
          plan.wait_end[2]    = ((code / 9) % 3 == 2) ? 3 : (code / 9) % 3;
          plan.last_bit_delay = 2 * gap;
          plan.extra_bit      = gap == 1;
          run_case(image, image, plan, label);
        end
      end
    end
  endtask

  // Starts while the last bits are offered, in the cycle of the last bit and
  // in each cycle after it while the final tokens wait, resets at the same
  // points, and a start in the middle of the image
  task automatic run_restarts(input bits_q image, input string label);
    flow_plan plan;
    bits_q    second;
    for (int session = 0; session < 2; session++) begin
      for (int wait_code = 0; wait_code < 2; wait_code++) begin
        for (int next = 0; next < 2; next++) begin
          second = (next == 0) ? filled(1'b0) : image;
          for (int point = -3; point <= 6; point++) begin
            plan = plain(session[0], 1'b1, 0, 0);
            foreach (plan.wait_end[j]) plan.wait_end[j] = 3 * wait_code;
            if (point <= 0) begin
              if (CHAIN_BITS - 1 + point < 0) continue;
              plan.restart       = RESTART_BIT;
              plan.restart_point = CHAIN_BITS - 1 + point;
            end else begin
              plan.restart       = RESTART_AFTER;
              plan.restart_point = point;
            end
            run_case(image, second, plan, label);
          end
          plan = plain(session[0], 1'b1, 0, 0);
          foreach (plan.wait_end[j]) plan.wait_end[j] = 3 * wait_code;
          for (int point = 1; point <= 4; point++) begin
            plan.restart       = RESTART_RESET;
            plan.restart_point = point;
            run_case(image, second, plan, label);
          end
          plan.restart       = RESTART_BIT;
          plan.restart_point = CHAIN_BITS / 2;
          run_case(image, second, plan, label);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random cases
  // ---------------------------------------------------------------------------
  function automatic bits_q shaped_image();
    bits_q image;
    case ($urandom_range(
        5
    ))
      0: image = random_image($urandom_range(256));
      1: image = run_at_end($urandom_range(CHAIN_BITS), $urandom_range(1));
      2: image = run_at_end(RUN_MAX - 2 + $urandom_range(4), $urandom_range(1));
      3: image = literal_at_end(1 + $urandom_range(17), $urandom_range(2));
      4: begin
        image = random_image($urandom_range(256));
        for (int i = CHAIN_BITS - 1 - $urandom_range(300); i < CHAIN_BITS - 1; i++)
        if (i >= 0) image[i] = 1'b0;
        image[CHAIN_BITS-1] = 1'b1;
      end
      default: image = filled($urandom_range(1));
    endcase
    return image;
  endfunction

  function automatic flow_plan random_plan();
    flow_plan plan;
    plan                = new();
    plan.session        = $urandom_range(1);
    plan.ready_early    = $urandom_range(1);
    plan.extra_bit      = $urandom_range(1);
    plan.bit_delay      = chance(70) ? 0 : $urandom_range(2);
    plan.last_bit_delay = chance(50) ? 0 : $urandom_range(3);
    foreach (plan.wait_end[j]) plan.wait_end[j] = chance(40) ? 0 : $urandom_range(4);
    plan.wait_other    = chance(60) ? 0 : $urandom_range(3);
    plan.valid_percent = chance(50) ? 100 : 40 + $urandom_range(60);
    plan.ready_percent = chance(50) ? 100 : 40 + $urandom_range(60);
    case ($urandom_range(
        5
    ))
      0: begin
        plan.restart       = RESTART_BIT;
        plan.restart_point = $urandom_range(CHAIN_BITS - 1);
      end
      1: begin
        plan.restart       = RESTART_BIT;
        plan.restart_point = CHAIN_BITS - 1 - $urandom_range(CHAIN_BITS > 3 ? 3 : CHAIN_BITS - 1);
      end
      2: begin
        plan.restart       = RESTART_AFTER;
        plan.restart_point = 1 + $urandom_range(8);
      end
      3: begin
        plan.restart       = RESTART_RESET;
        plan.restart_point = 1 + $urandom_range(6);
      end
      default: plan.restart = RESTART_NONE;
    endcase
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    bits_q   image;
    images_q directed;
    int      tail_bits;
    finished                  = 1'b0;
    checks                    = 0;
    errors                    = 0;
    cases                     = 0;
    failed_cases              = 0;
    run_then_one_cases        = 0;
    literal_held_passes       = 0;
    run_held_passes           = 0;
    restarts_before_last_take = 0;
    wait (start);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Every tail of the last bits after zeros and after ones
    tail_bits = (CHAIN_BITS < TAIL_BITS) ? CHAIN_BITS : TAIL_BITS;
    for (int prefix = 0; prefix < 2; prefix++) begin
      if (prefix == 1 && tail_bits == CHAIN_BITS) break;
      for (int tail = 0; tail < (1 << tail_bits); tail++) begin
        image = filled(prefix[0]);
        for (int i = 0; i < tail_bits; i++) image[CHAIN_BITS-tail_bits+i] = tail[i];
        run_plain(image, $sformatf("tail %0d after %0ds", tail, prefix));
      end
    end

    // Directed ends
    directed = directed_ends();
    foreach (directed[d]) begin
      string label;
      label = $sformatf("directed end %0d", d);
      run_plain(directed[d], label);
      run_end_waits(directed[d], label);
      run_restarts(directed[d], label);
    end

    // Random images, flows and restarts
    for (int round = 0; round < ROUNDS; round++) begin
      run_case(shaped_image(), shaped_image(), random_plan(), $sformatf("random %0d", round));
    end

    $display(
        "CHAIN_BITS %0d: %0d cases, %0d ending in a run and a 1, %0d restarts before the last take",
        CHAIN_BITS, cases, run_then_one_cases, restarts_before_last_take);
    $display(
        "CHAIN_BITS %0d: two tokens taken after the last bit in %0d passes with a literal last, %0d with a run last",
        CHAIN_BITS, literal_held_passes, run_held_passes);
    finished = 1'b1;
  end

endmodule
