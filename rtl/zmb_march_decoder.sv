// =============================================================================
// zmb_march_decoder.sv: March element check and op issue
// =============================================================================

module zmb_march_decoder
  import zmb_pkg::*;
#(
    parameter int N_MACROS    = 4,
    parameter int SECTOR_BITS = 6,
    parameter int ROW_BITS    = 7,
    parameter int COL_BITS    = 4,
    parameter int QUEUE_DEPTH = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  element_t                       i_element,
    input  addr_t                          i_start_addr,
    input  logic      [         6:0]       i_size,
    input  macro_t                         i_macro,
    input  logic      [N_MACROS-1:0][63:0] i_spare_map,
    input  logic                           i_abort,
    input  logic                           i_done,
    input  end_code_e                      i_done_code,
    output logic                           o_op_valid,
    output queue_op_t                      o_op,
    input  logic                           i_op_ready,
    output logic                           o_busy
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int MACRO_ADDR_BITS = SECTOR_BITS + OFFSET_BITS;
  localparam int SECTOR_COUNT = 1 << SECTOR_BITS;
  localparam int OP_SLOTS = 4;

  localparam addr_t OFFSET_MASK = addr_t'((1 << OFFSET_BITS) - 1);
  localparam addr_t MACRO_ADDR_MASK = addr_t'((1 << MACRO_ADDR_BITS) - 1);

  typedef logic [SECTOR_COUNT_W:0] sector_sum_t;
  typedef logic [1:0] op_index_t;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_CHECK,
    STATE_VERDICT,
    STATE_ISSUE,
    STATE_FINISH
  } state_e;

  typedef enum logic [1:0] {
    CONTENT_UNKNOWN,
    CONTENT_ERASED,
    CONTENT_DATA
  } content_e;

  // ---------------------------------------------------------------------------
  // Element fields
  // ---------------------------------------------------------------------------
  logic [OP_SLOTS-1:0] op_used;
  logic                reserved_op;
  logic                has_program;
  logic                has_erase;
  logic                mass_mode;

  always_comb begin
    reserved_op = i_element.count_mode == COUNT_RESERVED;
    has_program = 1'b0;
    has_erase   = 1'b0;
    for (int slot = 0; slot < OP_SLOTS; slot++) begin
      op_used[slot] = slot <= int'(i_element.op_count_m1);
      if (op_used[slot]) begin
        reserved_op = reserved_op || i_element.op[slot][2];
        has_program = has_program || (i_element.op[slot] == OP_PROGRAM);
        has_erase   = has_erase || (i_element.op[slot] == OP_ERASE);
      end
    end
  end

  assign mass_mode = i_element.mass_erase && has_erase;

  // The element id goes to the fail records through the wrapper, not through here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_elem_id;
  assign unused_elem_id = ^i_element.elem_id;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Background
  // ---------------------------------------------------------------------------
  data_t pattern;
  logic  background_valid;

  zmb_background_gen #(
      .WIDTH(DATA_W)
  ) u_background_gen (
      .i_index      (i_element.background),
      .i_invert     (i_element.invert),
      .o_pattern    (pattern),
      .o_index_valid(background_valid)
  );

  // ---------------------------------------------------------------------------
  // Range and spare checks
  // ---------------------------------------------------------------------------
  logic        [SECTOR_BITS-1:0] first_sector;
  sector_sum_t                   range_end;
  logic                          bad_macro;
  logic                          bad_range;
  spare_map_t                    macro_spare;
  spare_map_t                    range_mask;
  logic                          not_spare;

  assign first_sector = i_start_addr[OFFSET_BITS+:SECTOR_BITS];
  assign range_end = sector_sum_t'(first_sector) + sector_sum_t'(i_size);
  assign bad_macro = int'(i_macro) >= N_MACROS;

  assign bad_range = (i_size == '0) || ((i_start_addr & OFFSET_MASK) != '0) ||
                     ((i_start_addr & ~MACRO_ADDR_MASK) != '0) ||
                     (int'(range_end) > SECTOR_COUNT);

  always_comb begin
    macro_spare = '0;
    for (int macro = 0; macro < N_MACROS; macro++) begin
      if (int'(i_macro) == macro) begin
        macro_spare = i_spare_map[macro];
      end
    end
  end

  // One comparator pair per sector, so the whole range is checked in one cycle
  always_comb begin
    range_mask = '0;
    for (int sector = 0; sector < SECTOR_COUNT; sector++) begin
      range_mask[sector] = mass_mode || (sector >= int'(first_sector) && sector < int'(range_end));
    end
  end

  assign not_spare = (has_program || has_erase) && ((range_mask & ~macro_spare) != '0);

  // ---------------------------------------------------------------------------
  // Content state
  // ---------------------------------------------------------------------------
  content_e       content_kind_r;
  data_t          content_value_r;
  macro_t         range_macro_r;
  addr_t          range_start_r;
  logic     [6:0] range_size_r;
  content_e       pending_kind_r;
  logic           pending_pattern_r;

  content_e       content_kind_nxt;
  data_t          content_value_nxt;
  content_e       pending_kind_nxt;
  logic           pending_pattern_nxt;

  logic           range_changed;
  logic           pattern_fits;
  logic           zero_to_one;
  content_e       running_kind;
  logic           running_pattern;

  assign range_changed = (i_macro != range_macro_r) || (i_start_addr != range_start_r) ||
                         (i_size != range_size_r);
  assign pattern_fits = (pattern & ~content_value_r) == '0;

  // Walk the op list with a running content value. running_pattern marks a
  // DATA value that is this element's own D rather than the stored word.
  always_comb begin
    running_kind    = range_changed ? CONTENT_UNKNOWN : content_kind_r;
    running_pattern = 1'b0;
    zero_to_one     = 1'b0;
    for (int slot = 0; slot < OP_SLOTS; slot++) begin
      if (op_used[slot] && i_element.op[slot] == OP_ERASE) begin
        running_kind    = CONTENT_ERASED;
        running_pattern = 1'b0;
      end else if (op_used[slot] && i_element.op[slot] == OP_PROGRAM) begin
        if (running_kind == CONTENT_UNKNOWN ||
            (running_kind == CONTENT_DATA && !running_pattern && !pattern_fits)) begin
          zero_to_one = 1'b1;
        end
        running_kind    = CONTENT_DATA;
        running_pattern = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  state_e    state_r;
  state_e    state_nxt;
  end_code_e end_code_r;
  end_code_e end_code_nxt;
  op_index_t op_index_r;
  op_index_t op_index_nxt;
  logic      mass_r;
  logic      mass_nxt;
  data_t     pattern_r;

  logic      reserved_op_r;
  logic      erase_mixed_r;
  logic      background_range_r;
  logic      bad_macro_r;
  logic      bad_range_r;
  logic      not_spare_r;
  logic      zero_to_one_r;

  logic      flush;
  logic      push_valid;
  logic      push_ready;
  queue_op_t push_op;
  logic      walk_load;
  logic      walk_advance;
  addr_t     walk_addr;
  logic      walk_valid;
  logic      walk_last;
  end_code_e verdict;

  always_comb begin
    if (reserved_op_r) verdict = END_RESERVED_OP;
    else if (erase_mixed_r) verdict = END_ERASE_MIXED;
    else if (background_range_r) verdict = END_BACKGROUND_RANGE;
    else if (bad_macro_r) verdict = END_BAD_MACRO;
    else if (bad_range_r) verdict = END_BAD_RANGE;
    else if (not_spare_r) verdict = END_NOT_SPARE;
    else if (zero_to_one_r) verdict = END_ZERO_TO_ONE;
    else verdict = END_OK;
  end

  assign flush = i_abort || i_done;
  assign walk_load = state_r == STATE_VERDICT && verdict == END_OK;
  assign push_valid = (state_r == STATE_ISSUE || state_r == STATE_FINISH) && push_ready && !flush;
  assign walk_advance = push_valid && state_r == STATE_ISSUE && !mass_r &&
                        op_index_r == i_element.op_count_m1;

  always_comb begin
    state_nxt    = state_r;
    end_code_nxt = end_code_r;
    op_index_nxt = op_index_r;
    mass_nxt     = mass_r;

    case (state_r)
      STATE_IDLE: begin
        if (i_start) begin
          state_nxt = STATE_CHECK;
        end
      end
      STATE_CHECK: begin
        state_nxt = STATE_VERDICT;
        mass_nxt  = mass_mode;
      end
      STATE_VERDICT: begin
        end_code_nxt = verdict;
        op_index_nxt = '0;
        state_nxt    = (verdict == END_OK) ? STATE_ISSUE : STATE_FINISH;
      end
      STATE_ISSUE: begin
        if (push_valid) begin
          if (mass_r) begin
            state_nxt = STATE_FINISH;
          end else if (op_index_r != i_element.op_count_m1) begin
            op_index_nxt = op_index_r + 1'b1;
          end else begin
            op_index_nxt = '0;
            if (walk_last) begin
              state_nxt = STATE_FINISH;
            end
          end
        end
      end
      STATE_FINISH: begin
        if (push_valid) begin
          state_nxt = STATE_IDLE;
        end
      end
      /* verilator coverage_off */ default: state_nxt = STATE_IDLE;  // Only an upset reaches the three unused codes of the state register
    endcase  /* verilator coverage_on */

    if (flush) begin
      state_nxt = STATE_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= STATE_IDLE;
      end_code_r <= END_OK;
      op_index_r <= '0;
      mass_r     <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      end_code_r <= end_code_nxt;
      op_index_r <= op_index_nxt;
      mass_r     <= mass_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Check flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_op_r      <= 1'b0;
      erase_mixed_r      <= 1'b0;
      background_range_r <= 1'b0;
      bad_macro_r        <= 1'b0;
      bad_range_r        <= 1'b0;
      not_spare_r        <= 1'b0;
      zero_to_one_r      <= 1'b0;
    end else if (state_r == STATE_CHECK) begin
      reserved_op_r      <= reserved_op;
      erase_mixed_r      <= has_erase && i_element.op_count_m1 != '0;
      background_range_r <= !background_valid;
      bad_macro_r        <= bad_macro;
      bad_range_r        <= bad_range;
      not_spare_r        <= not_spare;
      zero_to_one_r      <= zero_to_one;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_CHECK) begin
      pattern_r <= pattern;
    end
  end

  // ---------------------------------------------------------------------------
  // Content state update
  // ---------------------------------------------------------------------------
  // The range is compared and stored when the element is checked. The end
  // value is applied only when diagnosis reports END_OK.
  always_comb begin
    content_kind_nxt    = content_kind_r;
    content_value_nxt   = content_value_r;
    pending_kind_nxt    = pending_kind_r;
    pending_pattern_nxt = pending_pattern_r;

    if (state_r == STATE_CHECK) begin
      if (range_changed) begin
        content_kind_nxt = CONTENT_UNKNOWN;
      end
      pending_kind_nxt    = running_kind;
      pending_pattern_nxt = running_pattern;
    end

    if (i_done) begin
      if (i_done_code == END_OK) begin
        content_kind_nxt = pending_kind_r;
        if (pending_pattern_r) begin
          content_value_nxt = pattern_r;
        end
      end else if (i_done_code == END_ABORTED || i_done_code == END_TIMEOUT) begin
        content_kind_nxt = CONTENT_UNKNOWN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      content_kind_r    <= CONTENT_UNKNOWN;
      pending_kind_r    <= CONTENT_UNKNOWN;
      pending_pattern_r <= 1'b0;
      range_macro_r     <= '0;
      range_start_r     <= '0;
      range_size_r      <= '0;
    end else begin
      content_kind_r    <= content_kind_nxt;
      pending_kind_r    <= pending_kind_nxt;
      pending_pattern_r <= pending_pattern_nxt;
      if (state_r == STATE_CHECK) begin
        range_macro_r <= i_macro;
        range_start_r <= i_start_addr;
        range_size_r  <= i_size;
      end
    end
  end

  // Read only while the kind is DATA, which always follows a load
  always_ff @(posedge i_clk) begin
    content_value_r <= content_value_nxt;
  end

  // ---------------------------------------------------------------------------
  // Address walk
  // ---------------------------------------------------------------------------
  zmb_address_gen #(
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS)
  ) u_address_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (walk_load),
      .i_first_sector(6'(first_sector)),
      .i_sector_count(i_size),
      .i_down        (i_element.down),
      .i_count_mode  (i_element.count_mode),
      .i_column_fast (i_element.column_fast),
      .i_sector_step (has_erase),
      .i_advance     (walk_advance),
      .o_addr        (walk_addr),
      .o_valid       (walk_valid),
      .o_last        (walk_last)
  );

  // ---------------------------------------------------------------------------
  // Op build
  // ---------------------------------------------------------------------------
  always_comb begin
    push_op          = '0;
    push_op.kind     = QOP_READ;
    push_op.addr     = walk_addr;
    push_op.data     = pattern_r;
    push_op.op_index = op_index_r;
    push_op.end_code = END_OK;

    if (state_r == STATE_FINISH) begin
      push_op.kind     = QOP_END;
      push_op.addr     = '0;
      push_op.data     = '0;
      push_op.op_index = '0;
      push_op.end_code = end_code_r;
    end else begin
      case (i_element.op[op_index_r])
        OP_READ1: begin
          push_op.data = '1;
        end
        OP_PROGRAM: begin
          push_op.kind = QOP_PROGRAM;
        end
        OP_ERASE: begin
          push_op.kind = QOP_ERASE;
          push_op.data = '1;
          if (mass_r) begin
            push_op.addr = '0;
            push_op.mass = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Op queue
  // ---------------------------------------------------------------------------
  zmb_op_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_op_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_push_valid(push_valid),
      .i_push_op   (push_op),
      .o_push_ready(push_ready),
      .o_pop_valid (o_op_valid),
      .o_pop_op    (o_op),
      .i_pop_ready (i_op_ready)
  );

  assign o_busy = (state_r != STATE_IDLE) || o_op_valid;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (N_MACROS < 1 || N_MACROS > MAX_MACROS || QUEUE_DEPTH < 2) begin : gen_parameter_check
    $error("zmb_march_decoder: unsupported parameters");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == STATE_IDLE)
  else $error("zmb_march_decoder: start while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_op.kind != QOP_END |-> end_code_r == END_OK)
  else $error("zmb_march_decoder: op issued for a refused element");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_ISSUE && !mass_r |-> walk_valid)
  else $error("zmb_march_decoder: issue without an address");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && !i_op_ready && !flush |=> o_op_valid && $stable(
      o_op
  ))
  else $error("zmb_march_decoder: op changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |=> !o_op_valid)
  else $error("zmb_march_decoder: op left after a flush");

endmodule
