// =============================================================================
// tb_campaign_pkg.sv: seeded single-fault draw of the campaigns
// =============================================================================

package tb_campaign_pkg;

  import zmb_pkg::*;
  import zmb_flash_pkg::*;

  // ---------------------------------------------------------------------------
  // One fault of the campaign
  // ---------------------------------------------------------------------------
  localparam int OFFSET_W = ADDR_W - MAX_SECTOR_BITS;
  localparam int BIT_INDEX_W = $clog2(DATA_W);

  // The aggressor cell is {sector, row, column, aggressor_bit}. The victim
  // shares its sector. Fields that a kind does not use are held at 0. The
  // fields are kept narrow, because Verilator's solver slows down with the
  // width of each random variable.
  class fault_draw;
    int unsigned                            sectors;
    int unsigned                            row_bits;
    int unsigned                            col_bits;

    rand fault_kind_e                       kind;
    rand bit          [MAX_SECTOR_BITS-1:0] sector;
    rand bit          [       OFFSET_W-1:0] row;
    rand bit          [       OFFSET_W-1:0] column;
    rand bit          [    BIT_INDEX_W-1:0] aggressor_bit;
    rand bit          [       OFFSET_W-1:0] victim_row;
    rand bit          [       OFFSET_W-1:0] victim_column;
    rand bit          [    BIT_INDEX_W-1:0] victim_bit;
    rand bit          [                7:0] amount;
    rand bit signed   [                7:0] floor;
    rand bit                                stuck_value;

    zmb_flash_fault                         fault;

    // -------------------------------------------------------------------------
    // Geometry
    // -------------------------------------------------------------------------
    constraint c_geometry {
      sector < sectors;
      row < (1 << row_bits);
      column < (1 << col_bits);
      aggressor_bit < DATA_W;
      victim_row < (1 << row_bits);
      victim_column < (1 << col_bits);
      victim_bit < DATA_W;
    }

    // -------------------------------------------------------------------------
    // Victim placement
    // -------------------------------------------------------------------------
    constraint c_gate_word_line {
      kind inside {FAULT_GPD, FAULT_GED} ->
      victim_row == row;
    }

    constraint c_gpd_other_cell {
      kind == FAULT_GPD -> (victim_column != column) || (victim_bit != aggressor_bit);
    }

    constraint c_ged_outside_word {kind == FAULT_GED -> victim_column != column;}

    constraint c_drain_bit_line {
      kind inside {FAULT_DPD, FAULT_DED} ->
      (victim_row != row) && (victim_column == column) && (victim_bit == aggressor_bit);
    }

    constraint c_single_cell {
      kind inside {FAULT_RD, FAULT_OE, FAULT_SA} ->
      (victim_row == row) && (victim_column == column) && (victim_bit == aggressor_bit);
    }

    // -------------------------------------------------------------------------
    // Parameter ranges of the flash model
    // -------------------------------------------------------------------------
    constraint c_program_disturb_range {
      kind inside {FAULT_GPD, FAULT_DPD} ->
      amount inside {[PROGRAM_DISTURB_MIN : PROGRAM_DISTURB_MAX]};
    }

    constraint c_erase_disturb_range {
      kind inside {FAULT_GED, FAULT_DED} ->
      amount inside {[ERASE_DISTURB_MIN : ERASE_DISTURB_MAX]};
    }

    constraint c_read_disturb_range {
      kind == FAULT_RD ->
      amount inside {[READ_DISTURB_MIN : READ_DISTURB_MAX]};
    }

    // Written as two comparisons, because Verilator's solver reads a range
    // with a negative bound as unsigned and finds it empty
    constraint c_over_erase_range {
      kind == FAULT_OE -> (floor >= OVER_ERASE_MIN) && (floor <= OVER_ERASE_MAX);
    }

    constraint c_unused_fields {
      kind inside {FAULT_OE, FAULT_SA} -> amount == 0;
      kind != FAULT_OE -> floor == 0;
      kind != FAULT_SA -> stuck_value == 1'b0;
    }

    // -------------------------------------------------------------------------
    // Methods
    // -------------------------------------------------------------------------
    function new(int unsigned sector_bits, int unsigned row_field, int unsigned col_field);
      sectors  = 1 << sector_bits;
      row_bits = row_field;
      col_bits = col_field;
    endfunction

    function addr_t word_addr(int unsigned sector_index, int unsigned row_index,
                              int unsigned column_index);
      return addr_t'((sector_index << (row_bits + col_bits)) | (row_index << col_bits) |
                     column_index);
    endfunction

    function void post_randomize();
      fault                = new(kind);
      fault.aggressor_addr = word_addr(sector, row, column);
      fault.aggressor_bit  = int'(aggressor_bit);
      fault.victim_addr    = word_addr(sector, victim_row, victim_column);
      fault.victim_bit     = int'(victim_bit);
      fault.amount         = int'(amount);
      fault.floor          = int'(floor);
      fault.stuck_value    = stuck_value;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Campaign order
  // ---------------------------------------------------------------------------
  localparam int KINDS = 7;
  localparam int SEED_STRIDE = 1000003;

  // Fault i of campaign seed s is of kind i mod KINDS and is drawn from seed
  // s x SEED_STRIDE + i, so every build draws the same faults. Null when the
  // constraints could not be solved.
  function automatic zmb_flash_fault campaign_fault(int campaign_seed, int index,
                                                    int unsigned sector_bits, int unsigned row_bits,
                                                    int unsigned col_bits);
    fault_draw   item = new(sector_bits, row_bits, col_bits);
    fault_kind_e requested = fault_kind_e'(index % KINDS);
    item.srandom(campaign_seed * SEED_STRIDE + index);
    if (!item.randomize() with {kind == requested;}) return null;
    return item.fault;
  endfunction

endpackage
