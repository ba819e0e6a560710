// =============================================================================
// zmb_flash_pkg.sv: flash macro cell array, physics and faults
// =============================================================================

package zmb_flash_pkg;

  import zmb_pkg::*;

  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Threshold levels and references
  // ---------------------------------------------------------------------------
  localparam int VT_ERASED           = 20;
  localparam int VT_PROGRAMMED       = 80;
  localparam int VT_MAX              = 90;

  localparam int REF_OVER_ERASE      = 10;
  localparam int REF_ERASE_VERIFY    = 30;
  localparam int REF_READ            = 50;
  localparam int REF_PROGRAM_VERIFY  = 70;

  // Shift per full configured width
  localparam int PROGRAM_STEP        = 60;
  localparam int SOFT_STEP           = 15;
  localparam int ERASE_STEP          = 100;

  // ---------------------------------------------------------------------------
  // Fault parameter ranges
  // ---------------------------------------------------------------------------
  localparam int PROGRAM_DISTURB_MIN = REF_READ - VT_ERASED;        // 30
  localparam int PROGRAM_DISTURB_MAX = PROGRAM_STEP;                // 60
  localparam int ERASE_DISTURB_MIN   = VT_MAX - REF_READ + 1;       // 41
  localparam int ERASE_DISTURB_MAX   = VT_MAX - VT_ERASED;          // 70
  localparam int READ_DISTURB_MIN    = 8;
  localparam int READ_DISTURB_MAX    = (REF_READ - VT_ERASED) / 2;  // 15
  localparam int OVER_ERASE_MIN      = -40;
  localparam int OVER_ERASE_MAX      = 5;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef enum int {
    FLASH_READ,
    FLASH_PROGRAM,
    FLASH_SOFT_PROGRAM,
    FLASH_ERASE,
    FLASH_MASS_ERASE
  } flash_op_kind_e;

  typedef enum int {
    FAULT_GPD,
    FAULT_GED,
    FAULT_DPD,
    FAULT_DED,
    FAULT_RD,
    FAULT_OE,
    FAULT_SA
  } fault_kind_e;

  // ---------------------------------------------------------------------------
  // Completed macro operation
  // ---------------------------------------------------------------------------
  class zmb_flash_op;
    flash_op_kind_e  kind;
    int unsigned     macro_id;
    addr_t           addr;
    data_t           data;
    margin_e         margin;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    int unsigned     pulse_cycles;
    int unsigned     splits;
    bit              aborted;

    function string to_string();
      string text;
      text = $sformatf("macro %0d %s addr 0x%05h data 0x%018h", macro_id, kind.name(), addr, data);
      if (kind == FLASH_READ) text = {text, $sformatf(" margin %0d", margin)};
      else
        text = {
          text,
          $sformatf(" pulse %0d splits %0d%s", pulse_cycles, splits, aborted ? " aborted" : "")
        };
      return {text, $sformatf(" cycles %0d..%0d", start_cycle, end_cycle)};
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Fault description
  // ---------------------------------------------------------------------------
  class zmb_flash_fault;
    fault_kind_e kind;
    addr_t       victim_addr;
    int          victim_bit;
    addr_t       aggressor_addr;
    int          aggressor_bit;
    int          amount;
    int          floor;
    bit          stuck_value;

    // Program progress of the aggressor pulse already applied to the victim
    int          applied;

    function new(fault_kind_e fault_kind = FAULT_SA);
      kind = fault_kind;
    endfunction

    function bit is_disturb();
      return kind inside {FAULT_GPD, FAULT_GED, FAULT_DPD, FAULT_DED};
    endfunction

    function bit raises_victim();
      return kind inside {FAULT_GPD, FAULT_DPD, FAULT_RD};
    endfunction

    function string to_string();
      case (kind)
        FAULT_OE:
        return $sformatf("OE victim 0x%05h.%0d floor %0d", victim_addr, victim_bit, floor);
        FAULT_SA: return $sformatf("SA%0d victim 0x%05h.%0d", stuck_value, victim_addr, victim_bit);
        FAULT_RD:
        return $sformatf("RD victim 0x%05h.%0d amount %0d", victim_addr, victim_bit, amount);
        default:
        return $sformatf(
            "%s aggressor 0x%05h.%0d victim 0x%05h.%0d amount %0d",
            kind.name(),
            aggressor_addr,
            aggressor_bit,
            victim_addr,
            victim_bit,
            amount
        );
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One stored word
  // ---------------------------------------------------------------------------
  // Floor and pin arrays exist only in words that hold a fault victim, to
  // keep a full-size macro within a few tens of megabytes
  class zmb_flash_word;
    byte vt    [DATA_W];
    byte floor [    ];
    bit  pinned[    ];

    function new();
      foreach (vt[i]) vt[i] = byte'(VT_ERASED);
    endfunction

    function int floor_of(int bit_index);
      return (floor.size() == 0) ? VT_ERASED : int'(floor[bit_index]);
    endfunction

    function bit pinned_at(int bit_index);
      return (pinned.size() == 0) ? 1'b0 : pinned[bit_index];
    endfunction

    function void make_special();
      if (floor.size() != 0) return;
      floor  = new[DATA_W];
      pinned = new[DATA_W];
      foreach (floor[i]) begin
        floor[i]  = byte'(VT_ERASED);
        pinned[i] = 1'b0;
      end
    endfunction

    function bit is_default();
      foreach (vt[i]) if (vt[i] != VT_ERASED) return 1'b0;
      foreach (floor[i]) if (floor[i] != VT_ERASED || pinned[i]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Cell array of one macro
  // ---------------------------------------------------------------------------
  class zmb_flash_array;

    // geometry
    int unsigned              macro_id;
    int                       sector_bits;
    int                       row_bits;
    int                       col_bits;

    // configuration
    int unsigned              program_width;
    int unsigned              soft_width;
    int unsigned              erase_width;
    bit                       idle_x;
    bit                       expect_violations;
    bit                       log_enable;
    bit                       log_reads;

    // Cleared by a testbench whose design starts from random state, and set
    // once the design has seen a reset edge. While clear, the pins are ignored.
    bit                       checks_armed;

    // stuck-busy fault: busy stays high after the next program pulse falls
    bit                       stuck_busy_after_program;
    bit                       busy_stuck;

    // counters
    longint unsigned          cycle;
    int unsigned              reads;
    int unsigned              read_cycles;
    int unsigned              reads_by_margin          [4];
    int unsigned              program_pulses;
    int unsigned              program_cycles;
    int unsigned              soft_pulses;
    int unsigned              soft_cycles;
    int unsigned              erase_pulses;
    int unsigned              erase_cycles;
    int unsigned              recovery_cycles;
    int unsigned              aborted_ops;
    int unsigned              protocol_errors;
    string                    violations               [$];

    // operation log
    zmb_flash_op              op_log                   [$];
    event                     op_logged;

    // state
    protected zmb_flash_word  store[int unsigned];
    protected zmb_flash_fault faults                   [$];

    // open pulse
    protected bit             pulse_open;
    protected bit             pulse_pending;
    protected zmb_flash_op    pulse;
    protected int unsigned    pulse_width;

    // last over-erase check read, for soft program recognition
    protected bit             check_valid;
    protected data_t          check_words[int unsigned];
    protected addr_t          check_addr;
    protected data_t          check_data;

    function new(int unsigned macro_index = 0, int sector_field = 6, int row_field = 7,
                 int column_field = 4);
      macro_id                 = macro_index;
      sector_bits              = sector_field;
      row_bits                 = row_field;
      col_bits                 = column_field;
      idle_x                   = 1'b1;
      expect_violations        = 1'b0;
      log_enable               = 1'b1;
      log_reads                = 1'b1;
      checks_armed             = 1'b1;
      stuck_busy_after_program = 1'b0;
      busy_stuck               = 1'b0;
      set_widths();
      clear_counters();
    endfunction

    // -------------------------------------------------------------------------
    // Configuration and counters
    // -------------------------------------------------------------------------
    function void set_widths(int unsigned program_length = 512, int unsigned soft_length = 128,
                             int unsigned erase_length = 65536);
      program_width = (program_length == 0) ? 1 : program_length;
      soft_width    = (soft_length == 0) ? 1 : soft_length;
      erase_width   = (erase_length == 0) ? 1 : erase_length;
    endfunction

    function void clear_counters();
      reads       = 0;
      read_cycles = 0;
      foreach (reads_by_margin[i]) reads_by_margin[i] = 0;
      program_pulses  = 0;
      program_cycles  = 0;
      soft_pulses     = 0;
      soft_cycles     = 0;
      erase_pulses    = 0;
      erase_cycles    = 0;
      recovery_cycles = 0;
      aborted_ops     = 0;
      protocol_errors = 0;
      violations.delete();
    endfunction

    function void violation(string text);
      protocol_errors++;
      violations.push_back(text);
      if (expect_violations) $display("flash model %0d: expected violation: %s", macro_id, text);
      else $error("flash model %0d: protocol violation: %s", macro_id, text);
    endfunction

    // -------------------------------------------------------------------------
    // Geometry
    // -------------------------------------------------------------------------
    function int unsigned words();
      return 1 << (sector_bits + row_bits + col_bits);
    endfunction

    function bit in_range(addr_t addr);
      return (addr >> (sector_bits + row_bits + col_bits)) == 0;
    endfunction

    function int unsigned word_index(addr_t addr);
      return 32'(addr) & (words() - 1);
    endfunction

    function int unsigned sector_of(addr_t addr);
      return word_index(addr) >> (row_bits + col_bits);
    endfunction

    function int unsigned row_of(addr_t addr);
      return (32'(addr) >> col_bits) & ((1 << row_bits) - 1);
    endfunction

    function int unsigned column_of(addr_t addr);
      return 32'(addr) & ((1 << col_bits) - 1);
    endfunction

    function addr_t make_addr(int unsigned sector, int unsigned row, int unsigned column);
      return addr_t'((sector << (row_bits + col_bits)) | (row << col_bits) | column);
    endfunction

    // -------------------------------------------------------------------------
    // Cell access
    // -------------------------------------------------------------------------
    protected function zmb_flash_word word_of(addr_t addr);
      int unsigned index = word_index(addr);
      if (!store.exists(index)) store[index] = new();
      return store[index];
    endfunction

    function int get_vt(addr_t addr, int bit_index);
      int unsigned index = word_index(addr);
      if (!store.exists(index)) return VT_ERASED;
      return store[index].vt[bit_index];
    endfunction

    function void set_vt(addr_t addr, int bit_index, int vt);
      zmb_flash_word word = word_of(addr);
      if (vt > 127) vt = 127;
      if (vt < -128) vt = -128;
      if (!word.pinned_at(bit_index)) word.vt[bit_index] = byte'(vt);
    endfunction

    protected function void raise_cell(zmb_flash_word word, int bit_index, int shift);
      int level = word.vt[bit_index];
      if (word.pinned_at(bit_index) || shift <= 0 || level >= VT_MAX) return;
      level += shift;
      word.vt[bit_index] = byte'((level > VT_MAX) ? VT_MAX : level);
    endfunction

    // Erase and erase disturb never push a cell below its floor nor raise it
    protected function void lower_cell(zmb_flash_word word, int bit_index, int shift);
      int level = word.vt[bit_index];
      int floor = word.floor_of(bit_index);
      if (word.pinned_at(bit_index) || shift <= 0 || level <= floor) return;
      level -= shift;
      word.vt[bit_index] = byte'((level < floor) ? floor : level);
    endfunction

    function data_t sense(addr_t addr, margin_e margin);
      data_t value;
      int    vt;
      for (int i = 0; i < DATA_W; i++) begin
        vt = get_vt(addr, i);
        case (margin)
          MARGIN_NORMAL:         value[i] = (vt < REF_READ);
          MARGIN_PROGRAM_VERIFY: value[i] = (vt < REF_PROGRAM_VERIFY);
          MARGIN_ERASE_VERIFY:   value[i] = (vt < REF_ERASE_VERIFY);
          default:               value[i] = (vt >= REF_OVER_ERASE);
        endcase
      end
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Backdoor
    // -------------------------------------------------------------------------
    function void load_word(addr_t addr, data_t data);
      zmb_flash_word word = word_of(addr);
      for (int i = 0; i < DATA_W; i++) begin
        if (!word.pinned_at(i)) word.vt[i] = byte'(data[i] ? word.floor_of(i) : VT_PROGRAMMED);
      end
    endfunction

    function data_t peek(addr_t addr, margin_e margin = MARGIN_NORMAL);
      return sense(addr, margin);
    endfunction

    function void erase_all();
      int unsigned keys[$];
      foreach (store[index]) keys.push_back(index);
      foreach (keys[k]) begin
        zmb_flash_word word = store[keys[k]];
        for (int i = 0; i < DATA_W; i++) begin
          if (!word.pinned_at(i)) word.vt[i] = byte'(word.floor_of(i));
        end
        if (word.is_default()) store.delete(keys[k]);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Faults
    // -------------------------------------------------------------------------
    function void add_fault(zmb_flash_fault fault);
      zmb_flash_word word = word_of(fault.victim_addr);
      case (fault.kind)
        FAULT_OE: begin
          word.make_special();
          word.floor[fault.victim_bit] = byte'(fault.floor);
        end
        FAULT_SA: begin
          word.make_special();
          word.vt[fault.victim_bit]     = byte'(fault.stuck_value ? VT_ERASED : VT_PROGRAMMED);
          word.pinned[fault.victim_bit] = 1'b1;
        end
        default: ;
      endcase
      faults.push_back(fault);
    endfunction

    function void clear_faults();
      foreach (faults[f]) begin
        zmb_flash_word word = word_of(faults[f].victim_addr);
        if (word.floor.size() != 0) begin
          word.floor[faults[f].victim_bit]  = byte'(VT_ERASED);
          word.pinned[faults[f].victim_bit] = 1'b0;
        end
      end
      faults.delete();
    endfunction

    function int fault_count();
      return faults.size();
    endfunction

    function zmb_flash_fault draw_fault(fault_kind_e kind, int first_sector = 0,
                                        int sector_count = 0);
      zmb_flash_fault fault = new(kind);
      int unsigned    sector;
      int unsigned    row;
      int unsigned    column;
      int unsigned    bit_index;
      int unsigned    cells_per_row;
      int unsigned    pick;

      if (sector_count <= 0) sector_count = (1 << sector_bits) - first_sector;
      sector               = first_sector + $urandom_range(sector_count - 1, 0);
      row                  = $urandom_range((1 << row_bits) - 1, 0);
      column               = $urandom_range((1 << col_bits) - 1, 0);
      bit_index            = $urandom_range(DATA_W - 1, 0);
      fault.aggressor_addr = make_addr(sector, row, column);
      fault.aggressor_bit  = bit_index;
      fault.victim_addr    = fault.aggressor_addr;
      fault.victim_bit     = bit_index;
      cells_per_row        = DATA_W << col_bits;

      case (kind)
        // any other cell of the word line
        FAULT_GPD: begin
          pick = $urandom_range(cells_per_row - 2, 0);
          if (pick >= column * DATA_W + bit_index) pick++;
          fault.victim_addr = make_addr(sector, row, pick / DATA_W);
          fault.victim_bit  = pick % DATA_W;
          fault.amount      = $urandom_range(PROGRAM_DISTURB_MAX, PROGRAM_DISTURB_MIN);
        end

        // word line, outside the aggressor word
        FAULT_GED: begin
          pick = $urandom_range(cells_per_row - DATA_W - 1, 0);
          if (pick >= column * DATA_W) pick += DATA_W;
          fault.victim_addr = make_addr(sector, row, pick / DATA_W);
          fault.victim_bit  = pick % DATA_W;
          fault.amount      = $urandom_range(ERASE_DISTURB_MAX, ERASE_DISTURB_MIN);
        end

        // bit line, another row
        FAULT_DPD, FAULT_DED: begin
          pick = $urandom_range((1 << row_bits) - 2, 0);
          if (pick >= row) pick++;
          fault.victim_addr = make_addr(sector, pick, column);
          fault.amount = (kind == FAULT_DPD) ?
              $urandom_range(PROGRAM_DISTURB_MAX, PROGRAM_DISTURB_MIN) :
              $urandom_range(ERASE_DISTURB_MAX, ERASE_DISTURB_MIN);
        end

        FAULT_RD: fault.amount = $urandom_range(READ_DISTURB_MAX, READ_DISTURB_MIN);
        FAULT_OE:
        fault.floor = OVER_ERASE_MIN + int'($urandom_range(OVER_ERASE_MAX - OVER_ERASE_MIN, 0));
        default: fault.stuck_value = 1'($urandom_range(1, 0));
      endcase
      return fault;
    endfunction

    // -------------------------------------------------------------------------
    // Operation log
    // -------------------------------------------------------------------------
    protected function void log_op(zmb_flash_op op);
      if (!log_enable || (op.kind == FLASH_READ && !log_reads)) return;
      op_log.push_back(op);
      ->op_logged;
    endfunction

    // -------------------------------------------------------------------------
    // Read access
    // -------------------------------------------------------------------------
    // Sensing happens before the read disturb of this access
    function data_t read_access(addr_t addr, margin_e margin, longint unsigned start_cycle,
                                int unsigned access_cycles);
      zmb_flash_op op = new();
      data_t       value;

      // a read of the word ends a split program that was never resumed
      if (pulse_open && pulse_pending && word_index(pulse.addr) == word_index(addr)) begin
        close_pulse(1'b1);
      end
      value = sense(addr, margin);

      foreach (faults[f]) begin
        if (faults[f].kind == FAULT_RD && word_index(faults[f].victim_addr) == word_index(addr))
          raise_cell(word_of(addr), faults[f].victim_bit, faults[f].amount);
      end

      if (margin == MARGIN_OVER_ERASE) begin
        check_valid = 1'b1;
        check_addr  = addr;
        check_data  = value;
        check_words[word_index(addr)] = value;
      end

      reads++;
      read_cycles += access_cycles;
      reads_by_margin[margin]++;

      op.kind        = FLASH_READ;
      op.macro_id    = macro_id;
      op.addr        = addr;
      op.data        = value;
      op.margin      = margin;
      op.start_cycle = start_cycle;
      op.end_cycle   = start_cycle + longint'(access_cycles) - 1;
      log_op(op);
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Pulses
    // -------------------------------------------------------------------------
    protected function int progress(int step, int unsigned elapsed, int unsigned width);
      return int'((longint'(step) * longint'(elapsed)) / longint'(width));
    endfunction

    protected function void close_pulse(bit aborted);
      pulse.aborted = aborted;
      if (aborted) aborted_ops++;
      case (pulse.kind)
        FLASH_PROGRAM: begin
          program_pulses++;
          program_cycles += pulse.pulse_cycles;
        end
        FLASH_SOFT_PROGRAM: begin
          soft_pulses++;
          soft_cycles += pulse.pulse_cycles;
        end
        default: begin
          erase_pulses++;
          erase_cycles += pulse.pulse_cycles;
        end
      endcase
      pulse_open    = 1'b0;
      pulse_pending = 1'b0;
      log_op(pulse);
    endfunction

    function void close_pending();
      if (pulse_open && pulse_pending) close_pulse(1'b1);
    endfunction

    protected function void open_pulse(flash_op_kind_e kind, addr_t addr, data_t data,
                                       longint unsigned start_cycle);
      pulse              = new();
      pulse.kind         = kind;
      pulse.macro_id     = macro_id;
      pulse.addr         = addr;
      pulse.data         = data;
      pulse.margin       = MARGIN_NORMAL;
      pulse.start_cycle  = start_cycle;
      pulse.end_cycle    = start_cycle;
      pulse.pulse_cycles = 0;
      pulse.splits       = 0;
      pulse_open         = 1'b1;
      pulse_pending      = 1'b0;
      check_valid        = 1'b0;
      check_words.delete();
      foreach (faults[f]) faults[f].applied = 0;
    endfunction

    // Program rises: continue a split pulse or start a new one
    function void program_begin(addr_t addr, data_t data, longint unsigned start_cycle);
      bit is_soft;
      if (pulse_open && pulse_pending && (pulse.kind inside {FLASH_PROGRAM, FLASH_SOFT_PROGRAM}) &&
          pulse.addr == addr && pulse.data == data) begin
        pulse.splits++;
        pulse_pending = 1'b0;
        return;
      end
      close_pending();
      is_soft = check_words.exists(word_index(addr)) && check_words[word_index(addr)] == data &&
          !(&data);
      open_pulse(is_soft ? FLASH_SOFT_PROGRAM : FLASH_PROGRAM, addr, data, start_cycle);
      pulse_width = is_soft ? soft_width : program_width;
    endfunction

    // Program falls after active_cycles under the strobe
    function void program_end(int unsigned active_cycles, longint unsigned last_cycle);
      zmb_flash_word word;
      int unsigned   previous;
      int unsigned   total;
      int            step;
      int            shift;
      bit            is_soft;

      if (!pulse_open) return;
      is_soft = (pulse.kind == FLASH_SOFT_PROGRAM);
      step = is_soft ? SOFT_STEP : PROGRAM_STEP;
      previous = pulse.pulse_cycles;
      total = previous + active_cycles;
      pulse.pulse_cycles = total;
      pulse.end_cycle = last_cycle;

      // cells of the word
      word = word_of(pulse.addr);
      shift = progress(step, total, pulse_width) - progress(step, previous, pulse_width);
      for (int i = 0; i < DATA_W; i++) begin
        if (!pulse.data[i]) raise_cell(word, i, shift);
      end

      // disturb victims, never from a soft program
      foreach (faults[f]) begin
        zmb_flash_fault fault = faults[f];
        zmb_flash_word  victim;
        int             reached;
        bit             aggressor_programmed;

        aggressor_programmed = fault.is_disturb() && !pulse.data[fault.aggressor_bit] &&
            word_index(fault.aggressor_addr) == word_index(pulse.addr);
        if (is_soft || !aggressor_programmed) continue;
        victim  = word_of(fault.victim_addr);
        reached = progress(fault.amount, total, pulse_width);
        if (fault.raises_victim()) raise_cell(victim, fault.victim_bit, reached - fault.applied);
        else lower_cell(victim, fault.victim_bit, reached - fault.applied);
        fault.applied = reached;
      end

      if (total >= pulse_width) close_pulse(1'b0);
      else pulse_pending = 1'b1;
    endfunction

    function void erase_begin(addr_t addr, bit mass, longint unsigned start_cycle);
      close_pending();
      open_pulse(mass ? FLASH_MASS_ERASE : FLASH_ERASE, addr, '1, start_cycle);
      pulse_width = erase_width;
    endfunction

    // One active stretch of an erase, ended by suspend or by the strobe falling
    function void erase_segment(int unsigned active_cycles, longint unsigned last_cycle);
      int unsigned previous;
      int unsigned total;
      int          shift;
      int unsigned keys     [$];
      int unsigned sector;

      if (!pulse_open || active_cycles == 0) return;
      previous           = pulse.pulse_cycles;
      total              = previous + active_cycles;
      pulse.pulse_cycles = total;
      pulse.end_cycle    = last_cycle;
      shift              = progress(ERASE_STEP, total, pulse_width);
      shift              = shift - progress(ERASE_STEP, previous, pulse_width);
      sector             = sector_of(pulse.addr);

      // words never written sit at the erased floor already
      foreach (store[index]) begin
        if (pulse.kind == FLASH_MASS_ERASE || (index >> (row_bits + col_bits)) == sector)
          keys.push_back(index);
      end
      foreach (keys[k]) begin
        zmb_flash_word word = store[keys[k]];
        for (int i = 0; i < DATA_W; i++) lower_cell(word, i, shift);
        if (word.is_default()) store.delete(keys[k]);
      end
    endfunction

    function void erase_suspended();
      if (pulse_open) pulse.splits++;
    endfunction

    function void erase_end(longint unsigned last_cycle);
      if (!pulse_open) return;
      if (pulse.pulse_cycles > 0) pulse.end_cycle = last_cycle;
      close_pulse(pulse.pulse_cycles < pulse_width);
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Registered macros
  // ---------------------------------------------------------------------------
  zmb_flash_array flash_macros[MAX_MACROS];

endpackage
