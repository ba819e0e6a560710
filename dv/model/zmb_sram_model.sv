// =============================================================================
// zmb_sram_model.sv: SRAM with spare rows, spare column and cell faults
// =============================================================================

module zmb_sram_model
  import zmb_repair_pkg::*;
#(
    parameter int ROWS = 512,
    parameter int COLS = 64
) (
    input sram_repair_t i_repair
);

  // Physical rows ROWS and ROWS + 1 are the spare rows, column COLS the spare
  // column. The spare column runs through the spare rows too.
  localparam int PHYS_ROWS  = ROWS + 2;
  localparam int PHYS_COLS  = COLS + 1;
  localparam int SPARE_COL  = COLS;
  localparam int MAX_FAULTS = 64;

  typedef bit [PHYS_COLS-1:0] phys_word_t;
  typedef bit [COLS-1:0]      word_t;

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  // A fault is a stuck-at cell, or a whole row (column -1) or a whole column
  // (row -1), in physical coordinates. Two-state storage starts fault-free
  // without an initial block, so faults injected at time 0 are kept.
  int         fault_row   [MAX_FAULTS];
  int         fault_col   [MAX_FAULTS];
  bit         fault_value [MAX_FAULTS];
  int         fault_count;

  phys_word_t cells       [PHYS_ROWS];
  phys_word_t stuck_zero  [PHYS_ROWS];
  phys_word_t stuck_one   [PHYS_ROWS];

  // Logical fails of the last march, one mask per row
  word_t      fail_mask   [ROWS];
  int         march_fails;

  function automatic void clear_faults();
    fault_count = 0;
    build_masks();
  endfunction

  function automatic void inject(int row, int col, bit value);
    if (fault_count >= MAX_FAULTS) begin
      $error("zmb_sram_model: more than %0d faults", MAX_FAULTS);
      return;
    end
    fault_row[fault_count]   = row;
    fault_col[fault_count]   = col;
    fault_value[fault_count] = value;
    fault_count++;
    build_masks();
  endfunction

  // Faults inside the spares
  function automatic void inject_spare_row(int spare, int col, bit value);
    inject(ROWS + spare, col, value);
  endfunction

  function automatic void inject_spare_col(int row, bit value);
    inject(row, SPARE_COL, value);
  endfunction

  function automatic void build_masks();
    for (int r = 0; r < PHYS_ROWS; r++) begin
      stuck_zero[r] = '0;
      stuck_one[r]  = '0;
    end
    for (int i = 0; i < fault_count; i++) begin
      for (int r = 0; r < PHYS_ROWS; r++) begin
        if (fault_row[i] == r || fault_row[i] < 0) begin
          phys_word_t mask;
          mask = fault_col[i] < 0 ? '1 : phys_word_t'(1) << fault_col[i];
          if (fault_value[i]) stuck_one[r] |= mask;
          else stuck_zero[r] |= mask;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Access through the repair pins
  // ---------------------------------------------------------------------------
  function automatic int phys_row(sram_repair_t repair, int row);
    if (repair.row0_en && int'(repair.row0) == row) return ROWS;
    if (repair.row1_en && int'(repair.row1) == row) return ROWS + 1;
    return row;
  endfunction

  function automatic void write_word(sram_repair_t repair, int row, word_t data);
    int pr;
    pr = phys_row(repair, row);
    cells[pr][COLS-1:0] = data;
    if (repair.col_en && int'(repair.col) < COLS) cells[pr][SPARE_COL] = data[repair.col];
  endfunction

  function automatic word_t read_word(sram_repair_t repair, int row);
    int         pr;
    phys_word_t raw;
    word_t      data;
    pr   = phys_row(repair, row);
    raw  = (cells[pr] & ~stuck_zero[pr]) | stuck_one[pr];
    data = raw[COLS-1:0];
    if (repair.col_en && int'(repair.col) < COLS) data[repair.col] = raw[SPARE_COL];
    return data;
  endfunction

  function automatic void expect_word(sram_repair_t repair, int row, word_t expected);
    word_t seen;
    seen = read_word(repair, row);
    if (seen != expected) begin
      fail_mask[row] |= seen ^ expected;
      march_fails++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // March with solid backgrounds
  // ---------------------------------------------------------------------------
  // up(w0) up(r0,w1) down(r1,w0) down(r0) finds every stuck cell that a
  // logical address reaches. Returns the failing reads.
  function automatic int march(sram_repair_t repair);
    march_fails = 0;
    for (int r = 0; r < ROWS; r++) fail_mask[r] = '0;
    for (int r = 0; r < ROWS; r++) write_word(repair, r, '0);
    for (int r = 0; r < ROWS; r++) begin
      expect_word(repair, r, '0);
      write_word(repair, r, '1);
    end
    for (int r = ROWS - 1; r >= 0; r--) begin
      expect_word(repair, r, '1);
      write_word(repair, r, '0);
    end
    for (int r = ROWS - 1; r >= 0; r--) expect_word(repair, r, '0);
    return march_fails;
  endfunction

  // Self check with the repair now on the pins
  task automatic self_check(output bit passed);
    passed = march(i_repair) == 0;
  endtask

  // ---------------------------------------------------------------------------
  // Repair analysis
  // ---------------------------------------------------------------------------
  // The tester marches the unrepaired array, tries the repairs that cover its
  // fails with the fewest spares, and keeps the first that passes a march
  // with the spares in use. A spare with a fault of its own shows up there.
  function automatic bit propose_repair(output sram_repair_t repair);
    int           columns    [$];
    int           col_choices[$];
    word_t        masks      [ROWS];
    sram_repair_t candidate;

    repair = '0;
    if (march('0) == 0) return 1'b1;
    for (int r = 0; r < ROWS; r++) masks[r] = fail_mask[r];

    // Columns worth a spare
    for (int c = 0; c < COLS; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (masks[r][c]) begin
          columns.push_back(c);
          break;
        end
      end
    end
    col_choices.push_back(-1);
    foreach (columns[i]) col_choices.push_back(columns[i]);

    foreach (col_choices[k]) begin
      int rows[$];
      for (int r = 0; r < ROWS; r++) begin
        word_t left;
        left = masks[r];
        if (col_choices[k] >= 0) left[col_choices[k]] = 1'b0;
        if (left != '0) rows.push_back(r);
      end
      if (rows.size() > 2) continue;

      for (int order = 0; order < 2; order++) begin
        candidate = '0;
        if (col_choices[k] >= 0) begin
          candidate.col_en = 1'b1;
          candidate.col    = SRAM_COL_W'(col_choices[k]);
        end
        if (rows.size() == 2) begin
          candidate.row0_en = 1'b1;
          candidate.row1_en = 1'b1;
          candidate.row0    = SRAM_ROW_W'(rows[order]);
          candidate.row1    = SRAM_ROW_W'(rows[1-order]);
        end else if (rows.size() == 1 && order == 0) begin
          candidate.row0_en = 1'b1;
          candidate.row0    = SRAM_ROW_W'(rows[0]);
        end else if (rows.size() == 1) begin
          candidate.row1_en = 1'b1;
          candidate.row1    = SRAM_ROW_W'(rows[0]);
        end else if (order == 1) begin
          continue;
        end
        if (march(candidate) == 0) begin
          repair = candidate;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

endmodule
