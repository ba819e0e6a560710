// =============================================================================
// tb_repair_model_pkg.sv: reference model of the repair controller
// =============================================================================

package tb_repair_model_pkg;
  import zmb_repair_pkg::*;
  import zmb_efuse_pkg::*;
  import zmb_sn_pkg::word_t;
  import tb_sn_model_pkg::*;

  typedef bit bit_list[$];

  typedef enum int {
    LINK_SOUND,
    LINK_STUCK_0,
    LINK_STUCK_1,
    LINK_FLIP
  } link_fault_e;

  localparam int SESSION_OVERHEAD = SESSION_HEADER_W + SESSION_CRC_W;
  localparam int WORD_FUSES       = FUSE_WORD_W;

  function automatic string result_name(int code);
    result_e result;
    if (code < 0 || code > int'(RES_IMAGE_CHANGED)) return $sformatf("code_%0d", code);
    result = result_e'(code);
    return result.name();
  endfunction

  // ===========================================================================
  // Session code
  // ===========================================================================
  class repair_codec;
    int chain_bits;

    function new(int chain_bits);
      this.chain_bits = chain_bits;
    endfunction

    // Payload tokens
    function bit_list encode(bit_list image);
      bit_list payload;
      int      position;
      position = 0;
      while (position < chain_bits) begin
        if (image[position] == 1'b0) begin
          int run;
          run = 0;
          while (position + run < chain_bits && image[position+run] == 1'b0 && run < RUN_MAX) run++;
          payload.push_back(TOKEN_RUN);
          for (int i = 0; i < TOKEN_VALUE_W; i++) payload.push_back(bit'((run - 1) >> i));
          position += run;
        end else begin
          payload.push_back(TOKEN_LITERAL);
          for (int i = 0; i < TOKEN_VALUE_W; i++) begin
            payload.push_back(position + i < chain_bits ? image[position+i] : 1'b0);
          end
          position += TOKEN_VALUE_W;
        end
      end
      return payload;
    endfunction

    // Empty image on a decode error
    function bit decode(bit_list payload, output bit_list image);
      int token_count;
      image = {};
      if (payload.size() % TOKEN_W != 0) return 1'b0;
      token_count = payload.size() / TOKEN_W;
      for (int t = 0; t < token_count; t++) begin
        int value;
        value = 0;
        for (int i = 0; i < TOKEN_VALUE_W; i++) value |= int'(payload[t*TOKEN_W+1+i]) << i;
        if (image.size() >= chain_bits) begin
          image = {};
          return 1'b0;
        end
        if (payload[t*TOKEN_W] == TOKEN_RUN) begin
          if (image.size() + value + 1 > chain_bits) begin
            image = {};
            return 1'b0;
          end
          for (int i = 0; i <= value; i++) image.push_back(1'b0);
        end else begin
          for (int i = 0; i < TOKEN_VALUE_W && image.size() < chain_bits; i++) begin
            image.push_back(bit'(value >> i));
          end
        end
      end
      if (image.size() != chain_bits) begin
        image = {};
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit_list header(int length);
      logic [23:0] fields;
      logic [31:0] word;
      bit_list     bits;
      fields = {length[15:0], SESSION_MARKER};
      word   = {session_check(fields), fields};
      for (int i = 0; i < SESSION_HEADER_W; i++) bits.push_back(word[i]);
      return bits;
    endfunction

    function logic [15:0] crc_of(bit_list bits);
      logic [15:0] crc;
      crc = SESSION_CRC_INIT;
      foreach (bits[i]) crc = crc16_step(crc, bits[i]);
      return crc;
    endfunction

    // Every fuse of one session, from its header to its CRC
    function bit_list session(bit_list image);
      bit_list     bits;
      bit_list     payload;
      logic [15:0] crc;
      payload = encode(image);
      bits    = header(payload.size());
      foreach (payload[i]) bits.push_back(payload[i]);
      crc = crc_of(bits);
      for (int i = SESSION_CRC_W - 1; i >= 0; i--) bits.push_back(crc[i]);
      return bits;
    endfunction

    function int session_fuses(bit_list image);
      bit_list payload;
      payload = encode(image);
      return SESSION_OVERHEAD + payload.size();
    endfunction

    // Folded in the order in which the bits leave the tail
    function logic [15:0] signature(bit_list image);
      return crc_of(image);
    endfunction

    function bit is_zero(bit_list image);
      foreach (image[i]) if (image[i]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Fuse array with per-fuse faults
  // ===========================================================================
  // Fault behaviour follows the macro model. A flaky fuse reads as the value
  // the caller supplies, so a prediction can be made for every way its reads
  // may fall.
  class fuse_array;
    int          fuse_bits;
    bit          preloaded[];
    int          pulses   [];
    fuse_fault_e fault    [];
    int          fault_n  [];

    function new(int fuse_bits);
      this.fuse_bits = fuse_bits;
      preloaded      = new[fuse_bits];
      pulses         = new[fuse_bits];
      fault          = new[fuse_bits];
      fault_n        = new[fuse_bits];
      clear();
    endfunction

    function void clear();
      foreach (preloaded[i]) begin
        preloaded[i] = 1'b0;
        pulses[i]    = 0;
        fault[i]     = NO_FAULT;
        fault_n[i]   = 0;
      end
    endfunction

    function fuse_array copy();
      fuse_array other;
      other           = new(fuse_bits);
      other.preloaded = preloaded;
      other.pulses    = pulses;
      other.fault     = fault;
      other.fault_n   = fault_n;
      return other;
    endfunction

    function void inject(int fuse, fuse_fault_e kind, int n);
      fault[fuse]   = kind;
      fault_n[fuse] = n;
    endfunction

    function void pulse(int fuse);
      pulses[fuse]++;
    endfunction

    function int needed(int fuse);
      return fault_n[fuse] < 1 ? 1 : fault_n[fuse];
    endfunction

    function bit read(int fuse, bit margin, bit flaky_value);
      bit blown;
      if (fuse >= fuse_bits) return 1'b0;
      blown = preloaded[fuse] || pulses[fuse] >= 1;
      case (fault[fuse])
        PRE_BLOWN:   return 1'b1;
        UNBLOWABLE:  return 1'b0;
        WEAK:        return preloaded[fuse] || pulses[fuse] >= needed(fuse);
        MARGIN_WEAK: return margin ? preloaded[fuse] || pulses[fuse] >= needed(fuse) : blown;
        FLAKY: begin
          if (fault_n[fuse] > 0 && pulses[fuse] >= fault_n[fuse]) return 1'b1;
          return margin ? 1'b0 : flaky_value;
        end
        default:     return blown;
      endcase
    endfunction

    function bit is_flaky(int fuse);
      if (fuse >= fuse_bits || fault[fuse] != FLAKY) return 1'b0;
      return !(fault_n[fuse] > 0 && pulses[fuse] >= fault_n[fuse]);
    endfunction

    function logic [31:0] read_word(int word, bit margin, bit flaky_value);
      logic [31:0] data;
      for (int i = 0; i < WORD_FUSES; i++) data[i] = read(word * WORD_FUSES + i, margin, flaky_value);
      return data;
    endfunction

    // Normal reads with every flaky fuse at the value given
    function bit_list snapshot(bit flaky_value);
      bit_list bits;
      for (int f = 0; f < fuse_bits; f++) bits.push_back(read(f, 1'b0, flaky_value));
      return bits;
    endfunction

  endclass

  // ===========================================================================
  // Outcome of an autoload or LOAD
  // ===========================================================================
  class load_outcome;
    int      result;
    bit      repair_error;
    bit      no_session;
    bit      fallback;
    bit      header_error;
    bit      apply_rerun;
    bit      list_full;
    bit      loaded;
    int      passed;
    int      failed;
    int      applied_start;
    int      fuse_end;
    int      apply_passes;
    int      words_read;
    bit_list image;

    function string describe();
      return {$sformatf("%s error=%0b no_session=%0b fallback=%0b header_error=%0b rerun=%0b",
                        result_name(result), repair_error, no_session, fallback, header_error,
                        apply_rerun),
              $sformatf(" full=%0b loaded=%0b passed=%0d failed=%0d start=%0d end=%0d", list_full, loaded,
                        passed, failed, applied_start, fuse_end)};
    endfunction

    function bit same(load_outcome other);
      if (result != other.result || repair_error != other.repair_error) return 1'b0;
      if (no_session != other.no_session || fallback != other.fallback) return 1'b0;
      if (header_error != other.header_error || apply_rerun != other.apply_rerun) return 1'b0;
      if (list_full != other.list_full || loaded != other.loaded) return 1'b0;
      if (passed != other.passed || failed != other.failed || fuse_end != other.fuse_end) return 1'b0;
      if (image.size() != other.image.size()) return 1'b0;
      foreach (image[i]) if (image[i] != other.image[i]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Outcome of a PROGRAM
  // ===========================================================================
  class program_outcome;
    int      result;
    int      fail_addr;
    int      fuse_end;
    int      start;
    int      pulses;
    int      words_read;
    int      pulsed[$];
    bit_list session;
    int      rotations;
    bit      by_signature;

    function string describe();
      return $sformatf("%s%s fail_addr=%0d start=%0d end=%0d pulses=%0d fuses=%0d", result_name(result),
                       by_signature ? " by signature" : "", fail_addr, start, fuse_end, pulses, session.size());
    endfunction
  endclass

  // ===========================================================================
  // Controller state and commands
  // ===========================================================================
  class repair_model;
    int          chain_bits;
    int          fuse_bits;
    int          n_srams;
    int          repair_bits;
    repair_codec codec;
    fuse_array   fuses;

    // Controller state
    bit          loaded;
    bit          dropped;
    bit          chain_held;
    bit          key_ok;
    int          fuse_end;
    int          max_pulses;
    int          fail_addr;

    // Chain stages, image order
    bit_list shift_stage;
    bit_list update_stage;

    function new(int n_srams, int repair_bits, int fuse_bits);
      this.n_srams     = n_srams;
      this.repair_bits = repair_bits;
      this.chain_bits  = n_srams * repair_bits;
      this.fuse_bits   = fuse_bits;
      codec            = new(chain_bits);
      fuses            = new(fuse_bits);
      block_reset();
    endfunction

    function bit_list zero_image();
      bit_list image;
      for (int i = 0; i < chain_bits; i++) image.push_back(1'b0);
      return image;
    endfunction

    function void block_reset();
      loaded         = 1'b0;
      dropped        = 1'b0;
      chain_held     = 1'b0;
      key_ok         = 1'b0;
      fuse_end       = 0;
      max_pulses     = int'(MAX_PULSES_RESET);
      fail_addr      = 0;
      shift_stage    = zero_image();
      update_stage   = zero_image();
    endfunction

    // -------------------------------------------------------------------------
    // List walk
    // -------------------------------------------------------------------------
    // Decodes the session at start from one set of reads. Returns the image
    // when header, CRC and payload all pass.
    function bit session_ok(bit_list bits, int start, output bit_list image, output int length);
      logic [31:0] head;
      bit_list     payload;
      bit_list     whole;
      image  = {};
      length = 0;
      if (fuse_bits - start < SESSION_HEADER_W) return 1'b0;
      for (int i = 0; i < SESSION_HEADER_W; i++) head[i] = bits[start+i];
      if (head[7:0] != SESSION_MARKER || head[31:24] != session_check(head[23:0])) return 1'b0;
      length = int'(head[23:8]);
      if (start + SESSION_OVERHEAD + length > fuse_bits) return 1'b0;
      for (int i = 0; i < SESSION_OVERHEAD + length; i++) whole.push_back(bits[start+i]);
      if (codec.crc_of(whole) != 16'h0000) return 1'b0;
      for (int i = 0; i < length; i++) payload.push_back(bits[start+SESSION_HEADER_W+i]);
      return codec.decode(payload, image);
    endfunction

    function bit header_passes(bit_list bits, int start, output int length);
      logic [31:0] head;
      for (int i = 0; i < SESSION_HEADER_W; i++) head[i] = bits[start+i];
      length = int'(head[23:8]);
      if (head[7:0] != SESSION_MARKER || head[31:24] != session_check(head[23:0])) return 1'b0;
      return start + SESSION_OVERHEAD + length <= fuse_bits;
    endfunction

    function bit header_zero(bit_list bits, int start);
      for (int i = 0; i < SESSION_HEADER_W; i++) if (bits[start+i]) return 1'b0;
      return 1'b1;
    endfunction

    function int words_between(int first_fuse, int end_fuse);
      if (end_fuse <= first_fuse) return 0;
      return (end_fuse - 1) / WORD_FUSES - first_fuse / WORD_FUSES + 1;
    endfunction

    // The check pass reads check_bits, the apply passes apply_bits and
    // rerun_bits. A fuse that reads alike every time gives the same three.
    function load_outcome load(bit_list check_bits, bit_list apply_bits, bit_list rerun_bits);
      load_outcome outcome;
      int          start;
      int          length;
      int          last_start;
      bit_list     image;
      bit          failed_after;
      outcome              = new();
      outcome.result       = int'(RES_OK);
      outcome.image        = zero_image();
      outcome.applied_start = 0;
      last_start           = -1;
      failed_after         = 1'b0;
      start                = 0;

      // Check pass
      forever begin
        if (fuse_bits - start < SESSION_HEADER_W) begin
          outcome.list_full = 1'b1;
          outcome.loaded    = 1'b1;
          break;
        end
        if (header_zero(check_bits, start)) begin
          outcome.loaded = 1'b1;
          break;
        end
        // A failing header is a failed session that also ends the list
        if (!header_passes(check_bits, start, length)) begin
          outcome.header_error = 1'b1;
          outcome.failed++;
          failed_after = 1'b1;
          break;
        end
        if (session_ok(check_bits, start, image, length)) begin
          outcome.passed++;
          last_start   = start;
          failed_after = 1'b0;
        end else begin
          outcome.failed++;
          failed_after = 1'b1;
        end
        start += SESSION_OVERHEAD + length;
      end
      outcome.fuse_end   = start;
      outcome.words_read = words_between(0, outcome.list_full ? fuse_bits : start + SESSION_HEADER_W);

      // Apply pass, with one rerun
      if (last_start < 0) begin
        outcome.no_session = 1'b1;
        return outcome;
      end
      outcome.fallback      = failed_after;
      outcome.applied_start = last_start;
      outcome.apply_passes  = 1;
      if (session_ok(apply_bits, last_start, image, length)) begin
        outcome.image = image;
      end else begin
        outcome.apply_rerun  = 1'b1;
        outcome.apply_passes = 2;
        if (session_ok(rerun_bits, last_start, image, length)) begin
          outcome.image = image;
        end else begin
          outcome.result       = int'(RES_APPLY_FAILED);
          outcome.repair_error = 1'b1;
        end
      end
      void'(header_passes(check_bits, last_start, length));
      outcome.words_read += outcome.apply_passes *
          words_between(last_start, last_start + SESSION_OVERHEAD + length);
      return outcome;
    endfunction

    // Every outcome the fuse array can give: each flaky fuse may read either
    // way in each pass. Flaky fuses are few, so all reads are enumerated by
    // giving them one value per pass.
    function void load_outcomes(ref load_outcome outcomes[$]);
      bit_list     reads[2];
      load_outcome outcome;
      bit          have_flaky;
      outcomes   = {};
      have_flaky = 1'b0;
      for (int f = 0; f < fuse_bits; f++) if (fuses.is_flaky(f)) have_flaky = 1'b1;
      reads[0] = fuses.snapshot(1'b0);
      reads[1] = fuses.snapshot(1'b1);
      for (int combo = 0; combo < (have_flaky ? 8 : 1); combo++) begin
        bit duplicate;
        outcome   = load(reads[combo&1], reads[(combo>>1)&1], reads[(combo>>2)&1]);
        duplicate = 1'b0;
        foreach (outcomes[i]) if (outcomes[i].same(outcome)) duplicate = 1'b1;
        if (!duplicate) outcomes.push_back(outcome);
      end
    endfunction

    // State after an autoload or LOAD that ended as given. DROPPED is
    // cleared at the LOAD's start, so strobes dropped during it still count.
    function void apply_load(load_outcome outcome);
      loaded         = outcome.loaded;
      fuse_end       = outcome.fuse_end;
      shift_stage    = outcome.image;
      update_stage   = outcome.image;
    endfunction

    // -------------------------------------------------------------------------
    // PROGRAM
    // -------------------------------------------------------------------------
    // Refusal before any pulse, or RES_NONE when the program may start
    function int program_refusal();
      bit_list image;
      if (chain_held) return int'(RES_REFUSED_CHAIN_HELD);
      if (!key_ok) return int'(RES_REFUSED_KEY);
      if (!loaded) return int'(RES_REFUSED_NOT_LOADED);
      if (dropped) return int'(RES_REFUSED_DROPPED);
      image = update_stage;
      if (codec.is_zero(image)) return int'(RES_REFUSED_EMPTY);
      if (codec.session_fuses(image) > fuse_bits - fuse_end) return int'(RES_REFUSED_NO_ROOM);
      return int'(RES_NONE);
    endfunction

    // Runs the program and verify passes on the fuse array
    function program_outcome run_program();
      program_outcome outcome;
      int             limit;
      outcome           = new();
      outcome.start     = fuse_end;
      outcome.fuse_end  = fuse_end;
      outcome.fail_addr = fail_addr;
      outcome.result    = program_refusal();
      key_ok            = 1'b0;
      if (link_kind != LINK_SOUND) return run_program_link_fault(outcome);
      if (outcome.result != int'(RES_NONE)) return outcome;

      outcome.session = codec.session(update_stage);
      outcome.result  = int'(RES_OK);
      limit           = max_pulses == 0 ? 1 : max_pulses;

      // Program pass
      foreach (outcome.session[i]) begin
        if (outcome.session[i]) begin
          fuses.pulse(fuse_end + i);
          outcome.pulsed.push_back(fuse_end + i);
        end
      end

      // Verify pass at margin, in address order
      foreach (outcome.session[i]) begin
        int fuse;
        int given;
        fuse  = fuse_end + i;
        given = outcome.session[i] ? 1 : 0;
        if (outcome.session[i]) begin
          while (!fuses.read(fuse, 1'b1, 1'b0) && given < limit) begin
            fuses.pulse(fuse);
            outcome.pulsed.push_back(fuse);
            given++;
          end
          if (!fuses.read(fuse, 1'b1, 1'b0)) begin
            outcome.result    = int'(RES_FUSE_NOT_BLOWN);
            outcome.fail_addr = fuse;
            break;
          end
        end else if (fuses.read(fuse, 1'b1, 1'b0)) begin
          outcome.result    = int'(RES_FUSE_UNEXPECTED);
          outcome.fail_addr = fuse;
          break;
        end
      end

      outcome.pulses     = outcome.pulsed.size();
      outcome.words_read = words_between(fuse_end, fuse_end + outcome.session.size());
      outcome.fuse_end   = fuse_end + outcome.session.size();
      fuse_end           = outcome.fuse_end;
      fail_addr          = outcome.fail_addr;
      return outcome;
    endfunction

    // Outcome of a PROGRAM written now, leaving the state as it is
    function program_outcome preview_program();
      program_outcome outcome;
      fuse_array      saved;
      bit             saved_key;
      int             saved_end;
      int             saved_fail;
      saved      = fuses.copy();
      saved_key  = key_ok;
      saved_end  = fuse_end;
      saved_fail = fail_addr;
      outcome    = run_program();
      fuses      = saved;
      key_ok     = saved_key;
      fuse_end   = saved_end;
      fail_addr  = saved_fail;
      return outcome;
    endfunction

    // -------------------------------------------------------------------------
    // PROGRAM with a faulty chain link
    // -------------------------------------------------------------------------
    // The link from repair register link_index into the one below it is stuck
    // or inverts from rotation link_rotation on (1 size, 2 program, 3 verify).
    link_fault_e link_kind     = LINK_SOUND;
    int          link_index    = 1;
    int          link_rotation = 2;

    function void set_link_fault(link_fault_e kind, int index = 1, int rotation = 2);
      link_kind     = kind;
      link_index    = index;
      link_rotation = rotation;
    endfunction

    // One rotation with the tail fed back to the head. Returns the bits in
    // the order in which they leave the tail.
    function bit_list rotate(ref bit_list chain, input bit faulty);
      bit_list tail;
      int      boundary;
      boundary = link_index * repair_bits;
      for (int k = 0; k < chain_bits; k++) begin
        bit out;
        bit crossing;
        crossing = chain[boundary];
        if (faulty) begin
          case (link_kind)
            LINK_STUCK_0: crossing = 1'b0;
            LINK_STUCK_1: crossing = 1'b1;
            LINK_FLIP:    crossing = !crossing;
            default:      ;
          endcase
        end
        out = chain.pop_front();
        if (boundary > 0 && boundary < chain_bits) chain[boundary-1] = crossing;
        chain.push_back(out);
        tail.push_back(out);
      end
      return tail;
    endfunction

    function void rotation_images(output bit_list images[3]);
      bit_list chain;
      chain = update_stage;
      for (int r = 0; r < 3; r++) begin
        images[r] = rotate(chain, link_kind != LINK_SOUND && r + 1 >= link_rotation);
      end
    endfunction

    // Fuses of one pass from the session start: the header of the size pass,
    // then the pass's own tokens and CRC. The stream stops at a token that
    // would start at or past the sized payload end, at a CRC that would start
    // before it, or at a CRC on time whose rotation gave another signature
    // than sized_signature. stop is that offset, -1 for a whole session, and
    // by_signature tells the last case from the others.
    function bit_list pass_stream(bit_list image, int length, logic [15:0] sized_signature, output int stop,
                                  output bit by_signature);
      bit_list     bits;
      bit_list     payload;
      logic [15:0] crc;
      payload      = codec.encode(image);
      bits         = codec.header(length);
      stop         = -1;
      by_signature = 1'b0;
      for (int first = 0; first < payload.size(); first += TOKEN_W) begin
        if (first >= length) begin
          stop = SESSION_HEADER_W + first;
          return bits;
        end
        for (int i = 0; i < TOKEN_W; i++) bits.push_back(payload[first+i]);
      end
      if (payload.size() < length) begin
        stop = SESSION_HEADER_W + payload.size();
        return bits;
      end
      if (codec.signature(image) != sized_signature) begin
        stop         = SESSION_HEADER_W + length;
        by_signature = 1'b1;
        return bits;
      end
      crc = codec.crc_of(bits);
      for (int i = SESSION_CRC_W - 1; i >= 0; i--) bits.push_back(crc[i]);
      return bits;
    endfunction

    // Program and verify passes on the images that the faulty chain gives.
    // Called by run_program after the refusals that come before the capture.
    function program_outcome run_program_link_fault(program_outcome outcome);
      bit_list     images[3];
      bit_list     sized;
      bit_list     stream;
      logic [15:0] sized_signature;
      int          length;
      int          stop;
      bit          by_signature;
      int          limit;
      if (!(outcome.result inside {int'(RES_NONE), int'(RES_REFUSED_EMPTY), int'(RES_REFUSED_NO_ROOM)})) begin
        return outcome;
      end

      // Size pass
      rotation_images(images);
      outcome.rotations = 1;
      sized             = codec.session(images[0]);
      length            = sized.size() - SESSION_OVERHEAD;
      if (codec.is_zero(images[0])) outcome.result = int'(RES_REFUSED_EMPTY);
      else if (sized.size() > fuse_bits - fuse_end) outcome.result = int'(RES_REFUSED_NO_ROOM);
      else outcome.result = int'(RES_OK);
      if (outcome.result != int'(RES_OK)) return outcome;
      outcome.session = sized;
      sized_signature = codec.signature(images[0]);
      limit           = max_pulses == 0 ? 1 : max_pulses;

      // Program pass
      outcome.rotations = 2;
      stream            = pass_stream(images[1], length, sized_signature, stop, by_signature);
      foreach (stream[i]) begin
        if (stream[i]) begin
          fuses.pulse(fuse_end + i);
          outcome.pulsed.push_back(fuse_end + i);
        end
      end
      if (stop >= 0) begin
        outcome.result       = int'(RES_IMAGE_CHANGED);
        outcome.fail_addr    = fuse_end + stop;
        outcome.by_signature = by_signature;
      end else begin

        // Verify pass, at most MAX_PULSES - 1 further pulses on any fuse
        outcome.rotations = 3;
        stream            = pass_stream(images[2], length, sized_signature, stop, by_signature);
        foreach (stream[i]) begin
          int fuse;
          int given;
          fuse  = fuse_end + i;
          given = 0;
          if (stream[i]) begin
            while (!fuses.read(fuse, 1'b1, 1'b0) && given < limit - 1) begin
              fuses.pulse(fuse);
              outcome.pulsed.push_back(fuse);
              given++;
            end
            if (!fuses.read(fuse, 1'b1, 1'b0)) begin
              outcome.result    = int'(RES_FUSE_NOT_BLOWN);
              outcome.fail_addr = fuse;
              break;
            end
          end else if (fuses.read(fuse, 1'b1, 1'b0)) begin
            outcome.result    = int'(RES_FUSE_UNEXPECTED);
            outcome.fail_addr = fuse;
            break;
          end
        end
        if (outcome.result == int'(RES_OK) && stop >= 0) begin
          outcome.result       = int'(RES_IMAGE_CHANGED);
          outcome.fail_addr    = fuse_end + stop;
          outcome.by_signature = by_signature;
        end
        if (outcome.result == int'(RES_OK)) outcome.session = stream;
      end

      outcome.pulses     = outcome.pulsed.size();
      outcome.words_read = words_between(fuse_end, fuse_end + outcome.session.size());
      outcome.fuse_end   = fuse_end + outcome.session.size();
      fuse_end           = outcome.fuse_end;
      fail_addr          = outcome.fail_addr;
      return outcome;
    endfunction

    // -------------------------------------------------------------------------
    // READ_FUSE
    // -------------------------------------------------------------------------
    function int last_word();
      return (fuse_bits - 1) / WORD_FUSES;
    endfunction

    // -------------------------------------------------------------------------
    // Chain through the repair chain node
    // -------------------------------------------------------------------------
    // Returns the tail that the node reads back. A strobe without access is
    // dropped.
    function bit node_shift(bit head);
      bit tail;
      if (!chain_held) begin
        dropped = 1'b1;
        return 1'b0;
      end
      tail = shift_stage.pop_front();
      shift_stage.push_back(head);
      return tail;
    endfunction

    function void node_update();
      if (!chain_held) dropped = 1'b1;
      else update_stage = shift_stage;
    endfunction

    function void node_capture();
      if (!chain_held) dropped = 1'b1;
      else shift_stage = update_stage;
    endfunction

    // -------------------------------------------------------------------------
    // Time bounds
    // -------------------------------------------------------------------------
    function longint load_bound(int apply_passes, int words_read, int t_fuse_acc);
      return (105 * (longint'(chain_bits) * apply_passes + longint'(words_read) * (t_fuse_acc + 1)) + 99) / 100 + 64;
    endfunction

    function longint program_bound(int pulses, int pulse_width, int recovery, int prog_setup,
                                   int words_read, int t_fuse_acc);
      longint work;
      work = longint'(pulses) * (pulse_width + recovery) + prog_setup + 3 * longint'(chain_bits) +
          longint'(words_read) * (t_fuse_acc + 1);
      return (105 * work + 99) / 100 + 64;
    endfunction
  endclass

  // ===========================================================================
  // Controller behind the register node
  // ===========================================================================
  // Plugs the repair model into the network model. Outcomes come from the
  // repair model, and the cycles in which they show come from the pins: a
  // load ends when o_repair_valid rises, and a PROGRAM, READ_FUSE or refused
  // command ends when the tester reads BUSY low and says so with idle_seen.
  // Until then the registers that the end changes are unknown.
  class repair_instrument extends sn_instrument;
    repair_model    model;

    // Command in progress; code 0 is the autoload
    bit             running;
    int             code;
    longint         age;
    longint         certain;
    bit             by_valid;
    bit             valid_low_seen;
    int             end_result;
    int             settle;
    bit             in_reset;
    bit             sync_wanted;
    load_outcome    outcomes[$];
    program_outcome planned;

    // Knowledge
    bit             lost;
    bit             keep_lost;
    int             untimed_writes;
    bit             load_known;
    bit             fuse_data_known;

    // Registers
    logic    [31:0] command;
    int             result;
    int             result_command;
    bit             cmd_refused;
    bit             valid_seen;
    load_outcome    last_load;
    logic    [31:0] fuse_data;
    int             read_word;
    bit             read_margin;

    function new(repair_model model);
      super.new();
      this.model = model;
      keep_lost  = 1'b0;
      reset(1'b1);
    endfunction

    virtual function void reset(bit block);
      super.reset(block);
      if (!block || model == null) return;
      model.block_reset();
      in_reset        = 1'b1;
      running         = 1'b0;
      sync_wanted     = 1'b0;
      settle          = 0;
      lost            = keep_lost;
      load_known      = 1'b1;
      fuse_data_known = 1'b1;
      command         = '0;
      result          = int'(RES_NONE);
      result_command  = 0;
      cmd_refused     = 1'b0;
      valid_seen      = 1'b0;
      last_load       = new();
      fuse_data       = '0;
    endfunction

    // Nothing is predicted until the next block reset, or with keep until
    // follow is called
    function void forget(bit keep = 1'b0);
      lost      = 1'b1;
      keep_lost = keep;
    endfunction

    function void follow();
      keep_lost = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Commands
    // -------------------------------------------------------------------------
    function bit is_load();
      return running && (code == int'(CMD_NONE) || code == int'(CMD_LOAD)) && by_valid;
    endfunction

    // A load runs for sure while repair valid is low. The other commands run
    // for sure only for the cycles that their work takes at one bit a cycle.
    function bit surely_running();
      if (!running) return 1'b0;
      if (by_valid) return age < 2 || (valid_low_seen && !valid_now);
      return age < certain;
    endfunction

    function void start(int command_code, int outcome, longint cycles, bit ends_by_valid);
      running        = 1'b1;
      code           = command_code;
      age            = 0;
      certain        = cycles;
      by_valid       = ends_by_valid;
      valid_low_seen = command_code == int'(CMD_NONE);
      end_result     = outcome;
      sync_wanted    = ends_by_valid || command_code == int'(CMD_PROGRAM) ||
          command_code == int'(CMD_READ_FUSE) && outcome == int'(RES_OK);
    endfunction

    function void command_write(word_t data);
      command_t written;
      written = data;
      if (lost) return;
      if (running) begin
        if (!surely_running()) begin
          lost = 1'b1;
          untimed_writes++;
          return;
        end
        cmd_refused = 1'b1;
        if (written.code == CMD_PROGRAM) model.key_ok = 1'b0;
        return;
      end
      command     = data & 32'hFFFF_001F;
      cmd_refused = 1'b0;
      case (written.code)
        CMD_CHAIN_ACCESS, CMD_CHAIN_RELEASE: begin
          access_written = written.code == CMD_CHAIN_ACCESS;
          result         = int'(RES_OK);
          result_command = int'(written.code);
        end
        CMD_LOAD: begin
          if (access_taken) start(int'(CMD_LOAD), int'(RES_REFUSED_CHAIN_HELD), 0, 1'b0);
          else begin
            start(int'(CMD_LOAD), int'(RES_OK), 0, 1'b1);
            model.dropped = 1'b0;
          end
        end
        CMD_PROGRAM: start(int'(CMD_PROGRAM), int'(RES_NONE), 0, 1'b0);
        CMD_READ_FUSE: begin
          read_word   = int'(written.word);
          read_margin = written.margin;
          if (read_word > model.last_word()) start(int'(CMD_READ_FUSE), int'(RES_REFUSED_ADDRESS), 0, 1'b0);
          else start(int'(CMD_READ_FUSE), int'(RES_OK), 0, 1'b0);
        end
        default: start(int'(written.code), int'(RES_REFUSED_UNKNOWN), 0, 1'b0);
      endcase
    endfunction

    // Called with the fuse array in step with the macro, in the cycle in
    // which a command was accepted or the autoload started
    function void prepare();
      sync_wanted = 1'b0;
      if (!running) return;
      if (by_valid) begin
        model.load_outcomes(outcomes);
      end else if (code == int'(CMD_PROGRAM)) begin
        fuse_array saved;
        saved         = model.fuses.copy();
        planned       = model.run_program();
        model.fuses   = saved;
        end_result    = planned.result;
        if (!(planned.result inside {RES_REFUSED_CHAIN_HELD, RES_REFUSED_KEY, RES_REFUSED_NOT_LOADED,
                                     RES_REFUSED_DROPPED})) begin
          model.shift_stage = model.update_stage;
          if (planned.result inside {RES_REFUSED_EMPTY, RES_REFUSED_NO_ROOM}) certain = model.chain_bits;
          else if (planned.rotations > 0) certain = planned.rotations * model.chain_bits;
          else certain = 3 * model.chain_bits;
        end
      end else if (code == int'(CMD_READ_FUSE)) begin
        fuse_data_known = 1'b1;
        for (int i = 0; i < WORD_FUSES; i++) begin
          if (model.fuses.is_flaky(read_word * WORD_FUSES + i)) fuse_data_known = 1'b0;
        end
        fuse_data = model.fuses.read_word(read_word, read_margin, 1'b0);
      end
    endfunction

    function void apply_load(load_outcome outcome);
      last_load  = outcome;
      load_known = 1'b1;
      result     = outcome.result;
      model.apply_load(outcome);
    endfunction

    function void end_command();
      running        = 1'b0;
      settle         = 2;
      result_command = code;
      if (by_valid) begin
        valid_seen = 1'b1;
        if (outcomes.size() == 1) begin
          apply_load(outcomes[0]);
        end else begin
          load_known = 1'b0;
          result     = int'(RES_NONE);
        end
      end else begin
        result = end_result;
      end
    endfunction

    // The tester read BUSY low
    function void idle_seen();
      if (running && !by_valid) end_command();
    endfunction

    // The test matched the load that ended with one the model allows
    function void adopt_load(load_outcome outcome);
      if (running || lost) return;
      apply_load(outcome);
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    virtual function void write(logic [7:0] offset, word_t data);
      case (offset)
        REG_COMMAND: command_write(data);
        REG_KEY:     model.key_ok = data == PROGRAM_KEY;
        default: begin
          super.write(offset, data);
          if (offset == REG_MAX_PULSES) model.max_pulses = int'(data[3:0]);
        end
      endcase
    endfunction

    function word_t status(output word_t known);
      word_t value;
      bit    load_bits;
      value     = '0;
      known     = '1;
      load_bits = load_known && !is_load();
      value[ST_BUSY]         = running;
      value[ST_REPAIR_VALID] = valid_seen && !is_load();
      value[ST_REPAIR_ERROR] = last_load.repair_error;
      value[ST_CHAIN_ACCESS] = model.chain_held;
      value[ST_DROPPED]      = model.dropped;
      value[ST_NO_SESSION]   = last_load.no_session;
      value[ST_FALLBACK]     = last_load.fallback;
      value[ST_HEADER_ERROR] = last_load.header_error;
      value[ST_APPLY_RERUN]  = last_load.apply_rerun;
      value[ST_CMD_REFUSED]  = cmd_refused;
      value[ST_LIST_FULL]    = last_load.list_full;
      value[ST_LOADED]       = model.loaded;
      value[ST_COMMAND_MSB:ST_COMMAND_LSB] = command[CMD_W-1:0];
      if (running && !surely_running()) begin
        known[ST_BUSY] = 1'b0;
        known[ST_REPAIR_VALID] = 1'b0;
      end
      if (is_load() && age < 2) known[ST_REPAIR_VALID] = 1'b0;
      if (!load_bits) begin
        known[ST_REPAIR_ERROR] = 1'b0;
        known[ST_NO_SESSION]   = 1'b0;
        known[ST_FALLBACK]     = 1'b0;
        known[ST_HEADER_ERROR] = 1'b0;
        known[ST_APPLY_RERUN]  = 1'b0;
        known[ST_LIST_FULL]    = 1'b0;
        known[ST_LOADED]       = 1'b0;
      end
      return value;
    endfunction

    // Reads of the controller's own registers and how many were predicted
    int             reads;
    int             reads_known;
    int             reads_part;

    function void count_read(word_t known);
      reads++;
      if (known == '1) reads_known++;
      else if (known != '0) reads_part++;
    endfunction

    virtual function word_t read(logic [7:0] offset, output word_t data);
      word_t known;
      known = controller_read(offset, data);
      if (offset inside {[REG_COMMAND : REG_FUSE_DATA]}) count_read(known);
      return known;
    endfunction

    function word_t controller_read(logic [7:0] offset, output word_t data);
      word_t known;
      bit    changing;
      data = '0;
      if (offset inside {REG_KEY, REG_PULSE_WIDTH, REG_PROG_TIMING, REG_MAX_PULSES}) begin
        return super.read(offset, data);
      end
      if (lost || in_reset || settle > 0) return '0;
      changing = running && !surely_running();
      case (offset)
        REG_COMMAND: data = command;
        REG_STATUS: begin
          data = status(known);
          return known;
        end
        REG_RESULT: begin
          if (changing || !load_known) return '0;
          data = {20'd0, 4'(result_command), 8'(result)};
        end
        REG_SESSIONS: begin
          if (!load_known || is_load()) return '0;
          data[7:0]   = 8'(last_load.passed);
          data[15:8]  = 8'(last_load.failed);
          if (!last_load.no_session) data[31:16] = 16'(last_load.applied_start);
          // Whether a cleared chain after APPLY_FAILED counts as applied is open
          if (last_load.result != int'(RES_OK)) return 32'h0000_FFFF;
        end
        REG_FUSE_END: begin
          if (!load_known || is_load() || running && code == int'(CMD_PROGRAM)) return '0;
          data = word_t'(model.fuse_end);
        end
        REG_FAIL_ADDR: begin
          if (running && code == int'(CMD_PROGRAM)) return '0;
          data = word_t'(model.fail_addr);
        end
        REG_FUSE_DATA: begin
          if (running && code == int'(CMD_READ_FUSE) || !fuse_data_known) return '0;
          data = fuse_data;
        end
        default: return '0;
      endcase
      return '1;
    endfunction

    // -------------------------------------------------------------------------
    // Repair chain
    // -------------------------------------------------------------------------
    virtual function bit chain_held();
      return model.chain_held;
    endfunction

    virtual function bit chain_known();
      if (lost) return 1'b0;
      return !model.chain_held || load_known;
    endfunction

    virtual function bit chain_tail();
      return model.chain_held ? model.shift_stage[0] : 1'b0;
    endfunction

    virtual function bit chain_shift(bit head);
      bit held_now;
      held_now = model.chain_held;
      void'(model.node_shift(head));
      if (!held_now) dropped_strobes++;
      return held_now;
    endfunction

    virtual function bit chain_capture();
      bit held_now;
      held_now = model.chain_held;
      model.node_capture();
      if (!held_now) dropped_strobes++;
      return held_now;
    endfunction

    virtual function bit chain_update();
      bit held_now;
      held_now = model.chain_held;
      model.node_update();
      if (!held_now) dropped_strobes++;
      return held_now;
    endfunction

    virtual function bit_q pins();
      return model.update_stage;
    endfunction

    virtual function bit pins_known();
      return !lost && !in_reset && load_known && !is_load() && settle == 0;
    endfunction

    // -------------------------------------------------------------------------
    // Clock edge
    // -------------------------------------------------------------------------
    virtual function void tick(bit rst_n, bit repair_valid);
      model.chain_held = access_taken;
      access_taken     = access_written;
      if (settle > 0) settle--;
      if (!rst_n) return;
      if (in_reset) begin
        in_reset = 1'b0;
        start(int'(CMD_NONE), int'(RES_OK), 0, 1'b1);
        return;
      end
      if (!running) return;
      age++;
      if (by_valid) begin
        if (!repair_valid) valid_low_seen = 1'b1;
        else if (valid_low_seen) end_command();
      end
    endfunction
  endclass

endpackage
