// =============================================================================
// zmb_stim_pkg.sv: transaction classes of the top-level testbenches
// =============================================================================

package zmb_stim_pkg;

  import zmb_pkg::*;

  // Each class is randomized once per transaction. The coverage simulator
  // solves every call with an external solver, so the fields are kept narrow
  // and few, a dist weight of 0 rules a kind out instead of a hard constraint
  // against the drawn kind, and bus noise is drawn by $urandom.

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  class zmb_geometry;
    int n_macros;
    int sector_bits;
    int row_bits;
    int col_bits;
    int t_acc;
    int watchdog_limit;

    function new(int n_macros, int sector_bits, int row_bits, int col_bits, int t_acc,
                 int watchdog_limit);
      this.n_macros       = n_macros;
      this.sector_bits    = sector_bits;
      this.row_bits       = row_bits;
      this.col_bits       = col_bits;
      this.t_acc          = t_acc;
      this.watchdog_limit = watchdog_limit;
    endfunction

    function int offset_bits();
      return row_bits + col_bits;
    endfunction

    function int addr_bits();
      return sector_bits + row_bits + col_bits;
    endfunction

    function int sectors();
      return 1 << sector_bits;
    endfunction

    function int words_per_sector();
      return 1 << offset_bits();
    endfunction

    function int words();
      return 1 << addr_bits();
    endfunction

    function int sector_of(bit [16:0] addr);
      return int'(addr >> offset_bits());
    endfunction

    function bit [16:0] address(int sector, int row, int column);
      return 17'((sector << offset_bits()) | (row << col_bits) | column);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // March element
  // ---------------------------------------------------------------------------
  typedef enum bit [2:0] {
    ELEMENT_ERASE,
    ELEMENT_MASS_ERASE,
    ELEMENT_WRITE,
    ELEMENT_READ,
    ELEMENT_FREE,
    ELEMENT_RESERVED_OP,
    ELEMENT_ERASE_MIXED,
    ELEMENT_BACKGROUND_RANGE
  } element_kind_e;

  class zmb_element_item;
    // Mix
    int unsigned              erase_weight          = 4;
    int unsigned              mass_erase_weight     = 1;
    int unsigned              write_weight          = 6;
    int unsigned              read_weight           = 4;
    int unsigned              free_weight           = 3;
    int unsigned              reserved_weight       = 1;
    int unsigned              mixed_weight          = 1;
    int unsigned              background_weight     = 1;

    // Content of the range as the engine model keeps it. A read element on
    // data content reads back the stored word, given as {background, invert}.
    bit                       content_unknown;
    int                       stored_codes     [$];

    rand element_kind_e       kind;
    rand bit                  down;
    rand bit            [1:0] op_count_m1;
    rand bit            [2:0] op0;
    rand bit            [2:0] op1;
    rand bit            [2:0] op2;
    rand bit            [2:0] op3;
    rand bit            [3:0] background;
    rand bit                  invert;
    rand bit            [1:0] count_mode;
    rand bit                  column_fast;
    rand bit                  mass_erase;

    bit                 [7:0] elem_id;
    element_t                 element;

    // A program on unknown content is refused, so such a range is erased or
    // read first
    constraint mix_c {
      kind dist {
        ELEMENT_ERASE            := erase_weight,
        ELEMENT_MASS_ERASE       := mass_erase_weight,
        ELEMENT_WRITE            := content_unknown ? 0 : write_weight,
        ELEMENT_READ             := read_weight,
        ELEMENT_FREE             := free_weight,
        ELEMENT_RESERVED_OP      := reserved_weight,
        ELEMENT_ERASE_MIXED      := mixed_weight,
        ELEMENT_BACKGROUND_RANGE := background_weight
      };
    }

    // Legal kinds
    constraint legal_fields_c {
      kind inside {ELEMENT_ERASE, ELEMENT_MASS_ERASE, ELEMENT_WRITE, ELEMENT_READ, ELEMENT_FREE} ->
      count_mode != 2'(COUNT_RESERVED) && background <= 7;
    }

    constraint erase_c {
      kind == ELEMENT_ERASE -> op_count_m1 == 0 && op0 == OP_ERASE && !mass_erase;
    }

    constraint mass_erase_c {
      kind == ELEMENT_MASS_ERASE -> op_count_m1 == 0 && op0 == OP_ERASE && mass_erase;
    }

    constraint write_c {
      kind == ELEMENT_WRITE ->
      op_count_m1 inside {[1 : 2]} && op0 == OP_READ1 && op1 == OP_PROGRAM && op2 == OP_READ0;
    }

    constraint read_c {
      kind == ELEMENT_READ -> op_count_m1 <= 1 && op0 == OP_READ0 && op1 == OP_READ0;
      (kind == ELEMENT_READ && stored_codes.size() != 0) ->
      {background, invert} inside {stored_codes};
    }

    constraint free_c {
      kind == ELEMENT_FREE ->
      op0 <= 3 && (op_count_m1 < 1 || op1 <= 3) &&
          (op_count_m1 < 2 || op2 <= 3) && (op_count_m1 < 3 || op3 <= 3);
    }

    // Error kinds, each refused with its own end code
    constraint reserved_op_c {
      kind == ELEMENT_RESERVED_OP ->
      op0 > 3 || (op_count_m1 >= 1 && op1 > 3) ||
          (op_count_m1 >= 2 && op2 > 3) || (op_count_m1 == 3 && op3 > 3) ||
          count_mode == 2'(COUNT_RESERVED);
    }

    constraint erase_mixed_c {
      kind == ELEMENT_ERASE_MIXED ->
      op_count_m1 >= 1 && count_mode != 2'(COUNT_RESERVED) &&
          op0 <= 3 && op1 <= 3 && (op_count_m1 < 2 || op2 <= 3) && (op_count_m1 < 3 || op3 <= 3) &&
          (op0 == OP_ERASE || op1 == OP_ERASE || (op_count_m1 >= 2 && op2 == OP_ERASE) ||
           (op_count_m1 == 3 && op3 == OP_ERASE));
    }

    constraint background_range_c {
      kind == ELEMENT_BACKGROUND_RANGE ->
      background > 7 && count_mode != 2'(COUNT_RESERVED) &&
          op0 <= 3 && (op_count_m1 < 1 || op1 <= 2) && (op_count_m1 < 2 || op2 <= 2) &&
          (op_count_m1 < 3 || op3 <= 2) && (op_count_m1 == 0 || op0 <= 2);
    }

    // Draw one kind alone. A rule on the kind beside the dist would meet a
    // kind already drawn in the coverage simulator, which draws dists first.
    function void only(element_kind_e wanted);
      erase_weight      = wanted == ELEMENT_ERASE;
      mass_erase_weight = wanted == ELEMENT_MASS_ERASE;
      write_weight      = wanted == ELEMENT_WRITE;
      read_weight       = wanted == ELEMENT_READ;
      free_weight       = wanted == ELEMENT_FREE;
      reserved_weight   = wanted == ELEMENT_RESERVED_OP;
      mixed_weight      = wanted == ELEMENT_ERASE_MIXED;
      background_weight = wanted == ELEMENT_BACKGROUND_RANGE;
    endfunction

    function void post_randomize();
      element             = '0;
      element.down        = down;
      element.op_count_m1 = op_count_m1;
      element.op[0]       = op0;
      element.op[1]       = op1;
      element.op[2]       = op2;
      element.op[3]       = op3;
      element.background  = background;
      element.invert      = invert;
      element.count_mode  = count_mode_e'(count_mode);
      element.column_fast = column_fast;
      element.mass_erase  = mass_erase;
      element.elem_id     = elem_id;
    endfunction

    function string sprint();
      return $sformatf("%s element %08h", kind.name(), element);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Test range: macro, start address and size
  // ---------------------------------------------------------------------------
  typedef enum bit [2:0] {
    RANGE_KEEP,
    RANGE_LEGAL,
    RANGE_BAD_MACRO,
    RANGE_ZERO_SIZE,
    RANGE_UNALIGNED,
    RANGE_OUTSIDE,
    RANGE_OVERRUN
  } range_kind_e;

  class zmb_range_item;
    int                      n_macros;
    int                      sectors;
    int                      offset_bits;
    int                      words_per_sector;
    int                      sector_limit;

    // Mix
    int unsigned             keep_weight       = 60;
    int unsigned             legal_weight      = 16;
    int unsigned             bad_macro_weight  = 1;
    int unsigned             zero_size_weight  = 1;
    int unsigned             unaligned_weight  = 1;
    int unsigned             outside_weight    = 1;
    int unsigned             overrun_weight    = 1;

    // Range in force, kept by a RANGE_KEEP draw
    bit                      range_known;
    bit               [ 1:0] macro_now;
    bit               [16:0] start_now;
    bit               [ 6:0] size_now;

    rand range_kind_e        kind;
    rand bit          [ 1:0] macro;
    rand bit          [11:0] first_sector;
    rand bit          [10:0] offset;
    rand bit          [ 6:0] size;

    bit               [16:0] start_addr;

    function new(zmb_geometry geometry);
      n_macros         = geometry.n_macros;
      sectors          = geometry.sectors();
      offset_bits      = geometry.offset_bits();
      words_per_sector = geometry.words_per_sector();
      sector_limit     = 1 << (ADDR_W - offset_bits);
    endfunction

    constraint mix_c {
      kind dist {
        RANGE_KEEP      := range_known ? keep_weight : 0,
        RANGE_LEGAL     := legal_weight,
        RANGE_BAD_MACRO := bad_macro_weight,
        RANGE_ZERO_SIZE := zero_size_weight,
        RANGE_UNALIGNED := unaligned_weight,
        RANGE_OUTSIDE   := outside_weight,
        RANGE_OVERRUN   := overrun_weight
      };
    }

    constraint fields_c {
      first_sector < sector_limit;
      offset < words_per_sector;
    }

    constraint legal_c {
      kind == RANGE_LEGAL ->
      macro < n_macros && first_sector < sectors && offset == 0 &&
          size >= 1 && first_sector + size <= sectors;
    }

    constraint bad_macro_c {
      kind == RANGE_BAD_MACRO ->
      macro >= n_macros && first_sector < sectors && offset == 0 &&
          size >= 1 && first_sector + size <= sectors;
    }

    constraint zero_size_c {
      kind == RANGE_ZERO_SIZE ->
      macro < n_macros && first_sector < sectors && offset == 0 && size == 0;
    }

    constraint unaligned_c {
      kind == RANGE_UNALIGNED ->
      macro < n_macros && first_sector < sectors && offset != 0 &&
          size >= 1 && first_sector + size <= sectors;
    }

    constraint outside_c {
      kind == RANGE_OUTSIDE ->
      macro < n_macros && first_sector >= sectors && offset == 0 && size >= 1;
    }

    constraint overrun_c {
      kind == RANGE_OVERRUN ->
      macro < n_macros && first_sector < sectors && offset == 0 && first_sector + size > sectors;
    }

    function void post_randomize();
      if (kind == RANGE_KEEP) begin
        macro      = macro_now;
        start_addr = start_now;
        size       = size_now;
      end else start_addr = 17'((int'(first_sector) << offset_bits) | int'(offset));
      range_known = 1;
      macro_now   = macro;
      start_now   = start_addr;
      size_now    = size;
    endfunction

    function string sprint();
      return $sformatf("%s macro %0d start %05h size %0d", kind.name(), macro, start_addr, size);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Wrapper settings: halt mode, pulse widths, maximum counts, spare map
  // ---------------------------------------------------------------------------
  typedef enum bit [1:0] {
    SPARE_KEEP,
    SPARE_ALL,
    SPARE_RANDOM
  } spare_kind_e;

  class zmb_settings_item;
    int                      sectors;
    bit               [15:0] reach;

    // Mix
    int unsigned             halt_weight         = 1;
    int unsigned             continue_weight     = 3;
    int unsigned             spare_keep_weight   = 12;
    int unsigned             spare_all_weight    = 4;
    int unsigned             spare_random_weight = 1;

    // Short widths and counts keep a test fast
    int unsigned             prog_width_max      = 12;
    int unsigned             soft_width_max      = 6;
    int unsigned             erase_width_max     = 4;
    int unsigned             prescale_max        = 3;
    int unsigned             count_max           = 3;

    rand bit                 halt_mode;
    rand bit          [ 4:0] prog_width;
    rand bit          [ 4:0] soft_width;
    rand bit          [ 4:0] erase_width;
    rand bit          [ 4:0] erase_prescale;
    rand bit          [ 3:0] prog_max;
    rand bit          [ 3:0] erase_max;
    rand bit          [ 3:0] soft_max;
    rand spare_kind_e        spare_kind;
    rand bit          [15:0] spare_bits;

    // A random map reaches the first 16 sectors at most
    function new(zmb_geometry geometry);
      sectors = geometry.sectors();
      reach   = (sectors >= 16) ? 16'hFFFF : 16'((1 << sectors) - 1);
    endfunction

    constraint halt_c {
      halt_mode dist {
        1 := halt_weight,
        0 := continue_weight
      };
    }

    // A width or count of 0 acts as 1
    constraint widths_c {
      prog_width <= prog_width_max;
      soft_width <= soft_width_max;
      erase_width <= erase_width_max;
      erase_prescale <= prescale_max;
    }

    constraint counts_c {
      prog_max <= count_max;
      erase_max <= count_max;
      soft_max <= count_max;
    }

    constraint spare_c {
      spare_kind dist {
        SPARE_KEEP   := spare_keep_weight,
        SPARE_ALL    := spare_all_weight,
        SPARE_RANDOM := spare_random_weight
      };
      (spare_bits & ~reach) == 0;
    }

    // Spare map after the draw, from the map in force
    function bit [63:0] spare_map(bit [63:0] map_now);
      case (spare_kind)
        SPARE_ALL:    return (sectors >= 64) ? '1 : (64'(1) << sectors) - 1;
        SPARE_RANDOM: return 64'(spare_bits);
        default:      return map_now;
      endcase
    endfunction

    function string sprint();
      return $sformatf(
          "halt %0d widths %0d/%0d/%0dx%0d max %0d/%0d/%0d spare %s %04h",
          halt_mode,
          prog_width,
          soft_width,
          erase_width,
          erase_prescale + 1,
          prog_max,
          erase_max,
          soft_max,
          spare_kind.name(),
          spare_bits
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Macro fault
  // ---------------------------------------------------------------------------
  class zmb_fault_item;
    int rows;
    int columns;
    int col_bits;
    int offset_bits;
    int sectors[$];
    int sector_count;

    // Parameter ranges of the flash model
    int program_min = zmb_flash_pkg::PROGRAM_DISTURB_MIN;
    int program_max = zmb_flash_pkg::PROGRAM_DISTURB_MAX;
    int erase_min = zmb_flash_pkg::ERASE_DISTURB_MIN;
    int erase_max = zmb_flash_pkg::ERASE_DISTURB_MAX;
    int read_min = zmb_flash_pkg::READ_DISTURB_MIN;
    int read_max = zmb_flash_pkg::READ_DISTURB_MAX;
    int depth_max = zmb_flash_pkg::OVER_ERASE_MAX - zmb_flash_pkg::OVER_ERASE_MIN;

    // Mix
    int unsigned inject_weight = 1;
    int unsigned skip_weight = 0;
    int unsigned stuck_weight = 1;
    int unsigned over_erase_weight = 0;
    int unsigned read_weight = 0;
    int unsigned gate_prog_weight = 0;
    int unsigned gate_erase_weight = 0;
    int unsigned drain_prog_weight = 0;
    int unsigned drain_erase_weight = 0;

    rand bit inject;
    rand zmb_flash_pkg::fault_kind_e kind;
    rand bit [5:0] sector_pick;
    rand bit [6:0] victim_row;
    rand bit [3:0] victim_column;
    rand bit [6:0] victim_bit;
    rand bit [6:0] aggressor_row;
    rand bit [3:0] aggressor_column;
    rand bit [6:0] aggressor_bit;
    rand bit stuck_value;
    rand bit [6:0] amount;
    rand bit [5:0] depth;

    zmb_flash_pkg::zmb_flash_fault fault;

    // Victims are drawn in every sector unless the test lists some
    function new(zmb_geometry geometry);
      col_bits    = geometry.col_bits;
      offset_bits = geometry.offset_bits();
      rows        = 1 << geometry.row_bits;
      columns     = 1 << col_bits;
      for (int s = 0; s < geometry.sectors(); s++) sectors.push_back(s);
    endfunction

    function void pre_randomize();
      sector_count = sectors.size();
    endfunction

    constraint inject_c {
      inject dist {
        1 := inject_weight,
        0 := skip_weight
      };
    }

    constraint mix_c {
      kind dist {
        zmb_flash_pkg::FAULT_SA  := stuck_weight,
        zmb_flash_pkg::FAULT_OE  := over_erase_weight,
        zmb_flash_pkg::FAULT_RD  := read_weight,
        zmb_flash_pkg::FAULT_GPD := gate_prog_weight,
        zmb_flash_pkg::FAULT_GED := gate_erase_weight,
        zmb_flash_pkg::FAULT_DPD := drain_prog_weight,
        zmb_flash_pkg::FAULT_DED := drain_erase_weight
      };
    }

    constraint place_c {
      sector_pick < sector_count;
      victim_row < rows;
      victim_column < columns;
      victim_bit < DATA_W;
      aggressor_row < rows;
      aggressor_column < columns;
      aggressor_bit < DATA_W;
    }

    // The floor of an over-erased cell lies depth below the top of its range
    constraint over_erase_c {kind == zmb_flash_pkg::FAULT_OE -> depth <= depth_max;}

    constraint read_disturb_c {
      kind == zmb_flash_pkg::FAULT_RD -> amount >= read_min && amount <= read_max;
    }

    // Gate disturbs act along the word line of the aggressor
    constraint gate_disturb_c {
      kind == zmb_flash_pkg::FAULT_GPD ->
      aggressor_row == victim_row &&
          (aggressor_column != victim_column || aggressor_bit != victim_bit) &&
          amount >= program_min && amount <= program_max;
      kind == zmb_flash_pkg::FAULT_GED ->
      aggressor_row == victim_row &&
          aggressor_column != victim_column && amount >= erase_min && amount <= erase_max;
    }

    // Drain disturbs act along the bit line of the aggressor
    constraint drain_disturb_c {
      kind == zmb_flash_pkg::FAULT_DPD ->
      aggressor_column == victim_column &&
          aggressor_bit == victim_bit && aggressor_row != victim_row &&
          amount >= program_min && amount <= program_max;
      kind == zmb_flash_pkg::FAULT_DED ->
      aggressor_column == victim_column &&
          aggressor_bit == victim_bit && aggressor_row != victim_row &&
          amount >= erase_min && amount <= erase_max;
    }

    function bit [16:0] word_address(int sector, int row, int column);
      return 17'((sector << offset_bits) | (row << col_bits) | column);
    endfunction

    function void post_randomize();
      int sector = sectors[sector_pick];
      fault                = new(kind);
      fault.victim_addr    = word_address(sector, victim_row, victim_column);
      fault.victim_bit     = victim_bit;
      fault.aggressor_addr = word_address(sector, aggressor_row, aggressor_column);
      fault.aggressor_bit  = aggressor_bit;
      fault.amount         = amount;
      fault.floor          = zmb_flash_pkg::OVER_ERASE_MAX - int'(depth);
      fault.stuck_value    = stuck_value;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // AHB transfer
  // ---------------------------------------------------------------------------
  typedef enum bit [2:0] {
    AHB_LEGAL,
    AHB_WRITE,
    AHB_BAD_MACRO,
    AHB_BAD_WORD,
    AHB_LOCKED_SPARE
  } ahb_kind_e;

  // Kind, idle gap and word choice of the next transfer
  class zmb_ahb_mix;
    int unsigned    legal_weight        = 100;
    int unsigned    write_weight        = 0;
    int unsigned    bad_macro_weight    = 0;
    int unsigned    bad_word_weight     = 0;
    int unsigned    locked_spare_weight = 0;
    int unsigned    back_to_back_pct    = 30;
    int unsigned    listed_pct          = 0;

    // A kind is drawn only where it exists: a free macro index or address bit,
    // and spare sectors on the macro under test
    bit             macro_room;
    bit             word_room;
    bit             spare_known;

    rand ahb_kind_e kind;
    rand bit        back_to_back;
    rand bit        listed;

    function new(zmb_geometry geometry);
      macro_room = geometry.n_macros < MAX_MACROS;
      word_room  = geometry.addr_bits() < ADDR_W;
    endfunction

    constraint mix_c {
      kind dist {
        AHB_LEGAL        := legal_weight,
        AHB_WRITE        := write_weight,
        AHB_BAD_MACRO    := macro_room ? bad_macro_weight : 0,
        AHB_BAD_WORD     := word_room ? bad_word_weight : 0,
        AHB_LOCKED_SPARE := spare_known ? locked_spare_weight : 0
      };
    }

    constraint gap_c {
      back_to_back dist {
        1 := back_to_back_pct,
        0 := 100 - back_to_back_pct
      };
    }

    constraint listed_c {
      listed dist {
        1 := listed_pct,
        0 := 100 - listed_pct
      };
    }

    // Shares in percent: bus errors split evenly over write, macro and word,
    // and reads of spare sectors of the macro under test
    function void set_shares(int unsigned bad_percent, int unsigned spare_percent);
      legal_weight        = 3 * (100 - bad_percent) * (100 - spare_percent);
      write_weight        = bad_percent * (100 - spare_percent);
      bad_macro_weight    = write_weight;
      bad_word_weight     = write_weight;
      locked_spare_weight = 300 * spare_percent;
    endfunction
  endclass

  // Every kind has its own fields, and the kind drawn by the mix picks them in
  // post_randomize. A rule that named the kind would change from one transfer
  // to the next, and the coverage simulator sets its solver up again for every
  // change of a value that a constraint reads.
  class zmb_ahb_item;
    int               n_macros;
    int               word_limit;
    int               offset_bits;
    int               idle_max;
    int               macros       [$];
    int               words        [$];
    int               spare_macro;
    int               spare_sectors[$];
    int               macro_count;
    int               word_count;
    int               spare_count;

    // From the mix
    ahb_kind_e        kind;
    bit               back_to_back;
    bit               listed;

    rand bit   [ 3:0] slot;
    rand bit   [16:0] free_word;
    rand bit   [ 7:0] word_pick;
    rand bit   [ 1:0] bad_macro;
    rand bit   [16:0] bad_word;
    rand bit   [ 5:0] spare_pick;
    rand bit   [ 9:0] gap;

    bit        [ 1:0] macro;
    bit        [16:0] word;
    int               idle;
    bit               write;
    bit        [31:0] haddr;

    function new(zmb_geometry geometry);
      n_macros    = geometry.n_macros;
      word_limit  = geometry.words();
      offset_bits = geometry.offset_bits();
      idle_max    = 6;
      for (int m = 0; m < n_macros; m++) macros.push_back(m);
    endfunction

    // Repeating a macro in the list weights it
    constraint slot_c {slot < macro_count;}

    constraint idle_c {gap >= 1 && gap <= idle_max;}

    constraint free_word_c {free_word < word_limit;}

    constraint listed_word_c {word_count == 0 || word_pick < word_count;}

    constraint bad_macro_c {n_macros >= MAX_MACROS || bad_macro >= n_macros;}

    constraint bad_word_c {word_limit > 17'h1FFFF || bad_word >= word_limit;}

    // A locked spare word keeps its offset and takes a spare sector
    constraint locked_spare_c {spare_count == 0 || spare_pick < spare_count;}

    function void apply(zmb_ahb_mix mix);
      kind         = mix.kind;
      back_to_back = mix.back_to_back;
      listed       = mix.listed;
      macro_count  = macros.size();
      word_count   = words.size();
      spare_count  = spare_sectors.size();
    endfunction

    function void post_randomize();
      macro = 2'(macros[slot]);
      word  = (listed && word_count != 0) ? 17'(words[word_pick]) : free_word;
      case (kind)
        AHB_BAD_MACRO: macro = bad_macro;
        AHB_BAD_WORD: word = bad_word;
        AHB_LOCKED_SPARE: begin
          macro = 2'(spare_macro);
          word  = 17'((spare_sectors[spare_pick] << offset_bits) |
                      (int'(free_word) & ((1 << offset_bits) - 1)));
        end
        default: ;
      endcase
      idle  = back_to_back ? 0 : int'(gap);
      write = kind == AHB_WRITE;
      haddr = {10'($urandom()), macro, word, 3'($urandom())};
    endfunction

    function string sprint();
      return $sformatf("%s m%0d word %05h idle %0d", kind.name(), macro, word, idle);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // APB access beside the command flow
  // ---------------------------------------------------------------------------
  typedef enum bit [3:0] {
    APB_ELEMENT_READ,
    APB_STATUS_READ,
    APB_UNMAPPED_READ,
    APB_HIGH_READ,
    APB_CONFIG_WRITE,
    APB_UNMAPPED_WRITE,
    APB_READ_ONLY_WRITE,
    APB_STROBE_WRITE,
    APB_HIGH_WRITE,
    APB_SPARE_OTHER_WRITE,
    APB_SPARE_TEST_WRITE,
    APB_NEW_COMMAND
  } apb_kind_e;

  localparam int APB_STAGE_INDEX = 'h30;
  localparam int APB_COMMAND_INDEX = 'h31;
  localparam int APB_IRQ_INDEX = 'h32;
  localparam int APB_INFO_INDEX = 'h33;
  localparam int APB_SPARE_INDEX = 'h38;

  class zmb_apb_item;
    int                    n_macros;
    int                    config_indices      [$];
    int                    read_only_indices   [$];
    int                    unmapped_indices    [$];
    int                    other_spare_indices [$];
    int                    test_spare_indices  [$];

    // Mix
    int unsigned           element_weight           = 4;
    int unsigned           status_weight            = 2;
    int unsigned           unmapped_read_weight     = 1;
    int unsigned           high_read_weight         = 1;
    int unsigned           config_weight            = 2;
    int unsigned           unmapped_weight          = 1;
    int unsigned           read_only_weight         = 1;
    int unsigned           strobe_weight            = 1;
    int unsigned           high_write_weight        = 1;
    int unsigned           spare_other_weight       = 1;
    int unsigned           spare_test_weight        = 1;
    int unsigned           new_command_weight       = 0;

    rand apb_kind_e        kind;
    rand bit        [ 6:0] index;
    rand bit        [ 3:0] strobe;
    rand bit        [ 2:0] high;

    bit                    write;
    bit             [31:0] data;

    function new(int n_macros);
      this.n_macros = n_macros;
      for (int i = int'(REG_START_ADDR); i <= int'(REG_MAX_PULSES); i++)
        config_indices.push_back(i);
      read_only_indices.push_back(int'(REG_ELEMENT));
      for (int i = int'(REG_STATUS); i <= int'(REG_OVERFLOW); i++) read_only_indices.push_back(i);
      for (int i = int'(REG_LOG_ADDR); i <= int'(REG_LOG_EXP2); i++) read_only_indices.push_back(i);
      for (int i = int'(REG_HIST_BASE); i < int'(REG_HIST_BASE) + 16; i++)
        read_only_indices.push_back(i);
      read_only_indices.push_back(APB_INFO_INDEX);
      for (int i = 0; i < 128; i++) if (!mapped(i)) unmapped_indices.push_back(i);
      set_test_macro(0);
    endfunction

    function bit mapped(int i);
      if (i <= int'(REG_MAX_PULSES) || i == int'(REG_ELEMENT)) return 1;
      if (i >= int'(REG_CONTROL) && i <= int'(REG_OVERFLOW)) return 1;
      if (i >= int'(REG_LOG_ADDR) && i <= int'(REG_LOG_EXP2)) return 1;
      if (i >= int'(REG_HIST_BASE) && i <= APB_INFO_INDEX) return 1;
      return i >= APB_SPARE_INDEX && i < APB_SPARE_INDEX + 2 * n_macros;
    endfunction

    function void set_test_macro(int macro);
      other_spare_indices.delete();
      test_spare_indices.delete();
      for (int m = 0; m < n_macros; m++)
      for (int half = 0; half < 2; half++)
      if (m == macro) test_spare_indices.push_back(APB_SPARE_INDEX + 2 * m + half);
      else other_spare_indices.push_back(APB_SPARE_INDEX + 2 * m + half);
    endfunction

    constraint mix_c {
      kind dist {
        APB_ELEMENT_READ      := element_weight,
        APB_STATUS_READ       := status_weight,
        APB_UNMAPPED_READ     := unmapped_read_weight,
        APB_HIGH_READ         := high_read_weight,
        APB_CONFIG_WRITE      := config_weight,
        APB_UNMAPPED_WRITE    := unmapped_weight,
        APB_READ_ONLY_WRITE   := read_only_weight,
        APB_STROBE_WRITE      := strobe_weight,
        APB_HIGH_WRITE        := high_write_weight,
        APB_SPARE_OTHER_WRITE := (other_spare_indices.size() != 0) ? spare_other_weight : 0,
        APB_SPARE_TEST_WRITE  := (test_spare_indices.size() != 0) ? spare_test_weight : 0,
        APB_NEW_COMMAND       := new_command_weight
      };
    }

    constraint strobe_c {
      kind == APB_STROBE_WRITE -> strobe != 4'hF;
      kind != APB_STROBE_WRITE -> strobe == 4'hF;
    }

    // High address bits alias a writable register, so only PADDR[11:9] refuses
    constraint high_c {
      kind inside {APB_HIGH_READ, APB_HIGH_WRITE} -> high != 0 && index == 7'(REG_SIZE);
      !(kind inside {APB_HIGH_READ, APB_HIGH_WRITE}) -> high == 0;
    }

    constraint register_c {
      kind == APB_ELEMENT_READ -> index == 7'(REG_ELEMENT);
      kind == APB_STATUS_READ -> index == 7'(REG_STATUS);
      kind == APB_NEW_COMMAND -> index == 7'(APB_COMMAND_INDEX);
      kind == APB_STROBE_WRITE -> index == 7'(APB_STAGE_INDEX);
      kind == APB_CONFIG_WRITE -> index inside {config_indices};
      kind == APB_READ_ONLY_WRITE -> index inside {read_only_indices};
      kind inside {APB_UNMAPPED_READ, APB_UNMAPPED_WRITE} -> index inside {unmapped_indices};
      kind == APB_SPARE_OTHER_WRITE -> index inside {other_spare_indices};
      kind == APB_SPARE_TEST_WRITE -> index inside {test_spare_indices};
    }

    // Writes carry random data unless the caller puts the value in force back
    function void post_randomize();
      write = !(kind inside {APB_ELEMENT_READ, APB_STATUS_READ, APB_UNMAPPED_READ, APB_HIGH_READ});
      data  = $urandom();
    endfunction

    // Word index with PADDR[11:9] above it
    function int paddr_index();
      return (int'(high) << 7) | int'(index);
    endfunction

    function string sprint();
      return $sformatf("%s index %02h high %0d strobe %h", kind.name(), index, high, strobe);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // System port command of the dedicated variant
  // ---------------------------------------------------------------------------
  typedef enum bit [3:0] {
    SYS_ITEM_STATUS,
    SYS_ITEM_READ_SPARE,
    SYS_ITEM_WRAPPER_READ,
    SYS_ITEM_RESERVED,
    SYS_ITEM_RESUME,
    SYS_ITEM_LOAD_RAM,
    SYS_ITEM_START,
    SYS_ITEM_WRAPPER_ACCESS,
    SYS_ITEM_SPARE_LOCKED
  } sys_kind_e;

  class zmb_sys_item;
    int                    wrappers;
    int                    readable           [$];

    // Mix
    int unsigned           status_weight           = 1;
    int unsigned           read_spare_weight       = 1;
    int unsigned           wrapper_read_weight     = 0;
    int unsigned           reserved_weight         = 1;
    int unsigned           resume_weight           = 0;
    int unsigned           load_ram_weight         = 0;
    int unsigned           start_weight            = 0;
    int unsigned           access_weight           = 0;
    int unsigned           spare_weight            = 0;
    int unsigned           gap_max                 = 8;

    rand sys_kind_e        kind;
    rand bit        [ 3:0] cmd;
    rand bit        [ 1:0] wrapper;
    rand bit        [ 7:0] addr;
    rand bit        [ 4:0] gap;

    bit             [31:0] wdata;

    function new(int wrappers);
      this.wrappers = wrappers;
      readable = '{
          int'(REG_START_ADDR),
          int'(REG_SIZE),
          int'(REG_MODE),
          int'(REG_ELEMENT),
          int'(REG_STATUS),
          int'(REG_ERR_ADDR),
          int'(REG_OVERFLOW),
          int'(REG_LOG_ADDR)
      };
    endfunction

    constraint mix_c {
      kind dist {
        SYS_ITEM_STATUS         := status_weight,
        SYS_ITEM_READ_SPARE     := read_spare_weight,
        SYS_ITEM_WRAPPER_READ   := wrapper_read_weight,
        SYS_ITEM_RESERVED       := reserved_weight,
        SYS_ITEM_RESUME         := resume_weight,
        SYS_ITEM_LOAD_RAM       := load_ram_weight,
        SYS_ITEM_START          := start_weight,
        SYS_ITEM_WRAPPER_ACCESS := access_weight,
        SYS_ITEM_SPARE_LOCKED   := spare_weight
      };
    }

    constraint fields_c {
      wrapper < wrappers;
      gap <= gap_max;
    }

    constraint command_c {
      kind == SYS_ITEM_STATUS -> cmd == 0;
      kind == SYS_ITEM_READ_SPARE -> cmd == 3 && addr <= 1;
      kind == SYS_ITEM_WRAPPER_READ -> cmd == 6 && addr inside {readable};
      kind == SYS_ITEM_RESERVED -> cmd >= 10;
      kind == SYS_ITEM_RESUME -> cmd == 5;
      kind == SYS_ITEM_LOAD_RAM -> cmd == 1 && addr < 64;
      kind == SYS_ITEM_START -> cmd == 4 && addr <= 1;
      kind == SYS_ITEM_WRAPPER_ACCESS -> cmd >= 6 && cmd <= 8 && addr inside {readable};
      kind == SYS_ITEM_SPARE_LOCKED -> cmd == 2 && addr <= 1;
    }

    // Draw one kind alone
    function void only(sys_kind_e wanted);
      status_weight       = wanted == SYS_ITEM_STATUS;
      read_spare_weight   = wanted == SYS_ITEM_READ_SPARE;
      wrapper_read_weight = wanted == SYS_ITEM_WRAPPER_READ;
      reserved_weight     = wanted == SYS_ITEM_RESERVED;
      resume_weight       = wanted == SYS_ITEM_RESUME;
      load_ram_weight     = wanted == SYS_ITEM_LOAD_RAM;
      start_weight        = wanted == SYS_ITEM_START;
      access_weight       = wanted == SYS_ITEM_WRAPPER_ACCESS;
      spare_weight        = wanted == SYS_ITEM_SPARE_LOCKED;
    endfunction

    function void post_randomize();
      wdata = $urandom();
    endfunction

    // Expected refusal in the given controller state. START also looks at the
    // lock of every wrapper, wrapper_locked at the one addressed.
    function bit refused(bit running, bit halted, bit wrapper_locked, bit any_locked = 1'b0);
      case (kind)
        SYS_ITEM_RESERVED:       return 1;
        SYS_ITEM_RESUME:         return !halted;
        SYS_ITEM_LOAD_RAM:       return running || halted;
        SYS_ITEM_START:          return running || any_locked;
        SYS_ITEM_WRAPPER_READ:   return running;
        SYS_ITEM_WRAPPER_ACCESS: return running;
        SYS_ITEM_SPARE_LOCKED:   return wrapper_locked;
        default:                 return 0;
      endcase
    endfunction

    function string sprint();
      return $sformatf("%s cmd %0d wrapper %0d addr %02h wdata %08h", kind.name(), cmd, wrapper,
                       addr, wdata);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reset in mid-command
  // ---------------------------------------------------------------------------
  class zmb_reset_item;
    int            steps;
    int            delay_max = 600;

    rand bit [2:0] length;
    rand bit [9:0] delay;
    rand bit [2:0] step;

    constraint length_c {length >= 1 && length <= 6;}

    constraint delay_c {delay >= 1 && delay <= delay_max;}

    constraint step_c {step < steps;}

    // An APB write is placed inside every reset of three cycles or more
    function bit apb_in_reset();
      return length >= 3;
    endfunction
  endclass

endpackage
