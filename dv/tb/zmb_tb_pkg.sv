// =============================================================================
// zmb_tb_pkg.sv: top-level agents, engine model and scoreboard
// =============================================================================

package zmb_tb_pkg;

  import zmb_pkg::*;
  import zmb_stim_pkg::*;

  // ---------------------------------------------------------------------------
  // Register word indices seen from APB
  // ---------------------------------------------------------------------------
  localparam int APB_ELEMENT_STAGE = 'h30;
  localparam int APB_COMMAND = 'h31;
  localparam int APB_IRQ_ENABLE = 'h32;
  localparam int APB_INFO = 'h33;
  localparam int APB_SPARE_BASE = 'h38;

  localparam logic [71:0] ALL_ONES = {72{1'b1}};

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  class zmb_engine_cfg;
    bit [16:0] start_addr                  = 0;
    bit [ 6:0] size                        = 1;
    bit [ 1:0] macro                       = 0;
    bit        halt_mode                   = 0;
    bit [15:0] prog_width                  = PROG_WIDTH_RESET;
    bit [15:0] soft_width                  = SOFT_WIDTH_RESET;
    bit [15:0] erase_width                 = ERASE_WIDTH_RESET;
    bit [15:0] erase_prescale              = ERASE_PRESCALE_RESET;
    bit [ 3:0] prog_max                    = PROG_MAX_RESET;
    bit [ 3:0] erase_max                   = ERASE_MAX_RESET;
    bit [ 3:0] soft_max                    = SOFT_MAX_RESET;
    bit [63:0] spare         [MAX_MACROS];

    function zmb_engine_cfg copy();
      zmb_engine_cfg c = new();
      c.start_addr     = start_addr;
      c.size           = size;
      c.macro          = macro;
      c.halt_mode      = halt_mode;
      c.prog_width     = prog_width;
      c.soft_width     = soft_width;
      c.erase_width    = erase_width;
      c.erase_prescale = erase_prescale;
      c.prog_max       = prog_max;
      c.erase_max      = erase_max;
      c.soft_max       = soft_max;
      foreach (spare[m]) c.spare[m] = spare[m];
      return c;
    endfunction

    function int prog_cycles();
      return (prog_width == 0) ? 1 : int'(prog_width);
    endfunction

    function int soft_cycles();
      return (soft_width == 0) ? 1 : int'(soft_width);
    endfunction

    function int erase_cycles();
      int ticks = (erase_width == 0) ? 1 : int'(erase_width);
      return ticks * (int'(erase_prescale) + 1);
    endfunction

    function int prog_limit();
      return (prog_max == 0) ? 1 : int'(prog_max);
    endfunction

    function int erase_limit();
      return (erase_max == 0) ? 1 : int'(erase_max);
    endfunction

    function int soft_limit();
      return (soft_max == 0) ? 1 : int'(soft_max);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Element helpers
  // ---------------------------------------------------------------------------
  function automatic element_t make_element(
      bit down, int op_count, logic [2:0] op0, logic [2:0] op1, logic [2:0] op2, logic [2:0] op3,
      int background, bit invert, count_mode_e mode, bit column_fast, bit mass_erase, int elem_id);
    element_t e;
    e             = '0;
    e.down        = down;
    e.op_count_m1 = 2'(op_count - 1);
    e.op[0]       = op0;
    e.op[1]       = op1;
    e.op[2]       = op2;
    e.op[3]       = op3;
    e.background  = 4'(background);
    e.invert      = invert;
    e.count_mode  = mode;
    e.column_fast = column_fast;
    e.mass_erase  = mass_erase;
    e.elem_id     = 8'(elem_id);
    return e;
  endfunction

  function automatic logic [71:0] background_word(int index, bit invert);
    logic [71:0] word;
    for (int i = 0; i < 72; i++) begin
      if (index == 0) word[i] = 1'b0;
      else word[i] = ((i >> (index - 1)) & 1) != 0;
    end
    return invert ? ~word : word;
  endfunction

  function automatic string fail_name(fail_type_e t);
    case (t)
      FAIL_READ:                return "READ";
      FAIL_PROGRAM:             return "PROGRAM";
      FAIL_ERASE:               return "ERASE";
      FAIL_OVER_ERASE:          return "OVER_ERASE";
      FAIL_OVER_ERASE_REPAIRED: return "OVER_ERASE_REPAIRED";
      FAIL_TIMEOUT:             return "TIMEOUT";
      default:                  return "?";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Macro pin operation, as rebuilt by the monitor
  // ---------------------------------------------------------------------------
  typedef enum int {
    PIN_READ,
    PIN_PROGRAM,
    PIN_ERASE
  } pin_kind_e;

  class zmb_pin_op;
    pin_kind_e          kind;
    int                 macro;
    bit          [16:0] addr;
    bit          [71:0] data;
    bit          [ 1:0] margin;
    bit                 mass;
    int unsigned        start;
    int unsigned        last;
    int unsigned        duration;
    int                 pieces;
    int                 suspends;
    bit                 mergeable;
    bit                 functional;

    function string sprint();
      case (kind)
        PIN_READ:
        return $sformatf(
            "READ    m%0d addr=%05h margin=%0d rdata=%018h @%0d", macro, addr, margin, data, start
        );
        PIN_PROGRAM:
        return $sformatf(
            "PROGRAM m%0d addr=%05h wdata=%018h cycles=%0d pieces=%0d @%0d",
            macro,
            addr,
            data,
            duration,
            pieces,
            start
        );
        default:
        return $sformatf(
            "ERASE   m%0d addr=%05h mass=%0d cycles=%0d pieces=%0d suspends=%0d @%0d",
            macro,
            addr,
            mass,
            duration,
            pieces,
            suspends,
            start
        );
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Fail record
  // ---------------------------------------------------------------------------
  class zmb_fail;
    bit         [ 1:0] macro;
    bit         [16:0] addr;
    bit         [ 7:0] elem_id;
    bit         [ 1:0] op_index;
    fail_type_e        fail_type;
    bit         [ 3:0] pulses;
    bit                pulses_defined;
    bit         [71:0] rdata;
    bit                rdata_defined   = 1;
    bit         [71:0] expected;
    zmb_pin_op         source;

    function string sprint();
      string name = fail_name(fail_type);
      return $sformatf(
          "%s m%0d addr=%05h id=%02h op=%0d pulses=%0d rdata=%018h exp=%018h",
          name,
          macro,
          addr,
          elem_id,
          op_index,
          pulses,
          rdata,
          expected
      );
    endfunction

    function bit raises_error();
      return fail_type != FAIL_OVER_ERASE_REPAIRED;
    endfunction

    // Pulse counts are compared only where the records define them
    function bit match_addr_word(bit [31:0] word);
      if (word[16:0] != addr) return 0;
      if (word[18:17] != macro) return 0;
      if (word[20:19] != op_index) return 0;
      if (word[23:21] != 3'(fail_type)) return 0;
      if (pulses_defined && word[27:24] != pulses) return 0;
      return 1;
    endfunction

    function bit match_data(bit [31:0] data0, bit [31:0] data1, bit [31:0] data2);
      if (!rdata_defined) return data2[15:8] == elem_id;
      return data0 == rdata[31:0] && data1 == rdata[63:32] && data2[7:0] == rdata[71:64] &&
          data2[15:8] == elem_id;
    endfunction

    function bit match_expected(bit [31:0] exp0, bit [31:0] exp1, bit [31:0] exp2);
      return exp0 == expected[31:0] && exp1 == expected[63:32] && exp2[7:0] == expected[71:64];
    endfunction
  endclass

  // Registers of one fail record as read over APB
  class zmb_fail_read;
    bit [31:0] addr_word;
    bit [31:0] data      [3];
    bit [31:0] expected  [3];
    int        cycle;

    function string sprint();
      return $sformatf("addr_word=%08h data=%08h_%08h_%08h", addr_word, data[2], data[1], data[0]);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Decoder queue entry (model side)
  // ---------------------------------------------------------------------------
  class zmb_qop;
    qop_kind_e        kind;
    bit        [16:0] addr;
    bit        [71:0] data;
    bit               mass;
    int               op_index;
  endclass

  // ---------------------------------------------------------------------------
  // Transaction-level engine model
  // ---------------------------------------------------------------------------
  typedef enum int {
    CONTENT_UNKNOWN,
    CONTENT_ERASED,
    CONTENT_DATA
  } content_e;

  typedef enum int {
    STEP_NONE,
    STEP_READ,
    STEP_PROG_PULSE,
    STEP_PROG_VERIFY,
    STEP_ERASE_PULSE,
    STEP_ERASE_VERIFY,
    STEP_OVER_ERASE,
    STEP_SOFT_PULSE,
    STEP_SOFT_CHECK
  } step_e;

  class zmb_engine_model;
    zmb_geometry          geometry;

    // Content state kept across elements
    content_e             stored_state;
    bit            [71:0] stored_word;
    bit            [ 1:0] stored_macro;
    bit            [16:0] stored_start;
    bit            [ 6:0] stored_size;
    bit                   stored_range_valid;

    // Element being checked
    element_t             element;
    zmb_engine_cfg        cfg;
    end_code_e            refusal;
    content_e             running_state;
    bit            [71:0] running_word;
    bit            [16:0] walk               [        $];
    zmb_qop               qops               [        $];
    int                   qop_index;

    // Sequencer state
    step_e                step;
    int                   pulses;
    bit            [71:0] expected_wdata;
    bit            [71:0] first_soft_wdata;
    bit                   soft_first_used;
    bit                   soft_latest_used;
    int                   erase_pulses;
    int                   soft_pulses;
    int                   word_index;
    int                   word_count;
    bit            [16:0] word_base;

    // Results
    zmb_fail              fails              [        $];
    int                   hist_delta         [HIST_BINS];
    bit                   error;
    int                   error_fails;
    bit                   halt_pending;
    zmb_pin_op            first_error_op;
    int                   ops_consumed;
    bit                   pulse_cut;
    int                   last_bin;

    // Sweep read the design may issue behind a failing word and drop
    bit                   dropped_pending;
    bit            [16:0] dropped_addr;
    bit            [ 1:0] dropped_margin;

    function new(zmb_geometry geometry);
      this.geometry = geometry;
      reset();
    endfunction

    function void reset();
      stored_state       = CONTENT_UNKNOWN;
      stored_word        = '0;
      stored_range_valid = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Address walk
    // -------------------------------------------------------------------------
    function int lfsr_step(int state, int n);
      int taps[$];
      int feedback;
      int low;
      case (n)
        2:       taps = '{2, 1};
        3:       taps = '{3, 2};
        4:       taps = '{4, 3};
        5:       taps = '{5, 3};
        6:       taps = '{6, 5};
        7:       taps = '{7, 6};
        8:       taps = '{8, 6, 5, 4};
        9:       taps = '{9, 5};
        10:      taps = '{10, 7};
        default: taps = '{11, 9};
      endcase
      feedback = 0;
      foreach (taps[i]) feedback ^= (state >> (taps[i] - 1)) & 1;
      low = state & ((1 << (n - 1)) - 1);
      if (low == 0) feedback ^= 1;
      return (low << 1) | feedback;
    endfunction

    function void offsets(count_mode_e mode, ref int list[$]);
      int n = geometry.offset_bits();
      int k = 0;
      list.delete();
      for (int i = 0; i < (1 << n); i++) begin
        case (mode)
          COUNT_GRAY: list.push_back(i ^ (i >> 1));
          COUNT_LFSR: begin
            list.push_back(k);
            k = lfsr_step(k, n);
          end
          default: list.push_back(i);
        endcase
      end
    endfunction

    function bit [16:0] offset_address(int sector, int k, bit column_fast);
      int row;
      int col;
      int rb = geometry.row_bits;
      int cb = geometry.col_bits;
      if (column_fast) begin
        col = k & ((1 << cb) - 1);
        row = (k >> cb) & ((1 << rb) - 1);
      end else begin
        row = k & ((1 << rb) - 1);
        col = (k >> rb) & ((1 << cb) - 1);
      end
      return 17'((sector << (rb + cb)) | (row << cb) | col);
    endfunction

    function void build_walk(element_t e, int first_sector, int count, bit sector_step);
      int list[$];
      int up  [$];
      walk.delete();
      offsets(e.count_mode, list);
      for (int s = 0; s < count; s++) begin
        if (sector_step) up.push_back(int'(offset_address(first_sector + s, 0, 0)));
        else
          foreach (list[i])
          up.push_back(int'(offset_address(first_sector + s, list[i], e.column_fast)));
      end
      if (e.down) for (int i = up.size() - 1; i >= 0; i--) walk.push_back(17'(up[i]));
      else foreach (up[i]) walk.push_back(17'(up[i]));
    endfunction

    // -------------------------------------------------------------------------
    // Element start: refusal checks and op list
    // -------------------------------------------------------------------------
    function bit has_op(element_t e, logic [2:0] code);
      for (int i = 0; i <= int'(e.op_count_m1); i++) if (e.op[i] == code) return 1;
      return 0;
    endfunction

    function end_code_e check_element(element_t e, zmb_engine_cfg c, content_e start_state,
                                      bit [71:0] start_word);
      int ops = int'(e.op_count_m1) + 1;
      int first;
      bit [71:0] d;
      content_e state;
      bit [71:0] word;

      for (int i = 0; i < ops; i++) if (e.op[i] > 3) return END_RESERVED_OP;
      if (e.count_mode == COUNT_RESERVED) return END_RESERVED_OP;
      if (ops > 1 && has_op(e, OP_ERASE)) return END_ERASE_MIXED;
      if (e.background > 7) return END_BACKGROUND_RANGE;
      if (int'(c.macro) >= geometry.n_macros) return END_BAD_MACRO;

      first = geometry.sector_of(c.start_addr);
      if (c.size == 0) return END_BAD_RANGE;
      if ((c.start_addr & ((1 << geometry.offset_bits()) - 1)) != 0) return END_BAD_RANGE;
      if ((c.start_addr >> geometry.addr_bits()) != 0) return END_BAD_RANGE;
      if (first + int'(c.size) > geometry.sectors()) return END_BAD_RANGE;

      if (has_op(e, OP_PROGRAM) || has_op(e, OP_ERASE)) begin
        if (has_op(e, OP_ERASE) && e.mass_erase) begin
          for (int s = 0; s < geometry.sectors(); s++)
          if (!c.spare[c.macro][s]) return END_NOT_SPARE;
        end
        for (int s = first; s < first + int'(c.size); s++)
        if (!c.spare[c.macro][s]) return END_NOT_SPARE;
      end

      d     = background_word(e.background, e.invert);
      state = start_state;
      word  = start_word;
      for (int i = 0; i < ops; i++) begin
        if (e.op[i] == OP_ERASE) state = CONTENT_ERASED;
        else if (e.op[i] == OP_PROGRAM) begin
          if (state == CONTENT_UNKNOWN) return END_ZERO_TO_ONE;
          if (state == CONTENT_DATA && (d & ~word) != 0) return END_ZERO_TO_ONE;
          state = CONTENT_DATA;
          word  = d;
        end
      end
      running_state = state;
      running_word  = word;
      return END_OK;
    endfunction

    function void start(element_t e, zmb_engine_cfg c);
      content_e start_state;
      bit [71:0] d;
      bit same_range;
      int ops;

      element = e;
      cfg = c.copy();
      fails.delete();
      qops.delete();
      foreach (hist_delta[i]) hist_delta[i] = 0;
      qop_index = 0;
      step = STEP_NONE;
      error = 0;
      error_fails = 0;
      halt_pending = 0;
      first_error_op = null;
      ops_consumed = 0;
      pulse_cut = 0;
      dropped_pending = 0;
      last_bin = -1;
      soft_first_used = 0;
      soft_latest_used = 0;

      // Every command, refused ones included, compares and stores its range at
      // the start. A refusal then leaves the stored state as it is.
      same_range = stored_range_valid && stored_macro == c.macro && stored_start == c.start_addr &&
          stored_size == c.size;
      if (!same_range) begin
        stored_range_valid = 1;
        stored_macro       = c.macro;
        stored_start       = c.start_addr;
        stored_size        = c.size;
        stored_state       = CONTENT_UNKNOWN;
      end
      start_state = stored_state;
      refusal = check_element(e, c, start_state, stored_word);
      if (refusal != END_OK) begin
        error = 1;
        return;
      end

      d   = background_word(e.background, e.invert);
      ops = int'(e.op_count_m1) + 1;
      if (e.op[0] == OP_ERASE && e.mass_erase) begin
        zmb_qop q = new();
        q.kind     = QOP_ERASE;
        q.addr     = 0;
        q.mass     = 1;
        q.op_index = 0;
        qops.push_back(q);
      end else begin
        build_walk(e, geometry.sector_of(c.start_addr), int'(c.size), e.op[0] == OP_ERASE);
        foreach (walk[w]) begin
          for (int i = 0; i < ops; i++) begin
            zmb_qop q = new();
            q.addr     = walk[w];
            q.op_index = i;
            q.mass     = 0;
            case (e.op[i])
              OP_READ0: begin
                q.kind = QOP_READ;
                q.data = d;
              end
              OP_READ1: begin
                q.kind = QOP_READ;
                q.data = ALL_ONES;
              end
              OP_PROGRAM: begin
                q.kind = QOP_PROGRAM;
                q.data = d;
              end
              default: begin
                q.kind = QOP_ERASE;
                q.data = ALL_ONES;
              end
            endcase
            qops.push_back(q);
          end
        end
      end
    endfunction

    // Content state after the end record
    function void finish(end_code_e code);
      if (refusal != END_OK) return;
      if (code == END_OK) begin
        stored_state = running_state;
        stored_word  = running_word;
      end else stored_state = CONTENT_UNKNOWN;
    endfunction

    // -------------------------------------------------------------------------
    // Sequencer and diagnosis
    // -------------------------------------------------------------------------
    function void add_fail(fail_type_e t, bit [16:0] addr, int op_index, int pulse_count,
                           bit pulses_defined, bit [71:0] rdata, bit [71:0] expected,
                           zmb_pin_op source);
      zmb_fail f = new();
      f.macro          = cfg.macro;
      f.addr           = addr;
      f.elem_id        = element.elem_id;
      f.op_index       = 2'(op_index);
      f.fail_type      = t;
      f.pulses         = 4'(pulse_count);
      f.pulses_defined = pulses_defined;
      f.rdata          = rdata;
      f.expected       = expected;
      f.source         = source;
      fails.push_back(f);
      if (f.raises_error()) begin
        error = 1;
        error_fails++;
        if (first_error_op == null) first_error_op = source;
        if (cfg.halt_mode) halt_pending = 1;
      end
    endfunction

    function zmb_qop current();
      if (qop_index >= qops.size()) return null;
      return qops[qop_index];
    endfunction

    function void next_qop();
      qop_index++;
      step = STEP_NONE;
    endfunction

    function void enter_qop();
      zmb_qop q = current();
      if (q == null || step != STEP_NONE) return;
      case (q.kind)
        QOP_READ: step = STEP_READ;
        QOP_PROGRAM: begin
          step           = STEP_PROG_PULSE;
          pulses         = 0;
          expected_wdata = q.data;
        end
        default: begin
          step         = STEP_ERASE_PULSE;
          erase_pulses = 0;
          word_index   = 0;
          word_base    = q.mass ? 17'd0 : q.addr;
          word_count   = q.mass ? (1 << geometry.addr_bits()) : geometry.words_per_sector();
        end
      endcase
    endfunction

    function string expected_text();
      zmb_qop q = current();
      if (q == null) return "no further operation";
      case (step)
        STEP_READ: return $sformatf("READ addr=%05h margin=0", q.addr);
        STEP_PROG_PULSE:
        return $sformatf(
            "PROGRAM addr=%05h wdata=%018h cycles=%0d", q.addr, expected_wdata, cfg.prog_cycles()
        );
        STEP_PROG_VERIFY: return $sformatf("READ addr=%05h margin=1", q.addr);
        STEP_ERASE_PULSE:
        return $sformatf("ERASE addr=%05h mass=%0d cycles=%0d", q.addr, q.mass, cfg.erase_cycles());
        STEP_ERASE_VERIFY: return $sformatf("READ addr=%05h margin=2", word_base + 17'(word_index));
        STEP_OVER_ERASE: return $sformatf("READ addr=%05h margin=3", word_base + 17'(word_index));
        STEP_SOFT_PULSE:
        return $sformatf(
            "PROGRAM addr=%05h wdata=%018h cycles=%0d",
            word_base + 17'(word_index),
            expected_wdata,
            cfg.soft_cycles()
        );
        STEP_SOFT_CHECK: return $sformatf("READ addr=%05h margin=3", word_base + 17'(word_index));
        default: return "?";
      endcase
    endfunction

    function bit check_pulse(zmb_pin_op op, int cycles, bit allow_short, output string why);
      if (op.duration == cycles) return 1;
      if (allow_short && op.duration < cycles) begin
        pulse_cut = 1;
        return 1;
      end
      why = $sformatf("pulse of %0d cycles, expected %0d", op.duration, cycles);
      return 0;
    endfunction

    // Returns 0 with a reason when the operation is not the one predicted. A
    // pulse cut short is accepted with allow_short (abort or reset).
    function bit consume(zmb_pin_op op, bit allow_short, output string why);
      zmb_qop q;
      bit [16:0] word_addr;
      bit [71:0] unprogrammed;

      // The read right behind a failing sweep word is optional and unchecked
      if (dropped_pending) begin
        dropped_pending = 0;
        if (op.kind == PIN_READ && op.addr == dropped_addr && op.margin == dropped_margin) return 1;
      end

      // Only the last pulse of an aborted element may be cut short
      if (pulse_cut) begin
        why = $sformatf("operation %s after a pulse cut short", op.sprint());
        return 0;
      end

      // A halt takes effect at the next op boundary, so an erase op runs on
      if (halt_pending && step == STEP_NONE) begin
        why = $sformatf("operation %s issued while halted", op.sprint());
        return 0;
      end
      enter_qop();
      q   = current();
      why = "";
      if (q == null) begin
        why = $sformatf("unexpected operation %s", op.sprint());
        return 0;
      end
      ops_consumed++;
      last_bin  = -1;
      word_addr = word_base + 17'(word_index);

      case (step)
        STEP_READ: begin
          if (op.kind != PIN_READ || op.addr != q.addr || op.margin != 0) return mismatch(op, why);
          if (op.data != q.data) add_fail(FAIL_READ, q.addr, q.op_index, 0, 0, op.data, q.data, op);
          next_qop();
          return 1;
        end

        STEP_PROG_PULSE: begin
          if (op.kind != PIN_PROGRAM || op.addr != q.addr || op.data != expected_wdata)
            return mismatch(op, why);
          if (!check_pulse(op, cfg.prog_cycles(), allow_short, why)) return 0;
          pulses++;
          step = STEP_PROG_VERIFY;
          return 1;
        end

        STEP_PROG_VERIFY: begin
          if (op.kind != PIN_READ || op.addr != q.addr || op.margin != MARGIN_PROGRAM_VERIFY)
            return mismatch(op, why);
          unprogrammed = ~q.data & op.data;
          if (unprogrammed == 0) begin
            hist_delta[pulses]++;
            last_bin = pulses;
            next_qop();
          end else if (pulses >= cfg.prog_limit()) begin
            hist_delta[0]++;
            last_bin = 0;
            add_fail(FAIL_PROGRAM, q.addr, q.op_index, pulses, 1, op.data, q.data, op);
            next_qop();
          end else begin
            expected_wdata = q.data | ~op.data;
            step = STEP_PROG_PULSE;
          end
          return 1;
        end

        STEP_ERASE_PULSE: begin
          if (op.kind != PIN_ERASE || op.addr != (q.mass ? 17'd0 : q.addr) || op.mass != q.mass)
            return mismatch(op, why);
          if (!check_pulse(op, cfg.erase_cycles(), allow_short, why)) return 0;
          erase_pulses++;
          step = STEP_ERASE_VERIFY;
          return 1;
        end

        STEP_ERASE_VERIFY: begin
          if (op.kind != PIN_READ || op.addr != word_addr || op.margin != MARGIN_ERASE_VERIFY)
            return mismatch(op, why);
          if (op.data != ALL_ONES) begin
            dropped_pending = 1;
            dropped_addr    = (word_index + 1 < word_count) ? word_addr + 17'd1 : word_base;
            dropped_margin  = (word_index + 1 < word_count) ? MARGIN_ERASE_VERIFY : MARGIN_OVER_ERASE;
          end
          if (op.data == ALL_ONES) begin
            word_index++;
            if (word_index == word_count) begin
              word_index = 0;
              step = STEP_OVER_ERASE;
            end
          end else if (erase_pulses < cfg.erase_limit()) step = STEP_ERASE_PULSE;
          else begin
            add_fail(FAIL_ERASE, word_addr, q.op_index, erase_pulses, 1, op.data, ALL_ONES, op);
            next_qop();
          end
          return 1;
        end

        STEP_OVER_ERASE: begin
          if (op.kind != PIN_READ || op.addr != word_addr || op.margin != MARGIN_OVER_ERASE)
            return mismatch(op, why);
          if (op.data == ALL_ONES) begin
            word_index++;
            if (word_index == word_count) next_qop();
          end else begin
            dropped_pending = word_index + 1 < word_count;
            dropped_addr    = word_addr + 17'd1;
            dropped_margin  = MARGIN_OVER_ERASE;
            add_fail(FAIL_OVER_ERASE_REPAIRED, word_addr, q.op_index, 0, 0, op.data, ALL_ONES, op);
            soft_pulses      = 0;
            expected_wdata   = op.data;
            first_soft_wdata = op.data;
            step             = STEP_SOFT_PULSE;
          end
          return 1;
        end

        // The soft-program data is taken from the latest over-erase read; the
        // first read word is also accepted and counted, to report which one
        // the design uses.
        STEP_SOFT_PULSE: begin
          if (op.kind != PIN_PROGRAM || op.addr != word_addr) return mismatch(op, why);
          if (op.data == expected_wdata) soft_latest_used = 1;
          else if (op.data == first_soft_wdata) soft_first_used = 1;
          else return mismatch(op, why);
          if (!check_pulse(op, cfg.soft_cycles(), allow_short, why)) return 0;
          soft_pulses++;
          step = STEP_SOFT_CHECK;
          return 1;
        end

        STEP_SOFT_CHECK: begin
          if (op.kind != PIN_READ || op.addr != word_addr || op.margin != MARGIN_OVER_ERASE)
            return mismatch(op, why);
          if (op.data == ALL_ONES || soft_pulses >= cfg.soft_limit()) begin
            if (op.data != ALL_ONES)
              add_fail(FAIL_OVER_ERASE, word_addr, q.op_index, soft_pulses, 1, op.data, ALL_ONES,
                       op);
            word_index++;
            if (word_index == word_count) next_qop();
            else step = STEP_OVER_ERASE;
          end else begin
            expected_wdata = op.data;
            step = STEP_SOFT_PULSE;
          end
          return 1;
        end

        default: ;
      endcase
      return mismatch(op, why);
    endfunction

    function bit mismatch(zmb_pin_op op, output string why);
      why = $sformatf("operation %s, expected %s", op.sprint(), expected_text());
      return 0;
    endfunction

    // Busy watchdog: the op waiting for busy low fails and the element ends
    function void timeout();
      zmb_qop q;
      enter_qop();
      q = current();
      if (q == null) return;
      add_fail(FAIL_TIMEOUT, q.mass ? 17'd0 : q.addr, q.op_index, 0, 0, '0, q.data, null);
      fails[$].rdata_defined = 0;
      qop_index              = qops.size();
      step                   = STEP_NONE;
    endfunction

    // Continue after a halt
    function void resume();
      halt_pending = 0;
    endfunction

    function bit complete();
      return qop_index >= qops.size();
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // APB4 master
  // ---------------------------------------------------------------------------
  class zmb_apb_agent;
    virtual zmb_apb_if vif;
    semaphore          bus;
    int                max_gap;
    int unsigned       last_cycle;
    int                pready_low;

    function new(virtual zmb_apb_if vif);
      this.vif = vif;
      bus      = new(1);
      max_gap  = 3;
    endfunction

    task init();
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = 0;
      vif.pwdata  = 0;
      vif.pstrb   = 4'hF;
      vif.pprot   = 0;
    endtask

    // Drive at the falling edge, sample just before the rising edge that
    // completes the access phase.
    task access (bit write, int index, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                 output bit slverr);
      int gap;
      bus.get();
      gap = $urandom_range(max_gap, 0);
      repeat (gap) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.psel    = 1;
      vif.penable = 0;
      vif.pwrite  = write;
      vif.paddr   = 12'(index << 2);
      vif.pwdata  = write ? wdata : 32'($urandom());
      vif.pstrb   = strb;
      vif.pprot   = 3'($urandom());
      @(negedge vif.clk);
      vif.penable = 1;
      @(posedge vif.clk);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      if (vif.pready !== 1'b1) pready_low++;
      last_cycle = vif.cycle;
      @(negedge vif.clk);
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      bus.put();
    endtask

    task write(int index, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      access (1, index, data, 4'hF, unused, slverr);
    endtask

    task read(int index, output bit [31:0] data);
      bit slverr;
      access (0, index, 0, 4'hF, data, slverr);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // AHB-Lite master
  // ---------------------------------------------------------------------------
  class zmb_ahb_xfer;
    bit                 write;
    bit          [31:0] haddr;
    int                 macro;
    bit          [16:0] word;
    int unsigned        addr_cycle;
    int unsigned        data_start;
    int unsigned        done_cycle;
    int                 latency;
    bit                 resp;
    bit          [71:0] rdata;
    bit                 reset_hit;
    bit                 checked;
    bit                 driven;
    bit                 expect_error;
    zmb_pin_op          pin;

    function string sprint();
      return $sformatf(
          "AHB %s m%0d word=%05h addr@%0d done@%0d lat=%0d resp=%s data=%018h",
          write ? "WRITE" : "READ",
          macro,
          word,
          addr_cycle,
          done_cycle,
          latency,
          resp ? "ERROR" : "OKAY",
          rdata
      );
    endfunction
  endclass

  class zmb_ahb_agent;
    virtual zmb_ahb_if vif;
    zmb_ahb_xfer       done             [$];
    zmb_ahb_xfer       address_phase;
    zmb_ahb_xfer       data_phase;
    bit                enable;
    bit                pause;
    int                idle_left;

    // Traffic knobs, copied into the mix and the transfer item before each draw
    int                macros           [$];
    int                idle_max;
    int                back_to_back_pct;
    int                bad_pct;
    int                locked_spare_pct;
    int                fixed_words      [$];
    zmb_ahb_mix        mix;
    zmb_ahb_item       item;

    function new(virtual zmb_ahb_if vif, zmb_geometry geometry);
      this.vif         = vif;
      enable           = 0;
      pause            = 0;
      idle_max         = 6;
      back_to_back_pct = 30;
      bad_pct          = 0;
      locked_spare_pct = 0;
      idle_left        = 0;
      mix              = new(geometry);
      item             = new(geometry);
    endfunction

    task init();
      vif.hsel   = 0;
      vif.haddr  = 0;
      vif.htrans = 2'b00;
      vif.hwrite = 0;
      vif.hsize  = 3'd3;
      vif.hburst = 3'd0;
      vif.hprot  = 4'b0011;
      vif.hwdata = 0;
    endtask

    function bit idle();
      return address_phase == null && data_phase == null;
    endfunction

    // Spare sectors of the macro under test, for locked spare transfers
    function void set_spare(int macro, bit [63:0] map, int sectors);
      item.spare_macro = macro;
      item.spare_sectors.delete();
      for (int s = 0; s < sectors; s++) if (map[s]) item.spare_sectors.push_back(s);
      mix.spare_known = item.spare_sectors.size() != 0;
    endfunction

    function zmb_ahb_xfer random_xfer();
      zmb_ahb_xfer x = new();
      mix.set_shares(bad_pct, locked_spare_pct);
      mix.back_to_back_pct = back_to_back_pct;
      mix.listed_pct       = fixed_words.size() ? 100 : 0;
      item.macros          = macros.size() ? macros : '{0};
      item.words           = fixed_words;
      item.idle_max        = idle_max;
      if (!mix.randomize()) $fatal(1, "AHB mix: randomize() failed");
      item.apply(mix);
      if (!item.randomize()) $fatal(1, "AHB transfer: randomize() failed");
      x.macro   = int'(item.macro);
      x.word    = item.word;
      x.write   = item.write;
      x.haddr   = item.haddr;
      idle_left = item.idle;
      return x;
    endfunction

    task run();
      forever begin
        bit ready;
        @(posedge vif.clk);
        ready = vif.hreadyout;
        // An address phase counts only in the cycle it is accepted
        if (!vif.rst_n) begin
          if (address_phase != null && address_phase.driven && ready) address_phase.reset_hit = 1;
          if (data_phase != null) data_phase.reset_hit = 1;
        end
        if (data_phase != null && ready) begin
          data_phase.done_cycle = vif.cycle;
          data_phase.latency    = int'(vif.cycle - data_phase.data_start) + 1;
          data_phase.resp       = vif.hresp;
          data_phase.rdata      = {vif.hrdata_check, vif.hrdata};
          done.push_back(data_phase);
          data_phase = null;
        end
        if (address_phase != null && address_phase.driven && ready) begin
          address_phase.addr_cycle = vif.cycle;
          address_phase.data_start = vif.cycle + 1;
          data_phase               = address_phase;
          address_phase            = null;
        end

        @(negedge vif.clk);
        if (address_phase == null) begin
          if (idle_left > 0) idle_left--;
          else if (enable && !pause) address_phase = random_xfer();
        end
        if (address_phase != null) begin
          address_phase.driven = 1;
          vif.hsel = 1;
          vif.htrans = 2'b10;
          vif.haddr = address_phase.haddr;
          vif.hwrite = address_phase.write;
        end else begin
          vif.hsel   = $urandom_range(1, 0);
          vif.htrans = 2'b00;
          vif.hwrite = 0;
        end
        vif.hwdata = {$urandom(), $urandom()};
      end
    endtask

    task single(int macro, bit [16:0] word, bit write, output zmb_ahb_xfer x);
      while (!idle()) @(negedge vif.clk);
      address_phase       = new();
      address_phase.macro = macro;
      address_phase.word  = word;
      address_phase.write = write;
      address_phase.haddr = {10'd0, 2'(macro), word, 3'd0};
      x                   = address_phase;
      while (x.done_cycle == 0) @(negedge vif.clk);
    endtask

    task quiesce();
      pause = 1;
      while (!idle()) @(negedge vif.clk);
      @(negedge vif.clk);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Macro pin monitor
  // ---------------------------------------------------------------------------
  class zmb_flash_monitor;
    virtual zmb_flash_if        vif;
    int                         macro;
    int                         t_acc;
    zmb_pin_op                  ops              [$];
    string                      violations       [$];

    // Sampled state of the previous cycle
    bit                         previous_read;
    bit                         previous_prog;
    bit                         previous_erase;
    bit                         previous_suspend;
    bit                         previous_busy;
    bit                         previous_rst_n;
    bit                         access_active;
    zmb_pin_op                  access;
    zmb_pin_op                  program_op;
    zmb_pin_op                  erase_op;
    bit                  [16:0] pulse_addr;
    bit                  [71:0] pulse_wdata;

    function new(virtual zmb_flash_if vif, int macro, int t_acc);
      this.vif   = vif;
      this.macro = macro;
      this.t_acc = t_acc;
    endfunction

    function void violation(string text);
      string line = $sformatf("macro %0d cycle %0d: %s", macro, vif.cycle, text);
      if (violations.size() < 20) violations.push_back(line);
    endfunction

    function zmb_pin_op last_pulse(pin_kind_e kind);
      for (int i = ops.size() - 1; i >= 0; i--) begin
        if (ops[i].kind == PIN_READ && ops[i].margin != 0) return null;
        if (ops[i].kind == kind) return ops[i].mergeable ? ops[i] : null;
      end
      return null;
    endfunction

    function void clear_mergeable();
      for (int i = ops.size() - 1; i >= 0; i--)
      if (ops[i].kind != PIN_READ) begin
        ops[i].mergeable = 0;
        return;
      end
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        sample ();
      end
    endtask

    function void sample ();
      int unsigned c = vif.cycle;
      bit read = vif.read === 1'b1;
      bit prog = vif.prog === 1'b1;
      bit erase = vif.erase === 1'b1;
      bit suspend = vif.suspend === 1'b1;
      bit erase_active = erase && !suspend;
      bit in_access;

      // Reads: a new access starts after a low cycle or once the last one ended.
      // Only a reset at the edge that began this cycle may cut an access short.
      if (access_active) begin
        if (!read && previous_rst_n) violation("read lowered during an access");
        if (!read) access_active = 0;
        else if (vif.addr !== access.addr || vif.margin !== access.margin)
          violation("address or margin changed during an access");
      end
      if (read && !access_active) begin
        if (previous_busy) violation("read started while busy");
        access        = new();
        access.kind   = PIN_READ;
        access.macro  = macro;
        access.addr   = vif.addr;
        access.margin = vif.margin;
        access.start  = c;
        access_active = 1;
        if (access.margin != 0) clear_mergeable();
      end
      in_access = access_active;
      if (in_access && (prog || erase_active)) violation("pulse applied during a read");
      if (access_active && c - access.start == t_acc - 1) begin
        access.data   = vif.rdata;
        access.last   = c;
        access_active = 0;
        ops.push_back(access);
      end

      // Program pulses, split pieces merged
      if (prog) begin
        if (!previous_prog) begin
          if (previous_busy) violation("program raised while busy");
          program_op = last_pulse(PIN_PROGRAM);
          if (program_op == null || program_op.addr != vif.addr || program_op.data != vif.wdata)
          begin
            program_op           = new();
            program_op.kind      = PIN_PROGRAM;
            program_op.macro     = macro;
            program_op.addr      = vif.addr;
            program_op.data      = vif.wdata;
            program_op.start     = c;
            program_op.mergeable = 1;
            ops.push_back(program_op);
          end
          program_op.pieces++;
          pulse_addr  = vif.addr;
          pulse_wdata = vif.wdata;
        end else if (vif.addr !== pulse_addr || vif.wdata !== pulse_wdata)
          violation("address or data changed during a program pulse");
        program_op.duration++;
        program_op.last = c;
        if (erase_active) violation("program and erase applied together");
      end

      // Erase pulses, suspended cycles not counted
      if (erase && !previous_erase) begin
        if (previous_busy) violation("erase raised while busy");
        erase_op = last_pulse(PIN_ERASE);
        if (erase_op == null || erase_op.addr != vif.addr || erase_op.mass != vif.erase_mass) begin
          erase_op           = new();
          erase_op.kind      = PIN_ERASE;
          erase_op.macro     = macro;
          erase_op.addr      = vif.addr;
          erase_op.mass      = vif.erase_mass;
          erase_op.start     = c;
          erase_op.mergeable = 1;
          ops.push_back(erase_op);
        end
        erase_op.pieces++;
        pulse_addr = vif.addr;
      end
      if (erase && previous_erase && !previous_suspend && suspend && erase_op != null)
        erase_op.suspends++;
      if (erase && previous_erase && previous_suspend && !suspend) begin
        if (previous_busy) violation("suspend lowered while busy");
        if (vif.addr !== pulse_addr) violation("erase resumed on another address");
      end
      if (erase_active) begin
        if (previous_erase && vif.addr !== pulse_addr)
          violation("address changed during an erase pulse");
        erase_op.duration++;
        erase_op.last = c;
      end

      previous_read    = read;
      previous_prog    = prog;
      previous_erase   = erase;
      previous_suspend = suspend;
      previous_busy    = vif.busy === 1'b1;
      previous_rst_n   = vif.rst_n === 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class zmb_scoreboard;
    zmb_geometry             geometry;
    zmb_flash_monitor        monitors           [$];
    zmb_ahb_agent            ahb;
    string                   errors             [$];
    int                      checks;

    // Lock windows of the configured macro, for the AHB spare rule
    int unsigned             lock_from          [$];
    int unsigned             lock_to            [$];
    int unsigned             lock_seen          [$];
    int                      lock_macro         [$];
    bit               [63:0] lock_spare         [$];

    // Functional read latency
    int                      idle_latency_worst;
    int                      idle_latency_count;
    int                      test_latency_worst;
    int                      test_latency_count;

    function new(zmb_geometry geometry, zmb_ahb_agent ahb);
      this.geometry = geometry;
      this.ahb      = ahb;
    endfunction

    function void error(string text);
      $display("SCOREBOARD ERROR: %s", text);
      errors.push_back(text);
    endfunction

    function void check(bit ok, string text);
      checks++;
      if (!ok) error(text);
    endfunction

    // 0: surely unlocked, 1: surely locked, 2: too close to an edge to tell
    function int lock_at(int i, int unsigned cycle);
      if (cycle + 3 < lock_from[i]) return 0;
      if (cycle <= lock_from[i] + 3) return 2;
      if (lock_to[i] == 32'hFFFF_FFFF || cycle + 3 < lock_seen[i]) return 1;
      if (cycle <= lock_to[i] + 3) return 2;
      return 0;
    endfunction

    function int lock_state(int macro, int unsigned cycle, bit [16:0] word);
      foreach (lock_from[i]) begin
        int state;
        if (lock_macro[i] != macro || !lock_spare[i][geometry.sector_of(word)]) continue;
        state = lock_at(i, cycle);
        if (state != 0) return state;
      end
      return 0;
    endfunction

    // The latest normal read of the word inside the transfer, marked functional
    function zmb_pin_op match_read(zmb_ahb_xfer x);
      zmb_pin_op found = null;
      foreach (monitors[m]) begin
        if (monitors[m].macro != x.macro) continue;
        foreach (monitors[m].ops[i]) begin
          zmb_pin_op op = monitors[m].ops[i];
          if (op.kind != PIN_READ || op.functional || op.margin != 0 || op.addr != x.word) continue;
          if (op.start <= x.addr_cycle || op.last >= x.done_cycle) continue;
          found = op;
        end
      end
      if (found != null) found.functional = 1;
      return found;
    endfunction

    function int lock_state_any(int macro, int unsigned cycle);
      foreach (lock_from[i]) begin
        int state;
        if (lock_macro[i] != macro) continue;
        state = lock_at(i, cycle);
        if (state != 0) return state;
      end
      return 0;
    endfunction

    // Match every finished AHB transfer to its read at the macro pins
    function void classify(int test_macro);
      foreach (ahb.done[t]) begin
        zmb_ahb_xfer x = ahb.done[t];
        bit must_fail;
        int locked;
        zmb_pin_op found;
        if (x.checked) continue;
        x.checked = 1;
        checks++;
        must_fail = x.write || x.macro >= geometry.n_macros || (x.word >> geometry.addr_bits()) != 0
            || x.reset_hit || x.expect_error;
        locked = must_fail ? 0 : lock_state(x.macro, x.addr_cycle, x.word);
        if (must_fail || locked == 1) begin
          if (!x.resp) error($sformatf("OKAY where ERROR is due: %s", x.sprint()));
          if (x.reset_hit) void'(match_read(x));
          continue;
        end
        if (x.resp) begin
          if (locked == 0) error($sformatf("ERROR where OKAY is due: %s", x.sprint()));
          continue;
        end

        found = match_read(x);
        if (found == null) begin
          error($sformatf("no macro read for %s", x.sprint()));
          continue;
        end
        x.pin = found;
        if (x.rdata != found.data)
          error($sformatf(
                "functional data %018h, macro gave %018h: %s", x.rdata, found.data, x.sprint()));
        if (x.macro == test_macro && lock_state_any(x.macro, x.addr_cycle) == 1) begin
          test_latency_count++;
          if (x.latency > test_latency_worst) test_latency_worst = x.latency;
        end else if (lock_state_any(x.macro, x.addr_cycle) == 0) begin
          idle_latency_count++;
          if (x.latency > idle_latency_worst) idle_latency_worst = x.latency;
        end
      end
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Environment: register access, element flow and result checks
  // ---------------------------------------------------------------------------
  class zmb_tb_env;
    zmb_geometry      geometry;
    zmb_apb_agent     apb;
    zmb_ahb_agent     ahb;
    zmb_flash_monitor monitors               [         $];
    zmb_engine_model  model;
    zmb_scoreboard    sb;
    zmb_engine_cfg    cfg;
    zmb_apb_item      apb_item;

    // Expected state kept by the testbench
    element_t         wir;
    bit               refused_flag;
    int               hist                   [ HIST_BINS];
    int               consumed               [MAX_MACROS];
    zmb_fail          all_fails              [         $];
    zmb_fail          last_fail;
    zmb_fail_read     err_reads              [         $];
    zmb_fail_read     popped                 [         $];
    int               pops_during_run;
    int               halts;
    int               lock_window;

    // Options of the running test
    bit               probe_apb;
    bit               read_err_during_run;
    bit               pop_during_run;
    bit               clear_log_each_element;
    int               poll_gap;

    // Interrupt watch
    int unsigned      irq_rise_cycle;
    bit               irq_seen;

    function new(zmb_geometry geometry, virtual zmb_apb_if apb_vif, virtual zmb_ahb_if ahb_vif);
      this.geometry          = geometry;
      lock_window            = -1;
      apb                    = new(apb_vif);
      ahb                    = new(ahb_vif, geometry);
      model                  = new(geometry);
      sb                     = new(geometry, ahb);
      cfg                    = new();
      probe_apb              = 1;
      apb_item               = new(geometry.n_macros);
      read_err_during_run    = 0;
      pop_during_run         = 0;
      clear_log_each_element = 1;
      poll_gap               = 4;
    endfunction

    function void add_monitor(zmb_flash_monitor monitor);
      monitors.push_back(monitor);
      sb.monitors.push_back(monitor);
    endfunction

    function void error(string text);
      sb.error(text);
    endfunction

    function void check(bit ok, string text);
      sb.check(ok, text);
    endfunction

    function int check_count();
      return sb.checks;
    endfunction

    function int error_count();
      int count = sb.errors.size();
      foreach (monitors[m]) count += monitors[m].violations.size();
      return count + apb.pready_low;
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task write_reg(int index, bit [31:0] data, bit expect_refused = 0);
      bit slverr;
      apb.write(index, data, slverr);
      sb.check(slverr == expect_refused, $sformatf(
               "APB write %02h=%08h: PSLVERR %0d, expected %0d", index, data, slverr, expect_refused
               ));
    endtask

    task read_reg(int index, output bit [31:0] data);
      apb.read(index, data);
    endtask

    task control(int bit_index);
      write_reg(int'(REG_CONTROL), 32'(1) << bit_index);
    endtask

    task write_config();
      write_reg(int'(REG_START_ADDR), 32'(cfg.start_addr));
      write_reg(int'(REG_SIZE), 32'(cfg.size));
      write_reg(int'(REG_MACRO), 32'(cfg.macro));
      write_reg(int'(REG_MODE), 32'(cfg.halt_mode));
      write_reg(int'(REG_PROG_WIDTH), 32'(cfg.prog_width));
      write_reg(int'(REG_SOFT_WIDTH), 32'(cfg.soft_width));
      write_reg(int'(REG_ERASE_WIDTH), 32'(cfg.erase_width));
      write_reg(int'(REG_ERASE_PRESCALE), 32'(cfg.erase_prescale));
      write_reg(int'(REG_MAX_PULSES), {20'd0, cfg.soft_max, cfg.erase_max, cfg.prog_max});
      for (int m = 0; m < geometry.n_macros; m++) begin
        write_reg(APB_SPARE_BASE + 2 * m, cfg.spare[m][31:0]);
        write_reg(APB_SPARE_BASE + 2 * m + 1, cfg.spare[m][63:32]);
      end
      follow_config();
    endtask

    // Traffic and probes aim at the configured macro
    function void follow_config();
      bit known_macro = int'(cfg.macro) < geometry.n_macros;
      ahb.set_spare(int'(cfg.macro), known_macro ? cfg.spare[cfg.macro] : '0, geometry.sectors());
      apb_item.set_test_macro(known_macro ? int'(cfg.macro) : -1);
    endfunction

    // Register value in force, written back by a probe
    function bit [31:0] register_value(int index);
      case (index)
        int'(REG_START_ADDR):     return 32'(cfg.start_addr);
        int'(REG_SIZE):           return 32'(cfg.size);
        int'(REG_MACRO):          return 32'(cfg.macro);
        int'(REG_MODE):           return 32'(cfg.halt_mode);
        int'(REG_PROG_WIDTH):     return 32'(cfg.prog_width);
        int'(REG_SOFT_WIDTH):     return 32'(cfg.soft_width);
        int'(REG_ERASE_WIDTH):    return 32'(cfg.erase_width);
        int'(REG_ERASE_PRESCALE): return 32'(cfg.erase_prescale);
        int'(REG_MAX_PULSES):     return {20'd0, cfg.soft_max, cfg.erase_max, cfg.prog_max};
        default: begin
          int m = (index - APB_SPARE_BASE) / 2;
          if (index < APB_SPARE_BASE || m >= geometry.n_macros) return 0;
          return (index % 2) ? cfg.spare[m][63:32] : cfg.spare[m][31:0];
        end
      endcase
    endfunction

    // A refusal of the lock sets the sticky flag. The flag is cleared again
    // when the probe alone set it, so that results compared between runs with
    // different probes stay alike.
    task note_refusal(string what);
      bit [31:0] status;
      read_reg(int'(REG_STATUS), status);
      check(status[STATUS_REFUSED], $sformatf("%s: refused without the refused flag", what));
      if (!refused_flag) control(CONTROL_CLEAR_REFUSED);
    endtask

    // One APB access drawn from the legal and refused mix. Configuration and
    // spare writes put the value in force back, so they change nothing whether
    // or not the lock refuses them. Near the ends of a command the lock cannot
    // be told from the bus, so a refusal that depends on it is checked only
    // where the wrapper is surely locked (halted).
    task apb_probe(bit surely_locked);
      bit [31:0] data;
      bit [31:0] held;
      bit [31:0] seen;
      bit slverr;
      string what;

      apb_item.new_command_weight = surely_locked;
      if (!apb_item.randomize()) begin
        error("APB probe: randomize() failed");
        return;
      end
      what = apb_item.sprint();
      if (apb_item.kind inside {APB_CONFIG_WRITE, APB_SPARE_OTHER_WRITE, APB_SPARE_TEST_WRITE})
        apb_item.data = register_value(int'(apb_item.index));
      if (apb_item.kind == APB_NEW_COMMAND) apb_item.data = 1;
      if (apb_item.kind == APB_STROBE_WRITE) read_reg(APB_ELEMENT_STAGE, held);
      apb.access(apb_item.write, apb_item.paddr_index(), apb_item.data, apb_item.strobe, data,
                 slverr);

      case (apb_item.kind)
        APB_ELEMENT_READ: check(data == wir, $sformatf("ELEMENT reads %08h, WIR %08h", data, wir));
        APB_STATUS_READ: check(!slverr, $sformatf("%s: PSLVERR on a read", what));
        APB_UNMAPPED_READ, APB_HIGH_READ:
        check(data == 0 && !slverr, $sformatf("%s: reads %08h, PSLVERR %0d", what, data, slverr));
        APB_CONFIG_WRITE, APB_NEW_COMMAND: begin
          if (surely_locked) check(slverr, $sformatf("%s: accepted while halted", what));
          if (slverr) note_refusal(what);
        end
        APB_SPARE_TEST_WRITE: begin
          if (surely_locked) check(slverr, $sformatf("%s: accepted while halted", what));
        end
        APB_SPARE_OTHER_WRITE: check(!slverr, $sformatf("%s: refused", what));
        APB_STROBE_WRITE: begin
          check(slverr, $sformatf("%s: accepted", what));
          read_reg(APB_ELEMENT_STAGE, seen);
          check(seen == held, $sformatf("%s: ELEMENT_STAGE %08h became %08h", what, held, seen));
        end
        APB_HIGH_WRITE: begin
          check(slverr, $sformatf("%s: accepted", what));
          read_reg(int'(REG_SIZE), seen);
          check(seen == 32'(cfg.size), $sformatf("%s: SIZE reads %08h", what, seen));
        end
        default: check(slverr, $sformatf("%s: accepted", what));
      endcase
    endtask

    task check_config();
      bit [31:0] data;
      read_reg(int'(REG_START_ADDR), data);
      sb.check(data == 32'(cfg.start_addr), $sformatf("START_ADDR reads %08h", data));
      read_reg(int'(REG_SIZE), data);
      sb.check(data == 32'(cfg.size), $sformatf("SIZE reads %08h", data));
      read_reg(int'(REG_MACRO), data);
      sb.check(data == 32'(cfg.macro), $sformatf("MACRO reads %08h", data));
      read_reg(int'(REG_MAX_PULSES), data);
      sb.check(data == {20'd0, cfg.soft_max, cfg.erase_max, cfg.prog_max}, $sformatf(
               "MAX_PULSES reads %08h", data));
    endtask

    task read_fail_regs(bit log_head, output zmb_fail_read r);
      int base = log_head ? int'(REG_LOG_ADDR) : int'(REG_ERR_ADDR);
      r = new();
      read_reg(base, r.addr_word);
      r.cycle = int'(apb.last_cycle);
      for (int i = 0; i < 3; i++) read_reg(base + 1 + i, r.data[i]);
      if (log_head) begin
        for (int i = 0; i < 3; i++) read_reg(int'(REG_LOG_EXP0) + i, r.expected[i]);
      end
    endtask

    // -------------------------------------------------------------------------
    // Element flow
    // -------------------------------------------------------------------------
    task start_element(element_t e, bit expect_refused = 0);
      bit slverr;
      foreach (monitors[m]) monitors[m].clear_mergeable();
      if (clear_log_each_element) begin
        control(CONTROL_LOG_CLEAR);
        last_fail = null;
      end
      popped.delete();
      err_reads.delete();
      pops_during_run = 0;
      all_fails.delete();
      halts = 0;
      irq_seen = 0;
      write_reg(APB_ELEMENT_STAGE, e);
      model.start(e, cfg);
      $display("ELEMENT %08h macro=%0d start=%05h size=%0d halt=%0d: %0d ops, refusal %0d @%0d", e,
               cfg.macro, cfg.start_addr, cfg.size, cfg.halt_mode, model.qops.size(),
               model.refusal, apb.vif.cycle);
      apb.write(APB_COMMAND, 1, slverr);
      sb.check(slverr == expect_refused, $sformatf("NEW_COMMAND PSLVERR %0d", slverr));
      if (expect_refused) begin
        refused_flag = 1;
        return;
      end
      wir = e;
      sb.lock_from.push_back(apb.last_cycle + 1);
      sb.lock_to.push_back(32'hFFFF_FFFF);
      sb.lock_seen.push_back(apb.last_cycle + 1);
      sb.lock_macro.push_back(int'(cfg.macro));
      sb.lock_spare.push_back(cfg.spare[cfg.macro]);
      lock_window = sb.lock_from.size() - 1;
    endtask

    // A pulse shorter than its width with only functional reads after it is
    // still running or split by them, so the model takes it once it is whole.
    // A halt in the middle of an erase op checks the model at such a point.
    function bit pulse_open(zmb_flash_monitor monitor, int index);
      zmb_pin_op op = monitor.ops[index];
      int width;
      if (op.kind == PIN_READ || model.cfg == null) return 0;
      if (op.kind == PIN_ERASE) width = model.cfg.erase_cycles();
      else if (model.step == STEP_SOFT_PULSE) width = model.cfg.soft_cycles();
      else width = model.cfg.prog_cycles();
      if (op.duration >= width) return 0;
      for (int i = index + 1; i < monitor.ops.size(); i++) if (!monitor.ops[i].functional) return 0;
      return 1;
    endfunction

    // Feed the test macro's new operations to the model
    function bit feed_model(bit allow_short);
      zmb_flash_monitor monitor = null;
      foreach (monitors[m]) begin
        if (monitors[m].macro == int'(cfg.macro)) monitor = monitors[m];
        else begin
          for (int i = consumed[monitors[m].macro]; i < monitors[m].ops.size(); i++)
          if (!monitors[m].ops[i].functional)
            error($sformatf(
                  "test operation on macro %0d: %s", monitors[m].macro, monitors[m].ops[i].sprint()
                  ));
          consumed[monitors[m].macro] = monitors[m].ops.size();
        end
      end
      if (monitor == null) return 1;
      for (int i = consumed[monitor.macro]; i < monitor.ops.size(); i++) begin
        string why;
        if (!allow_short && pulse_open(monitor, i)) return 1;
        consumed[monitor.macro] = i + 1;
        if (monitor.ops[i].functional) continue;
        if (!model.consume(monitor.ops[i], allow_short, why)) begin
          error(why);
          consumed[monitor.macro] = monitor.ops.size();
          return 0;
        end
      end
      return 1;
    endfunction

    // Skip every operation seen so far, for example after a reset
    function void skip_ops();
      foreach (monitors[m]) consumed[monitors[m].macro] = monitors[m].ops.size();
    endfunction

    task checkpoint(bit allow_short);
      ahb.quiesce();
      repeat (2 * geometry.t_acc + 4) @(negedge apb.vif.clk);
      sb.classify(int'(cfg.macro));
      void'(feed_model(allow_short));
      ahb.pause = 0;
    endtask

    task check_err(string where);
      zmb_fail_read r;
      read_fail_regs(0, r);
      if (model.fails.size() == 0 && last_fail == null) begin
        sb.check(!r.addr_word[31], $sformatf("%s: ERR_ADDR valid without a fail", where));
        return;
      end
      if (model.fails.size() != 0) last_fail = model.fails[$];
      sb.check(r.addr_word[31], $sformatf("%s: ERR_ADDR not valid", where));
      sb.check(last_fail.match_addr_word(r.addr_word) && last_fail.match_data(
               r.data[0], r.data[1], r.data[2]), $sformatf(
               "%s: ERR %s, expected %s", where, r.sprint(), last_fail.sprint()));
    endtask

    task wait_halt_or_finish(output bit [31:0] status);
      int unsigned last_busy_cycle = sb.lock_from[lock_window];
      forever begin
        bit [31:0] data;
        repeat ($urandom_range(poll_gap, 0)) @(negedge apb.vif.clk);
        read_reg(int'(REG_STATUS), status);
        if (status[STATUS_BUSY]) last_busy_cycle = apb.last_cycle;
        else if (lock_window >= 0 && sb.lock_to[lock_window] == 32'hFFFF_FFFF) begin
          sb.lock_to[lock_window]   = apb.last_cycle;
          sb.lock_seen[lock_window] = last_busy_cycle;
        end
        if (status[STATUS_FINISH] || status[STATUS_HALTED]) return;
        if (probe_apb && $urandom_range(3, 0) == 0) apb_probe(0);
        if (read_err_during_run && $urandom_range(1, 0) == 0) begin
          zmb_fail_read r;
          read_fail_regs(0, r);
          err_reads.push_back(r);
        end
        if (pop_during_run && $urandom_range(3, 0) == 0) begin
          zmb_fail_read r;
          read_fail_regs(1, r);
          if (r.addr_word[31]) begin
            control(CONTROL_LOG_POP);
            popped.push_back(r);
            pops_during_run++;
          end
        end
      end
    endtask

    // Halted: the element must stop right after a failing op
    task handle_halt();
      int seen_ops;
      halts++;
      checkpoint(0);
      for (int wait_round = 0; wait_round < 50 && model.step != STEP_NONE; wait_round++) begin
        repeat (20) @(negedge apb.vif.clk);
        checkpoint(0);
      end
      sb.check(model.halt_pending, "halted with no error-raising fail before it");
      check_err("halt");
      seen_ops = 0;
      foreach (monitors[m])
        if (monitors[m].macro == int'(cfg.macro)) seen_ops = monitors[m].ops.size();
      repeat (40) @(negedge apb.vif.clk);
      ahb.quiesce();
      sb.classify(int'(cfg.macro));
      foreach (monitors[m])
        if (monitors[m].macro == int'(cfg.macro))
          for (int i = seen_ops; i < monitors[m].ops.size(); i++)
            if (!monitors[m].ops[i].functional)
              error($sformatf("operation while halted: %s", monitors[m].ops[i].sprint()));
      ahb.pause = 0;
      if (probe_apb) repeat (2) apb_probe(1);
      model.resume();
      control(CONTROL_CONTINUE);
    endtask

    // Run an element to its end, continuing after every halt
    task run_element(element_t e, output bit [31:0] status);
      start_element(e);
      forever begin
        wait_halt_or_finish(status);
        if (status[STATUS_FINISH]) break;
        handle_halt();
      end
    endtask

    // -------------------------------------------------------------------------
    // Result checks at the end of an element
    // -------------------------------------------------------------------------
    task check_end(bit [31:0] status, end_code_e expected_code = END_OK, bit allow_short = 0);
      bit [31:0] data;
      bit [31:0] overflow;
      bit expected_error;
      end_code_e code;
      zmb_fail predicted[$];
      int next;

      checkpoint(allow_short);
      code = (model.refusal != END_OK) ? model.refusal : expected_code;
      if (code == END_OK || code == END_ABORTED)
        sb.check(model.complete() || code == END_ABORTED, $sformatf(
                 "element ended early, next: %s", model.expected_text()));
      sb.check(!model.halt_pending || !cfg.halt_mode || code == END_ABORTED,
               "finished without the halt due");

      // Status
      read_reg(int'(REG_STATUS), status);
      expected_error = model.error || (code != END_OK && code != END_ABORTED);
      sb.check(status[STATUS_FINISH], $sformatf("STATUS %08h: finish low", status));
      sb.check(status[STATUS_ERROR] == expected_error, $sformatf(
               "STATUS %08h: error %0d, expected %0d", status, status[STATUS_ERROR], expected_error
               ));
      sb.check(!status[STATUS_HALTED] && !status[STATUS_BUSY], $sformatf(
               "STATUS %08h: halted or busy at the end", status));
      sb.check(
          status[STATUS_REFUSED] == refused_flag, $sformatf(
          "STATUS %08h: refused %0d, expected %0d", status, status[STATUS_REFUSED], refused_flag));
      sb.check(status[STATUS_ABORTED] == (code == END_ABORTED), $sformatf(
               "STATUS %08h: aborted flag", status));
      sb.check(status[STATUS_TIMEOUT] == (code == END_TIMEOUT), $sformatf(
               "STATUS %08h: timeout flag", status));
      sb.check(status[11:8] == 4'(code), $sformatf(
               "STATUS %08h: end code %0d, expected %0d", status, status[11:8], code));

      // An abort that meets the last verify read may drop that op's result
      if (code == END_ABORTED) begin
        read_reg(int'(REG_HIST_BASE) + (model.last_bin < 0 ? 0 : model.last_bin), data);
        if (model.last_bin >= 0 && int'(data[23:0]) == hist[model.last_bin] +
            model.hist_delta[model.last_bin] - 1) begin
          $display("  NOTE: abort dropped the result of the last program op (histogram bin %0d)",
                   model.last_bin);
          model.hist_delta[model.last_bin]--;
        end
      end

      // ERR registers
      foreach (model.fails[i]) predicted.push_back(model.fails[i]);
      check_err("end");

      // ERR reads taken during the run: each one a predicted fail, in order
      next = 0;
      foreach (err_reads[i]) begin
        bit found = 0;
        if (!err_reads[i].addr_word[31]) continue;
        for (int k = next; k < predicted.size(); k++)
        if (predicted[k].match_addr_word(
                err_reads[i].addr_word
            ) && predicted[k].match_data(
                err_reads[i].data[0], err_reads[i].data[1], err_reads[i].data[2]
            )) begin
          found = 1;
          next  = k;
          break;
        end
        sb.check(found, $sformatf(
                 "ERR read during the run matches no later fail: %s", err_reads[i].sprint()));
      end

      // Fail log: drain it, then logged plus overflow must equal the fails
      read_reg(int'(REG_OVERFLOW), overflow);
      for (int guard = 0; guard <= LOG_DEPTH; guard++) begin
        zmb_fail_read r;
        read_fail_regs(1, r);
        if (!r.addr_word[31]) break;
        popped.push_back(r);
        control(CONTROL_LOG_POP);
      end
      sb.check(int'(status[16:12]) == popped.size() - pops_during_run, $sformatf(
               "STATUS log count %0d, drained %0d", status[16:12], popped.size() - pops_during_run
               ));
      sb.check(popped.size() + int'(overflow[23:0]) == predicted.size(), $sformatf(
               "fails lost or duplicated: logged %0d + overflow %0d, predicted %0d",
               popped.size(),
               overflow[23:0],
               predicted.size()
               ));
      next = 0;
      foreach (popped[i]) begin
        bit found = 0;
        for (int k = next; k < predicted.size(); k++) begin
          if (predicted[k].match_addr_word(
                  popped[i].addr_word
              ) && predicted[k].match_data(
                  popped[i].data[0], popped[i].data[1], popped[i].data[2]
              ) && predicted[k].match_expected(
                  popped[i].expected[0], popped[i].expected[1], popped[i].expected[2]
              )) begin
            found = 1;
            if (pops_during_run == 0)
              sb.check(k == i, $sformatf("log record %0d holds fail %0d", i, k));
            next = k + 1;
            break;
          end
          if (pops_during_run == 0) break;
        end
        sb.check(found, $sformatf(
                 "log record %0d %s matches no predicted fail", i, popped[i].sprint()));
      end
      foreach (predicted[i]) $display("  predicted fail %0d: %s", i, predicted[i].sprint());

      // Histogram
      foreach (hist[i]) hist[i] += model.hist_delta[i];
      for (int i = 0; i < HIST_BINS; i++) begin
        read_reg(int'(REG_HIST_BASE) + i, data);
        sb.check(data[23:0] == 24'(hist[i]), $sformatf(
                 "HIST%0d reads %0d, expected %0d", i, data[23:0], hist[i]));
        hist[i] = int'(data[23:0]);
      end

      // Element register and content state
      read_reg(int'(REG_ELEMENT), data);
      sb.check(data == wir, $sformatf("ELEMENT reads %08h, WIR %08h", data, wir));
      model.finish(code);
    endtask

    // -------------------------------------------------------------------------
    // Reports
    // -------------------------------------------------------------------------
    function void report_latency();
      string verdict;
      int limit = sb.idle_latency_worst + 4;
      if (sb.test_latency_count == 0) return;
      verdict = (sb.test_latency_worst <= limit && sb.idle_latency_count > 0) ? "PASS" : "FAIL";
      $display("TARGET func_read_latency idle=%0d worst=%0d limit=%0d reads=%0d %s",
               sb.idle_latency_worst, sb.test_latency_worst, limit, sb.test_latency_count, verdict);
      if (verdict != "PASS") error("functional read latency over L_idle + 4");
    endfunction

    function int functional_reads(zmb_flash_monitor monitor);
      int count = 0;
      foreach (monitor.ops[i]) count += monitor.ops[i].functional;
      return count;
    endfunction

    function void finish_test(string name);
      if (apb.pready_low != 0)
        $display("SCOREBOARD ERROR: PREADY low in %0d accesses", apb.pready_low);
      foreach (monitors[m])
      foreach (monitors[m].violations[i]) $display("MONITOR: %s", monitors[m].violations[i]);
      foreach (monitors[m])
      $display(
          "MONITOR macro %0d: %0d operations, %0d functional reads",
          monitors[m].macro,
          monitors[m].ops.size(),
          functional_reads(
              monitors[m]
          )
      );
      $display("SCOREBOARD %s: %0d checks, %0d errors, %0d AHB transfers", name, sb.checks,
               error_count(), ahb.done.size());
    endfunction
  endclass

endpackage
