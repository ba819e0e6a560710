// =============================================================================
// tb_march_decoder.sv: March decoder op stream against the model
// =============================================================================

// -----------------------------------------------------------------------------
// Decoder, model and tests for one geometry
// -----------------------------------------------------------------------------
module decoder_env
  import zmb_pkg::*;
  import tb_walk_model_pkg::*;
#(
    parameter int N_MACROS    = 2,
    parameter int SECTOR_BITS = 2,
    parameter int ROW_BITS    = 3,
    parameter int COL_BITS    = 2,
    parameter int QUEUE_DEPTH = 4
) (
    input  logic i_clk,
    input  logic i_go,
    output logic o_done,
    output int   o_checks
);

  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int ELEMENT_TIMEOUT = 200_000;

  localparam int CONTENT_UNKNOWN = 0;
  localparam int CONTENT_ERASED = 1;
  localparam int CONTENT_DATA = 2;

  localparam int INTERRUPT_NONE = 0;
  localparam int INTERRUPT_ABORT = 1;
  localparam int INTERRUPT_TIMEOUT = 2;
  localparam int INTERRUPT_RESET = 3;

  localparam int READ0 = 0;
  localparam int READ1 = 1;
  localparam int PROGRAM = 2;
  localparam int ERASE = 3;

  typedef logic [N_MACROS-1:0][63:0] spare_maps_t;
  typedef queue_op_t op_queue_t[$];
  typedef int int_list_t[$];

  localparam spare_maps_t ALL_SPARE = '1;

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  logic              rst_n;
  logic              start;
  element_t          element;
  addr_t             start_addr;
  logic        [6:0] size;
  macro_t            macro;
  spare_maps_t       spare_map;
  logic              abort;
  logic              done;
  end_code_e         done_code;
  logic              op_valid;
  queue_op_t         op;
  logic              op_ready;
  logic              busy;

  zmb_march_decoder #(
      .N_MACROS   (N_MACROS),
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_element   (element),
      .i_start_addr(start_addr),
      .i_size      (size),
      .i_macro     (macro),
      .i_spare_map (spare_map),
      .i_abort     (abort),
      .i_done      (done),
      .i_done_code (done_code),
      .o_op_valid  (op_valid),
      .o_op        (op),
      .i_op_ready  (op_ready),
      .o_busy      (busy)
  );

  // ---------------------------------------------------------------------------
  // Sequencer side: ready and monitor
  // ---------------------------------------------------------------------------
  int        stall_percent;
  longint    cycle;
  queue_op_t received      [$];
  longint    pop_cycles    [$];

  always @(negedge i_clk) begin
    op_ready <= (stall_percent == 0) || ($urandom_range(99) >= stall_percent);
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (rst_n && op_valid && op_ready) begin
      received.push_back(op);
      pop_cycles.push_back(cycle);
    end
  end

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  int        model_kind;
  data_t     model_value;
  macro_t    model_macro;
  addr_t     model_start;
  int        model_size;
  int        pending_kind;
  data_t     pending_value;
  end_code_e model_code;

  function automatic data_t model_pattern(int background, bit invert);
    data_t word;
    for (int i = 0; i < DATA_W; i++) begin
      word[i] = (background == 0) ? 1'b0 : 1'((i >> (background - 1)) & 1);
    end
    return invert ? ~word : word;
  endfunction

  function automatic queue_op_t make_op(qop_kind_e kind, addr_t addr, data_t data, bit mass,
                                        int op_index, end_code_e code);
    queue_op_t item;
    item          = '0;
    item.kind     = kind;
    item.addr     = addr;
    item.data     = data;
    item.mass     = mass;
    item.op_index = 2'(op_index);
    item.end_code = code;
    return item;
  endfunction

  function automatic void model_reset();
    model_kind  = CONTENT_UNKNOWN;
    model_macro = '0;
    model_start = '0;
    model_size  = 0;
  endfunction

  // Checks the element in the order of the refusal list and returns the op
  // stream it must produce, END included
  function automatic op_queue_t model_start_element(element_t e, addr_t s_addr, int s_size,
                                                    macro_t m, spare_maps_t spare);
    op_queue_t   ops;
    addr_queue_t walk_addrs;
    int          used;
    bit          has_program;
    bit          has_erase;
    bit          reserved;
    bit          spare_ok;
    bit          illegal_program;
    bit          mass;
    int          first;
    int          kind;
    data_t       value;
    data_t       d;
    int          code;

    used        = int'(e.op_count_m1) + 1;
    d           = model_pattern(int'(e.background), e.invert);
    first       = int'((s_addr >> OFFSET_BITS) % SECTORS);
    has_program = 1'b0;
    has_erase   = 1'b0;
    reserved    = (e.count_mode == COUNT_RESERVED);
    for (int j = 0; j < used; j++) begin
      reserved |= e.op[j] >= 4;
      has_program |= e.op[j] == 2;
      has_erase |= e.op[j] == 3;
    end
    mass = e.mass_erase && has_erase;

    if (m != model_macro || s_addr != model_start || s_size != model_size) begin
      model_kind  = CONTENT_UNKNOWN;
      model_macro = m;
      model_start = s_addr;
      model_size  = s_size;
    end

    spare_ok = 1'b1;
    if (int'(m) < N_MACROS) begin
      for (int s = 0; s < SECTORS; s++) begin
        if ((mass || (s >= first && s < first + s_size)) && !spare[m][s]) spare_ok = 1'b0;
      end
    end

    kind            = model_kind;
    value           = model_value;
    illegal_program = 1'b0;
    for (int j = 0; j < used; j++) begin
      if (e.op[j] == 3) begin
        kind = CONTENT_ERASED;
      end else if (e.op[j] == 2) begin
        if (kind == CONTENT_UNKNOWN || (kind == CONTENT_DATA && (d & ~value) != '0))
          illegal_program = 1'b1;
        kind  = CONTENT_DATA;
        value = d;
      end
    end
    pending_kind  = kind;
    pending_value = value;

    if (reserved) code = END_RESERVED_OP;
    else if (has_erase && used > 1) code = END_ERASE_MIXED;
    else if (e.background > 7) code = END_BACKGROUND_RANGE;
    else if (int'(m) >= N_MACROS) code = END_BAD_MACRO;
    else if (s_size == 0 || s_addr % (1 << OFFSET_BITS) != 0 ||
             (s_addr >> (SECTOR_BITS + OFFSET_BITS)) != 0 || first + s_size > SECTORS)
      code = END_BAD_RANGE;
    else if ((has_program || has_erase) && !spare_ok) code = END_NOT_SPARE;
    else if (illegal_program) code = END_ZERO_TO_ONE;
    else code = END_OK;
    model_code = end_code_e'(code);

    if (code != END_OK) begin
      ops.push_back(make_op(QOP_END, '0, '0, 1'b0, 0, end_code_e'(code)));
      return ops;
    end

    if (mass) begin
      ops.push_back(make_op(QOP_ERASE, '0, '1, 1'b1, 0, END_OK));
    end else begin
      walk_addrs = walk(ROW_BITS, COL_BITS, first, s_size, e.down, int'(e.count_mode),
                        e.column_fast, has_erase);
      foreach (walk_addrs[i]) begin
        for (int j = 0; j < used; j++) begin
          case (e.op[j])
            0: ops.push_back(make_op(QOP_READ, walk_addrs[i], d, 1'b0, j, END_OK));
            1: ops.push_back(make_op(QOP_READ, walk_addrs[i], '1, 1'b0, j, END_OK));
            2: ops.push_back(make_op(QOP_PROGRAM, walk_addrs[i], d, 1'b0, j, END_OK));
            default: ops.push_back(make_op(QOP_ERASE, walk_addrs[i], '1, 1'b0, j, END_OK));
          endcase
        end
      end
    end
    ops.push_back(make_op(QOP_END, '0, '0, 1'b0, 0, END_OK));
    return ops;
  endfunction

  function automatic void model_done(end_code_e code);
    if (code == END_OK) begin
      model_kind  = pending_kind;
      model_value = pending_value;
    end else if (code == END_ABORTED || code == END_TIMEOUT) begin
      model_kind = CONTENT_UNKNOWN;
    end
  endfunction

  // Data of erase ops is not part of the interface, so it is not compared
  function automatic bit same_op(queue_op_t got, queue_op_t want);
    if (got.kind != want.kind) return 1'b0;
    case (want.kind)
      QOP_END: return got.end_code == want.end_code;
      QOP_ERASE:
      return got.addr == want.addr && got.mass == want.mass && got.op_index == want.op_index;
      default:
      return got.addr == want.addr && got.data == want.data && got.mass == 1'b0 &&
          got.op_index == want.op_index;
    endcase
  endfunction

  function automatic string show(queue_op_t item);
    return $sformatf(
        "kind %s addr %h op_index %0d mass %0b end %s data %h",
        item.kind.name(),
        item.addr,
        item.op_index,
        item.mass,
        item.end_code.name(),
        item.data
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Element helpers
  // ---------------------------------------------------------------------------
  // Slots past the op count get random codes, reserved ones included, because
  // they must be ignored.
  function automatic element_t make_element(int_list_t ops, bit down, int background, bit invert,
                                            int mode, bit column_fast, bit mass);
    element_t e;
    e             = '0;
    e.op_count_m1 = 2'(ops.size() - 1);
    for (int j = 0; j < 4; j++) e.op[j] = (j < ops.size()) ? 3'(ops[j]) : 3'($urandom);
    e.down        = down;
    e.background  = 4'(background);
    e.invert      = invert;
    e.count_mode  = count_mode_e'(mode);
    e.column_fast = column_fast;
    e.mass_erase  = mass;
    e.elem_id     = 8'($urandom);
    return e;
  endfunction

  function automatic addr_t sector_addr(int sector);
    return addr_t'(sector << OFFSET_BITS);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge i_clk);
  endtask

  task automatic send_done(end_code_e code);
    done      = 1'b1;
    done_code = code;
    @(negedge i_clk);
    done = 1'b0;
    model_done(code);
  endtask

  function automatic bit end_received();
    return received.size() != 0 && received[received.size()-1].kind == QOP_END;
  endfunction

  // Runs one element from start to the done pulse. An interrupt (abort,
  // timeout end or reset) is raised interrupt_cycle cycles after start unless
  // the end op was already taken. done_override replaces the code reported by
  // diagnosis when the element ends normally.
  task automatic run_element(input element_t e, input addr_t s_addr, input int s_size,
                             input macro_t m, input spare_maps_t spare, input int interrupt,
                             input int interrupt_cycle, input int done_override,
                             output end_code_e code);
    op_queue_t expected;
    int        waited;
    bit        interrupted;
    string     name;

    expected = model_start_element(e, s_addr, s_size, m, spare);
    name = $sformatf("element %h start %h size %0d macro %0d", e, s_addr, s_size, m);
    if (received.size() != 0) fail({"op before start: ", name});
    if (busy) fail({"busy before start: ", name});
    o_checks += 2;

    element    = e;
    start_addr = s_addr;
    size       = 7'(s_size);
    macro      = m;
    spare_map  = spare;
    start      = 1'b1;
    @(negedge i_clk);
    start       = 1'b0;
    waited      = 0;
    interrupted = 1'b0;

    while (!end_received()) begin
      if (interrupt != INTERRUPT_NONE && waited == interrupt_cycle) begin
        interrupted = 1'b1;
        case (interrupt)
          INTERRUPT_ABORT: abort = 1'b1;
          INTERRUPT_RESET: rst_n = 1'b0;
          default: begin
            done      = 1'b1;
            done_code = END_TIMEOUT;
          end
        endcase
        @(negedge i_clk);
        abort = 1'b0;
        done  = 1'b0;
        rst_n = 1'b1;
        break;
      end
      @(negedge i_clk);
      waited++;
      if (waited > ELEMENT_TIMEOUT) fail({"no end op: ", name});
    end

    // Nothing may follow the end op or the interrupt
    repeat (4) begin
      @(negedge i_clk);
      if (op_valid) fail({"op after the end: ", name});
    end
    if (busy) fail({"busy after the end: ", name});
    o_checks += 5;

    if (!interrupted || end_received()) begin
      if (received.size() != expected.size())
        fail($sformatf("%0d ops, expected %0d: %s", received.size(), expected.size(), name));
    end else if (received.size() >= expected.size()) begin
      fail($sformatf(
           "%0d ops after an interrupt, expected fewer than %0d: %s",
           received.size(),
           expected.size(),
           name
           ));
    end
    o_checks++;
    foreach (received[i]) begin
      o_checks++;
      if (!same_op(received[i], expected[i]))
        fail($sformatf(
             "op %0d is {%s}, expected {%s}: %s", i, show(received[i]), show(expected[i]), name));
    end

    if (interrupt == INTERRUPT_RESET && interrupted) begin
      model_reset();
      code = END_ABORTED;
    end else if (interrupted && !end_received()) begin
      if (interrupt == INTERRUPT_ABORT) begin
        wait_cycles($urandom_range(3));
        send_done(END_ABORTED);
        code = END_ABORTED;
      end else begin
        model_done(END_TIMEOUT);
        code = END_TIMEOUT;
      end
    end else begin
      code = received[received.size()-1].end_code;
      if (done_override >= 0) code = end_code_e'(done_override);
      wait_cycles($urandom_range(3));
      send_done(code);
    end
    received.delete();
    pop_cycles.delete();
  endtask

  // Runs an element to its end and checks the code the model gave
  task automatic expect_code(input element_t e, input addr_t s_addr, input int s_size,
                             input macro_t m, input spare_maps_t spare, input end_code_e want);
    end_code_e code;
    run_element(e, s_addr, s_size, m, spare, INTERRUPT_NONE, 0, -1, code);
    o_checks++;
    if (code != want) fail($sformatf("end code %s, the test expects %s", code.name(), want.name()));
  endtask

  task automatic reset_decoder(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge i_clk);
      if (op_valid || busy) fail("op valid or busy in reset");
      o_checks++;
    end
    rst_n = 1'b1;
    model_reset();
    received.delete();
    pop_cycles.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_refusal_reserved_op();
    expect_code(make_element('{4}, 0, 0, 0, 0, 0, 0), '0, 1, 0, ALL_SPARE, END_RESERVED_OP);
    expect_code(make_element('{0, 1, 7}, 1, 1, 0, 1, 1, 0), '0, 2, 0, ALL_SPARE, END_RESERVED_OP);
    expect_code(make_element('{0, 1, 2, 5}, 0, 2, 1, 2, 0, 0), '0, 1, 1, ALL_SPARE,
                END_RESERVED_OP);
    expect_code(make_element('{1}, 0, 0, 0, 3, 0, 0), '0, 1, 0, ALL_SPARE, END_RESERVED_OP);
    expect_code(make_element('{1}, 0, 0, 0, 2, 0, 0), '0, 1, 0, ALL_SPARE, END_OK);
  endtask

  task automatic test_refusal_erase_mixed();
    expect_code(make_element('{3, 0}, 0, 0, 0, 0, 0, 0), '0, 1, 0, ALL_SPARE, END_ERASE_MIXED);
    expect_code(make_element('{1, 1, 1, 3}, 1, 0, 0, 0, 0, 0), '0, 1, 0, ALL_SPARE,
                END_ERASE_MIXED);
    expect_code(make_element('{3, 3}, 0, 0, 0, 0, 0, 1), '0, 1, 0, ALL_SPARE, END_ERASE_MIXED);
  endtask

  task automatic test_refusal_background_range();
    expect_code(make_element('{0}, 0, 8, 0, 0, 0, 0), '0, 1, 0, ALL_SPARE, END_BACKGROUND_RANGE);
    expect_code(make_element('{3}, 1, 15, 1, 1, 0, 0), '0, 1, 0, ALL_SPARE, END_BACKGROUND_RANGE);
    expect_code(make_element('{0}, 0, 7, 1, 0, 0, 0), '0, 1, 0, ALL_SPARE, END_OK);
  endtask

  task automatic test_refusal_bad_macro();
    for (int m = N_MACROS; m < MAX_MACROS; m++) begin
      expect_code(make_element('{0}, 0, 0, 0, 0, 0, 0), '0, 1, macro_t'(m), ALL_SPARE,
                  END_BAD_MACRO);
    end
    expect_code(make_element('{0}, 0, 0, 0, 0, 0, 0), '0, 1, macro_t'(N_MACROS - 1), ALL_SPARE,
                END_OK);
  endtask

  task automatic test_refusal_bad_range();
    element_t e;
    e = make_element('{1}, 0, 0, 0, 0, 0, 0);
    expect_code(e, '0, 0, 0, ALL_SPARE, END_BAD_RANGE);
    expect_code(e, addr_t'(1), 1, 0, ALL_SPARE, END_BAD_RANGE);
    expect_code(e, sector_addr(1) | addr_t'(1 << (OFFSET_BITS - 1)), 1, 0, ALL_SPARE,
                END_BAD_RANGE);
    expect_code(e, addr_t'(1 << (SECTOR_BITS + OFFSET_BITS)), 1, 0, ALL_SPARE, END_BAD_RANGE);
    expect_code(e, addr_t'(1 << (ADDR_W - 1)), 1, 0, ALL_SPARE, END_BAD_RANGE);
    expect_code(e, sector_addr(SECTORS - 1), 2, 0, ALL_SPARE, END_BAD_RANGE);
    expect_code(e, '0, SECTORS + 1, 0, ALL_SPARE, END_BAD_RANGE);
    expect_code(e, '0, 127, 0, ALL_SPARE, END_BAD_RANGE);
    expect_code(e, sector_addr(SECTORS - 1), 1, 0, ALL_SPARE, END_OK);
    expect_code(e, '0, SECTORS, 0, ALL_SPARE, END_OK);
  endtask

  task automatic test_refusal_not_spare();
    spare_maps_t spare;
    // A program needs every sector of the range spare
    spare       = ALL_SPARE;
    spare[0][2] = 1'b0;
    expect_code(make_element('{2}, 0, 0, 0, 0, 0, 0), sector_addr(1), 2, 0, spare, END_NOT_SPARE);
    // Erase, last sector of the range
    spare = ALL_SPARE;
    spare[1][SECTORS-1] = 1'b0;
    expect_code(make_element('{3}, 1, 0, 0, 0, 0, 0), '0, SECTORS, 1, spare, END_NOT_SPARE);
    // Mass erase, a sector outside the range
    spare       = ALL_SPARE;
    spare[0][0] = 1'b0;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 1), sector_addr(SECTORS - 1), 1, 0, spare,
                END_NOT_SPARE);
    // Only the configured macro map counts
    spare    = '0;
    spare[1] = '1;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, 1, 0, spare, END_NOT_SPARE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, 1, 1, spare, END_OK);
    // Reads need no spare sector
    expect_code(make_element('{0, 1}, 0, 0, 0, 0, 0, 1), '0, SECTORS, 0, '0, END_OK);
  endtask

  task automatic test_refusal_zero_to_one();
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), sector_addr(1), 1, 0, ALL_SPARE,
                END_ZERO_TO_ONE);
    expect_code(make_element('{1, 2, 0}, 1, 0, 0, 0, 0, 0), sector_addr(1), 1, 0, ALL_SPARE,
                END_ZERO_TO_ONE);
  endtask

  task automatic test_refusal_priority();
    spare_maps_t spare;
    spare = '0;
    expect_code(make_element('{3, 6}, 0, 9, 0, 0, 0, 0), addr_t'(1), 0, 3, spare, END_RESERVED_OP);
    expect_code(make_element('{3, 2}, 0, 9, 0, 0, 0, 0), '0, 1, 0, ALL_SPARE, END_ERASE_MIXED);
    expect_code(make_element('{0}, 0, 12, 0, 0, 0, 0), '0, 1, 3, ALL_SPARE, END_BACKGROUND_RANGE);
    expect_code(make_element('{0}, 0, 0, 0, 0, 0, 0), addr_t'(1), 1, 3, ALL_SPARE, END_BAD_MACRO);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, 0, 0, spare, END_BAD_RANGE);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), '0, 1, 0, spare, END_NOT_SPARE);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), '0, 1, 0, ALL_SPARE, END_ZERO_TO_ONE);
  endtask

  task automatic test_content_state();
    addr_t     base;
    end_code_e code;
    base = sector_addr(1);
    stall_percent = 20;

    // Erase, then programs that only clear bits
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 1, 0, 0, 1, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{2}, 0, 2, 1, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{2}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);

    // D over DATA(~D) and all ones over erased
    expect_code(make_element('{3}, 1, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 3, 1, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 3, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{2}, 0, 7, 1, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 0, 1, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);

    // Several programs inside one element, checked in order
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2, 0, 2, 1}, 0, 4, 0, 2, 1, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{0, 2}, 0, 4, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);

    // A change of size, macro or start makes the content unknown
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 1, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 2, 1, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), sector_addr(2), 2, 0, ALL_SPARE,
                END_ZERO_TO_ONE);

    // Refused and read-only elements keep the stored state
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 9, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_BACKGROUND_RANGE);
    expect_code(make_element('{1, 1}, 1, 0, 0, 1, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 5, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);

    // An element that ends in timeout or abort leaves the content unknown
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    run_element(make_element('{1}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, INTERRUPT_NONE, 0,
                END_TIMEOUT, code);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    run_element(make_element('{1, 2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, INTERRUPT_ABORT, 30,
                -1, code);
    o_checks++;
    if (code != END_ABORTED) fail("abort did not end the element");
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    run_element(make_element('{0}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, INTERRUPT_TIMEOUT, 12,
                -1, code);
    expect_code(make_element('{2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_ZERO_TO_ONE);
  endtask

  task automatic test_abort();
    end_code_e code;
    stall_percent = 50;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
    // Abort in the check cycles, with a full queue and late in the walk
    for (int point = 1; point < 8; point++) begin
      run_element(make_element('{0, 1}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE,
                  INTERRUPT_ABORT, point, -1, code);
    end
    stall_percent = 95;
    run_element(make_element('{0, 1}, 1, 2, 0, 2, 0, 0), '0, SECTORS, 0, ALL_SPARE, INTERRUPT_ABORT,
                40, -1, code);
    stall_percent = 0;
    run_element(make_element('{0, 1}, 1, 2, 0, 2, 0, 0), '0, SECTORS, 0, ALL_SPARE, INTERRUPT_ABORT,
                2 * SECTORS * (1 << OFFSET_BITS) - 2, -1, code);
    run_element(make_element('{1}, 0, 0, 0, 1, 0, 0), '0, 1, 0, ALL_SPARE, INTERRUPT_TIMEOUT, 20,
                -1, code);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
  endtask

  task automatic test_op_stream();
    addr_t base;
    base = sector_addr(0);
    stall_percent = 40;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{1, 2}, 0, 1, 0, 0, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{0, 0}, 1, 1, 0, 1, 1, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{0, 0}, 1, 1, 0, 2, 0, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{3}, 1, 0, 0, 2, 1, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{0, 2, 1, 0}, 1, 6, 1, 2, 1, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{1, 2, 0, 0}, 1, 6, 1, 2, 1, 0), base, 2, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{0}, 0, 0, 0, 2, 0, 0), '0, SECTORS, 1, ALL_SPARE, END_OK);
    expect_code(make_element('{1, 0, 1}, 0, 3, 1, 1, 0, 0), '0, SECTORS, 1, ALL_SPARE, END_OK);
  endtask

  task automatic test_erase_sectors();
    spare_maps_t spare;
    stall_percent = 30;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), sector_addr(1), SECTORS - 1, 0, ALL_SPARE,
                END_OK);
    expect_code(make_element('{3}, 1, 5, 1, 2, 1, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{3}, 1, 0, 0, 1, 0, 0), sector_addr(SECTORS - 1), 1, 1, ALL_SPARE,
                END_OK);
    // Mass erase, then a program on the range is legal
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 1), sector_addr(2), 1, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 0, 2, 0, 0, 0, 0), sector_addr(2), 1, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{3}, 1, 0, 0, 0, 0, 1), '0, SECTORS, 1, ALL_SPARE, END_OK);
    // The mass flag alone does not make a read element an erase
    spare = '0;
    expect_code(make_element('{1}, 1, 0, 0, 0, 0, 1), sector_addr(1), 1, 0, spare, END_OK);
    spare       = ALL_SPARE;
    spare[1][1] = 1'b0;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 1), '0, 1, 1, spare, END_NOT_SPARE);
  endtask

  task automatic test_throughput();
    int        ops;
    end_code_e code;
    stall_percent = 0;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
    for (int kind = 0; kind < 2; kind++) begin
      void'(model_start_element(make_element('{0}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE));
      model_done(END_ABORTED);
      model_reset();
      reset_decoder(1);
      // Erase again after the reset so the program in the second pass is legal
      expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
      ops = 0;
      fork
        begin
          run_element(make_element(kind == 0 ? '{0, 1} : '{1, 2, 0}, kind, 1, 0, kind + 1, 1, 0),
                      '0, SECTORS, 0, ALL_SPARE, INTERRUPT_NONE, 0, -1, code);
        end
        begin
          @(posedge i_clk iff op_valid);
          @(negedge i_clk);
          while (1) begin
            if (pop_cycles.size() == 0) break;
            ops = pop_cycles.size();
            o_checks++;
            if (pop_cycles[ops-1] - pop_cycles[0] != ops - 1)
              fail($sformatf("%0d ops took %0d cycles", ops, pop_cycles[ops-1] - pop_cycles[0] + 1
                   ));
            if (end_received()) break;
            @(negedge i_clk);
          end
        end
      join
      o_checks++;
      if (code != END_OK) fail("throughput element refused");
      $display("throughput: %0d ops, one per cycle", ops);
    end
  endtask

  task automatic test_reset_mid_element();
    stall_percent = 30;
    for (int trial = 0; trial < 8; trial++) begin
      expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
      void'(model_start_element(
          make_element('{1, 2}, 1, 3, 0, 2, 0, 0), '0, SECTORS, 0, ALL_SPARE
      ));
      element    = make_element('{1, 2}, 1, 3, 0, 2, 0, 0);
      start_addr = '0;
      size       = 7'(SECTORS);
      macro      = '0;
      spare_map  = ALL_SPARE;
      start      = 1'b1;
      @(negedge i_clk);
      start = 1'b0;
      wait_cycles(trial * trial * 3);
      reset_decoder(1 + trial % 3);
      repeat (4) begin
        @(negedge i_clk);
        if (op_valid || busy) fail("op after reset");
        o_checks++;
      end
      expect_code(make_element('{2}, 1, 3, 0, 2, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_ZERO_TO_ONE);
    end
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
    expect_code(make_element('{2}, 1, 3, 0, 2, 0, 0), '0, SECTORS, 0, ALL_SPARE, END_OK);
  endtask

  task automatic test_random(int elements);
    element_t    e;
    addr_t       s_addr;
    int          s_size;
    macro_t      m;
    spare_maps_t spare;
    int          first;
    int          interrupt;
    int          done_override;
    end_code_e   code;
    int          codes         [16];

    first  = 0;
    s_size = SECTORS;
    m      = '0;
    s_addr = '0;
    for (int n = 0; n < elements; n++) begin
      stall_percent = $urandom_range(3) * 25;

      // Element fields, mostly legal
      e             = '0;
      e.op_count_m1 = 2'($urandom);
      for (int j = 0; j < 4; j++) begin
        e.op[j] = ($urandom_range(99) < 2) ? 3'($urandom_range(7, 4)) : 3'($urandom_range(2));
      end
      if ($urandom_range(99) < 30) begin
        e.op_count_m1 = ($urandom_range(99) < 90) ? 2'd0 : 2'($urandom);
        e.op[0]       = 3'd3;
      end
      e.down        = 1'($urandom);
      e.background  = ($urandom_range(99) < 5) ? 4'($urandom_range(15, 8)) : 4'($urandom_range(7));
      e.invert      = 1'($urandom);
      e.count_mode  = ($urandom_range(99) < 3) ? COUNT_RESERVED : count_mode_e'($urandom_range(2));
      e.column_fast = 1'($urandom);
      e.mass_erase  = ($urandom_range(99) < 10);
      e.elem_id     = 8'($urandom);

      // Range, mostly the one before
      if ($urandom_range(99) < 30) begin
        first  = $urandom_range(SECTORS - 1);
        s_size = $urandom_range(SECTORS - first, 1);
        s_addr = sector_addr(first);
        m      = macro_t'($urandom_range(N_MACROS - 1));
        if ($urandom_range(99) < 5) m = macro_t'($urandom_range(MAX_MACROS - 1));
        if ($urandom_range(99) < 3) s_size = $urandom_range(127);
        if ($urandom_range(99) < 3) s_addr = s_addr | addr_t'($urandom_range(1 << OFFSET_BITS));
      end
      spare = ALL_SPARE;
      if ($urandom_range(99) < 15) begin
        foreach (spare[i]) spare[i] = {$urandom, $urandom} | {$urandom, $urandom};
      end

      interrupt     = INTERRUPT_NONE;
      done_override = -1;
      case ($urandom_range(
          99
      ))
        0, 1, 2, 3, 4, 5, 6, 7: interrupt = INTERRUPT_ABORT;
        8, 9, 10, 11: interrupt = INTERRUPT_TIMEOUT;
        12, 13: done_override = END_TIMEOUT;
        14, 15: interrupt = INTERRUPT_RESET;
        default: ;
      endcase
      run_element(e, s_addr, s_size, m, spare, interrupt, $urandom_range(60), done_override, code);
      codes[code]++;
    end
    for (int c = 0; c < 10; c++) begin
      code = end_code_e'(c);
      $display("random: %0d elements ended %s", codes[c], code.name());
    end
  endtask

  // Default geometry: spare map over 64 sectors, 2048 words a sector
  task automatic test_spare_wide();
    spare_maps_t spare;
    stall_percent = 10;
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 2, ALL_SPARE, END_OK);
    expect_code(make_element('{3}, 1, 0, 0, 2, 0, 0), '0, SECTORS, 3, ALL_SPARE, END_OK);
    for (int sector = 0; sector < SECTORS; sector += 9) begin
      spare = ALL_SPARE;
      spare[1][sector] = 1'b0;
      expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 1, spare, END_NOT_SPARE);
      expect_code(make_element('{3}, 0, 0, 0, 0, 0, 1), sector_addr(SECTORS - 1), 1, 1, spare,
                  END_NOT_SPARE);
      expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS, 0, spare, END_OK);
    end
    spare               = ALL_SPARE;
    spare[3][SECTORS-1] = 1'b0;
    expect_code(make_element('{2}, 0, 0, 0, 0, 0, 0), sector_addr(SECTORS - 2), 2, 3, spare,
                END_NOT_SPARE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 1), sector_addr(SECTORS - 2), 2, 2, ALL_SPARE,
                END_OK);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), sector_addr(SECTORS - 1), 2, 2, ALL_SPARE,
                END_BAD_RANGE);
    expect_code(make_element('{3}, 0, 0, 0, 0, 0, 0), '0, SECTORS + 1, 2, ALL_SPARE, END_BAD_RANGE);
    expect_code(make_element('{3}, 1, 0, 0, 0, 0, 0), sector_addr(SECTORS - 1), 1, 2, ALL_SPARE,
                END_OK);
    stall_percent = 0;
    expect_code(make_element('{2, 0}, 1, 7, 0, 2, 1, 0), sector_addr(SECTORS - 1), 1, 2, ALL_SPARE,
                END_OK);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    int    elements;
    string test_name;
    o_done        = 1'b0;
    o_checks      = 0;
    rst_n         = 1'b0;
    start         = 1'b0;
    element       = '0;
    start_addr    = '0;
    size          = 7'd1;
    macro         = '0;
    spare_map     = '0;
    abort         = 1'b0;
    done          = 1'b0;
    done_code     = END_OK;
    stall_percent = 0;
    cycle         = 0;
    model_reset();
    wait (i_go);
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    case (test_name)
      "refusal_reserved_op":      test_refusal_reserved_op();
      "refusal_erase_mixed":      test_refusal_erase_mixed();
      "refusal_background_range": test_refusal_background_range();
      "refusal_bad_macro":        test_refusal_bad_macro();
      "refusal_bad_range":        test_refusal_bad_range();
      "refusal_not_spare":        test_refusal_not_spare();
      "refusal_zero_to_one":      test_refusal_zero_to_one();
      "refusal_priority":         test_refusal_priority();
      "content_state":            test_content_state();
      "abort":                    test_abort();
      "op_stream":                test_op_stream();
      "erase_sectors":            test_erase_sectors();
      "throughput":               test_throughput();
      "reset_mid_element":        test_reset_mid_element();
      "spare_wide":               test_spare_wide();
      "random": begin
        if (!$value$plusargs("ELEMENTS=%d", elements)) elements = 150;
        test_random(elements);
      end
      default:                    fail({"unknown test ", test_name});
    endcase
    o_done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_march_decoder;

  localparam longint WATCHDOG_CYCLES = 5_000_000;

  logic   clk;
  string  test_name;
  logic   small_go;
  logic   wide_go;
  logic   small_done;
  logic   wide_done;
  int     small_checks;
  int     wide_checks;
  longint cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  decoder_env #(
      .N_MACROS   (2),
      .SECTOR_BITS(2),
      .ROW_BITS   (3),
      .COL_BITS   (2),
      .QUEUE_DEPTH(4)
  ) u_small (
      .i_clk   (clk),
      .i_go    (small_go),
      .o_done  (small_done),
      .o_checks(small_checks)
  );

  decoder_env #(
      .N_MACROS   (4),
      .SECTOR_BITS(6),
      .ROW_BITS   (7),
      .COL_BITS   (4),
      .QUEUE_DEPTH(2)
  ) u_wide (
      .i_clk   (clk),
      .i_go    (wide_go),
      .o_done  (wide_done),
      .o_checks(wide_checks)
  );

  initial begin
    small_go = 1'b0;
    wide_go  = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("tb_march_decoder: test %s", test_name);
    if (test_name == "spare_wide") begin
      wide_go = 1'b1;
      wait (wide_done);
    end else begin
      small_go = 1'b1;
      wait (small_done);
    end
    // Sum the counts one edge after the last done, because a count and done
    // set in one time step reach this block in either order.
    @(posedge clk);
    $display("TEST PASSED (%0d checks)", small_checks + wide_checks);
    $finish;
  end

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog");
    end
  end

endmodule
