// =============================================================================
// tb_dedicated_pkg.sv: dedicated-top encoders, probes and op predictor
// =============================================================================

package tb_dedicated_pkg;

  import zmb_pkg::*;
  import zmb_flash_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry of the testbench build
  // ---------------------------------------------------------------------------
  localparam int N_MACROS = 4;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int T_HV = 2;
  localparam int WATCHDOG_LIMIT = 1024;
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int SECTOR_WORDS = 1 << OFFSET_BITS;
  localparam int WORDS = SECTORS * SECTOR_WORDS;
  localparam int PROGRAM_WORDS = 64;

  localparam logic [71:0] ALL_ONES = {72{1'b1}};

  // ---------------------------------------------------------------------------
  // System port commands
  // ---------------------------------------------------------------------------
  localparam logic [3:0] SYS_STATUS = 4'd0;
  localparam logic [3:0] SYS_LOAD_RAM = 4'd1;
  localparam logic [3:0] SYS_WRITE_SPARE = 4'd2;
  localparam logic [3:0] SYS_READ_SPARE = 4'd3;
  localparam logic [3:0] SYS_START = 4'd4;
  localparam logic [3:0] SYS_RESUME = 4'd5;
  localparam logic [3:0] SYS_WRAPPER_READ = 4'd6;
  localparam logic [3:0] SYS_WRAPPER_WRITE = 4'd7;
  localparam logic [3:0] SYS_WRAPPER_CONTROL = 4'd8;
  localparam logic [3:0] SYS_LINK_RESET = 4'd9;

  // STATUS word of the system port
  localparam int SYS_BUSY = 0;
  localparam int SYS_DONE = 1;
  localparam int SYS_FAIL = 2;
  localparam int SYS_HALTED = 3;
  localparam int SYS_HALTED_SET = 4;  // 7:4
  localparam int SYS_INCOMPLETE = 8;  // 11:8
  localparam int SYS_ERROR_SET = 12;  // 15:12

  // ---------------------------------------------------------------------------
  // Instruction encoders
  // ---------------------------------------------------------------------------
  localparam logic [3:0] OPC_END = 4'd0;
  localparam logic [3:0] OPC_SELECT = 4'd1;
  localparam logic [3:0] OPC_WRITE_REG = 4'd2;
  localparam logic [3:0] OPC_ELEMENT = 4'd3;
  localparam logic [3:0] OPC_LOAD_COUNT = 4'd4;
  localparam logic [3:0] OPC_LOOP = 4'd5;
  localparam logic [3:0] OPC_JUMP = 4'd6;
  localparam logic [3:0] OPC_BRANCH_FAIL = 4'd7;
  localparam logic [3:0] OPC_NOMINAL = 4'd8;

  function automatic bit [31:0] ins_end();
    return {OPC_END, 28'd0};
  endfunction

  function automatic bit [31:0] ins_select(int mask);
    return {OPC_SELECT, 24'd0, 4'(mask)};
  endfunction

  function automatic bit [31:0] ins_write_reg(reg_addr_t register, int value);
    return {OPC_WRITE_REG, register, 22'(value)};
  endfunction

  function automatic bit [31:0] ins_element();
    return {OPC_ELEMENT, 28'd0};
  endfunction

  function automatic bit [31:0] ins_load_count(int count);
    return {OPC_LOAD_COUNT, 12'd0, 16'(count)};
  endfunction

  function automatic bit [31:0] ins_loop(int target);
    return {OPC_LOOP, 22'd0, 6'(target)};
  endfunction

  function automatic bit [31:0] ins_jump(int target);
    return {OPC_JUMP, 22'd0, 6'(target)};
  endfunction

  function automatic bit [31:0] ins_branch_fail(int target);
    return {OPC_BRANCH_FAIL, 22'd0, 6'(target)};
  endfunction

  function automatic bit [31:0] ins_nominal();
    return {OPC_NOMINAL, 28'd0};
  endfunction

  // ---------------------------------------------------------------------------
  // Elements and data words
  // ---------------------------------------------------------------------------
  function automatic element_t element(
      bit down, int op_count, logic [2:0] op0, logic [2:0] op1, logic [2:0] op2, int background,
      bit invert, count_mode_e mode, bit column_fast, bit mass_erase, int elem_id);
    element_t e;
    e             = '0;
    e.down        = down;
    e.op_count_m1 = 2'(op_count - 1);
    e.op[0]       = op0;
    e.op[1]       = op1;
    e.op[2]       = op2;
    e.background  = 4'(background);
    e.invert      = invert;
    e.count_mode  = mode;
    e.column_fast = column_fast;
    e.mass_erase  = mass_erase;
    e.elem_id     = 8'(elem_id);
    return e;
  endfunction

  function automatic element_t erase_element(bit mass, int elem_id);
    return element(1'b0, 1, OP_ERASE, 3'd0, 3'd0, 0, 1'b0, COUNT_BINARY, 1'b0, mass, elem_id);
  endfunction

  function automatic logic [71:0] pattern(int index, bit invert);
    logic [71:0] word;
    for (int i = 0; i < 72; i++) word[i] = (index == 0) ? 1'b0 : 1'(i >> (index - 1));
    return invert ? ~word : word;
  endfunction

  // ---------------------------------------------------------------------------
  // Wrapper probes, written by the bound checker
  // ---------------------------------------------------------------------------
  bit wrapper_rst_n[N_MACROS];
  bit wrapper_rst_live[N_MACROS];
  bit wrapper_locked[N_MACROS];
  longint unsigned finish_cycle[N_MACROS];
  longint unsigned cycle;
  int probe_errors;
  int locked_element_reads;
  string probe_messages[$];

  function automatic void probe_error(string text);
    probe_errors++;
    probe_messages.push_back(text);
    $display("ERROR: %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Fault-free op stream of an element
  // ---------------------------------------------------------------------------
  typedef struct {
    flash_op_kind_e kind;
    addr_t          addr;
    data_t          data;
    margin_e        margin;
  } pin_op_t;

  function automatic int lfsr_next(int state, int n);
    int taps[$];
    int feedback = 0;
    int mask = (1 << n) - 1;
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
    foreach (taps[i]) feedback ^= (state >> (taps[i] - 1)) & 1;
    if ((state & (mask >> 1)) == 0) feedback ^= 1;
    return ((state << 1) | feedback) & mask;
  endfunction

  function automatic void sector_offsets(count_mode_e mode, bit down, ref int offsets[$]);
    int state = 0;
    offsets.delete();
    for (int i = 0; i < SECTOR_WORDS; i++) begin
      case (mode)
        COUNT_GRAY: offsets.push_back(i ^ (i >> 1));
        COUNT_LFSR: begin
          offsets.push_back(state);
          state = lfsr_next(state, OFFSET_BITS);
        end
        default: offsets.push_back(i);
      endcase
    end
    if (down) offsets.reverse();
  endfunction

  function automatic addr_t word_address(int sector, int offset, bit column_fast);
    int row;
    int column;
    if (column_fast) begin
      column = offset & ((1 << COL_BITS) - 1);
      row    = offset >> COL_BITS;
    end else begin
      row    = offset & ((1 << ROW_BITS) - 1);
      column = offset >> ROW_BITS;
    end
    return addr_t'((sector << OFFSET_BITS) | (row << COL_BITS) | column);
  endfunction

  function automatic pin_op_t pin_op(flash_op_kind_e kind, addr_t addr, data_t data,
                                     margin_e margin);
    pin_op_t op;
    op.kind   = kind;
    op.addr   = addr;
    op.data   = data;
    op.margin = margin;
    return op;
  endfunction

  // Healthy cells: one pulse passes every program and erase verify
  function automatic void predict_element(element_t e, int first_sector, int count,
                                          ref pin_op_t ops[$]);
    int    sectors[$];
    int    offsets[$];
    data_t word = pattern(int'(e.background), e.invert);

    for (int s = 0; s < count; s++) sectors.push_back(first_sector + s);
    if (e.down) sectors.reverse();

    if (e.op[0] == OP_ERASE && e.mass_erase) begin
      ops.push_back(pin_op(FLASH_MASS_ERASE, '0, ALL_ONES, MARGIN_NORMAL));
      for (int a = 0; a < WORDS; a++)
      ops.push_back(pin_op(FLASH_READ, addr_t'(a), ALL_ONES, MARGIN_ERASE_VERIFY));
      for (int a = 0; a < WORDS; a++)
      ops.push_back(pin_op(FLASH_READ, addr_t'(a), ALL_ONES, MARGIN_OVER_ERASE));
      return;
    end

    if (e.op[0] == OP_ERASE) begin
      foreach (sectors[i]) begin
        addr_t base = addr_t'(sectors[i] << OFFSET_BITS);
        ops.push_back(pin_op(FLASH_ERASE, base, ALL_ONES, MARGIN_NORMAL));
        for (int a = 0; a < SECTOR_WORDS; a++)
        ops.push_back(pin_op(FLASH_READ, base + addr_t'(a), ALL_ONES, MARGIN_ERASE_VERIFY));
        for (int a = 0; a < SECTOR_WORDS; a++)
        ops.push_back(pin_op(FLASH_READ, base + addr_t'(a), ALL_ONES, MARGIN_OVER_ERASE));
      end
      return;
    end

    sector_offsets(e.count_mode, e.down, offsets);
    foreach (sectors[i])
    foreach (offsets[k]) begin
      addr_t addr = word_address(sectors[i], offsets[k], e.column_fast);
      for (int j = 0; j <= int'(e.op_count_m1); j++)
      case (e.op[j])
        OP_READ0: ops.push_back(pin_op(FLASH_READ, addr, word, MARGIN_NORMAL));
        OP_READ1: ops.push_back(pin_op(FLASH_READ, addr, ALL_ONES, MARGIN_NORMAL));
        default: begin
          ops.push_back(pin_op(FLASH_PROGRAM, addr, word, MARGIN_NORMAL));
          ops.push_back(pin_op(FLASH_READ, addr, word, MARGIN_PROGRAM_VERIFY));
        end
      endcase
    end
  endfunction

  function automatic string kind_name(flash_op_kind_e kind);
    case (kind)
      FLASH_READ:         return "read";
      FLASH_PROGRAM:      return "program";
      FLASH_SOFT_PROGRAM: return "soft program";
      FLASH_ERASE:        return "erase";
      default:            return "mass erase";
    endcase
  endfunction

endpackage
