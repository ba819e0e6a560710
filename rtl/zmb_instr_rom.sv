// =============================================================================
// zmb_instr_rom.sv: ROM March program of the dedicated controller
// =============================================================================

module zmb_instr_rom
  import zmb_pkg::*;
#(
    parameter int SECTOR_BITS = 6
) (
    input  logic        i_clk,
    input  logic        i_read,
    input  logic [ 5:0] i_addr,
    output logic [31:0] o_data
);

  // ---------------------------------------------------------------------------
  // Instruction fields
  // ---------------------------------------------------------------------------
  localparam logic [3:0] OPCODE_END = 4'd0;
  localparam logic [3:0] OPCODE_SELECT = 4'd1;
  localparam logic [3:0] OPCODE_WRITE_REG = 4'd2;
  localparam logic [3:0] OPCODE_ELEMENT = 4'd3;
  localparam logic [3:0] OPCODE_NOMINAL = 4'd8;

  localparam logic [31:0] INSTR_END = {OPCODE_END, 28'd0};
  localparam logic [31:0] INSTR_ELEMENT = {OPCODE_ELEMENT, 28'd0};
  localparam logic [31:0] INSTR_NOMINAL = {OPCODE_NOMINAL, 28'd0};

  // Every present wrapper, and the whole macro of each
  localparam logic [3:0] ALL_WRAPPERS = 4'hF;
  localparam logic [21:0] MACRO_SECTORS = 22'(1 << SECTOR_BITS);

  // Element fields
  localparam logic UP = 1'b0;
  localparam logic DOWN = 1'b1;
  localparam logic TRUE = 1'b1;
  localparam logic FALSE = 1'b0;
  localparam logic [2:0] R0 = OP_READ0;
  localparam logic [2:0] R1 = OP_READ1;
  localparam logic [2:0] PG = OP_PROGRAM;
  localparam logic [2:0] ER = OP_ERASE;

  // ---------------------------------------------------------------------------
  // Instruction builders
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] select(logic [3:0] mask);
    return {OPCODE_SELECT, 24'd0, mask};
  endfunction

  function automatic logic [31:0] write_reg(reg_addr_t register, logic [21:0] value);
    return {OPCODE_WRITE_REG, register, value};
  endfunction

  // Unused op slots hold read-0, which the decoder ignores past the op count
  function automatic logic [31:0] element(
      logic [7:0] id, logic down, logic [2:0] op0, logic [2:0] op1, logic [2:0] op2,
      logic [2:0] op3, int op_count, logic [3:0] background, logic invert, logic mass_erase);
    element_t value;
    value.elem_id     = id;
    value.mass_erase  = mass_erase;
    value.column_fast = 1'b0;
    value.count_mode  = COUNT_BINARY;
    value.invert      = invert;
    value.background  = background;
    value.op[0]       = op0;
    value.op[1]       = op1;
    value.op[2]       = op2;
    value.op[3]       = op3;
    value.op_count_m1 = 2'(op_count - 1);
    value.down        = down;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  logic [31:0] word;

  // verilog_format: off
  always_comb begin
    case (i_addr)
      // range, mode and nominal pulse settings
      6'd0:  word = select(ALL_WRAPPERS);
      6'd1:  word = write_reg(REG_START_ADDR, 22'd0);
      6'd2:  word = write_reg(REG_SIZE,       MACRO_SECTORS);
      6'd3:  word = write_reg(REG_MACRO,      22'd0);
      6'd4:  word = write_reg(REG_MODE,       22'd0);
      6'd5:  word = INSTR_NOMINAL;

      // sector erase, then patterns 1 to 5 and their inverses, each on an
      // erased macro
      //                         id     dir   op0 op1 op2 op3 ops bg    inv    mass
      6'd6:  word = INSTR_ELEMENT;
      6'd7:  word = element(8'd1,  UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, FALSE);
      6'd8:  word = INSTR_ELEMENT;
      6'd9:  word = element(8'd2,  UP,   R1, PG, R0, R0, 3,  4'd1, FALSE, FALSE);
      6'd10: word = INSTR_ELEMENT;
      6'd11: word = element(8'd3,  UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd12: word = INSTR_ELEMENT;
      6'd13: word = element(8'd4,  UP,   R1, PG, R0, R0, 3,  4'd1, TRUE,  FALSE);
      6'd14: word = INSTR_ELEMENT;
      6'd15: word = element(8'd5,  UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd16: word = INSTR_ELEMENT;
      6'd17: word = element(8'd6,  DOWN, R1, PG, R0, R0, 3,  4'd2, FALSE, FALSE);
      6'd18: word = INSTR_ELEMENT;
      6'd19: word = element(8'd7,  UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd20: word = INSTR_ELEMENT;
      6'd21: word = element(8'd8,  DOWN, R1, PG, R0, R0, 3,  4'd2, TRUE,  FALSE);
      6'd22: word = INSTR_ELEMENT;
      6'd23: word = element(8'd9,  UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd24: word = INSTR_ELEMENT;
      6'd25: word = element(8'd10, UP,   R1, PG, R0, R0, 3,  4'd3, FALSE, FALSE);
      6'd26: word = INSTR_ELEMENT;
      6'd27: word = element(8'd11, UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd28: word = INSTR_ELEMENT;
      6'd29: word = element(8'd12, DOWN, R1, PG, R0, R0, 3,  4'd3, TRUE,  FALSE);
      6'd30: word = INSTR_ELEMENT;
      6'd31: word = element(8'd13, UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd32: word = INSTR_ELEMENT;
      6'd33: word = element(8'd14, UP,   R1, PG, R0, R0, 3,  4'd4, FALSE, FALSE);
      6'd34: word = INSTR_ELEMENT;
      6'd35: word = element(8'd15, UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd36: word = INSTR_ELEMENT;
      6'd37: word = element(8'd16, DOWN, R1, PG, R0, R0, 3,  4'd4, TRUE,  FALSE);
      6'd38: word = INSTR_ELEMENT;
      6'd39: word = element(8'd17, UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd40: word = INSTR_ELEMENT;
      6'd41: word = element(8'd18, UP,   R1, PG, R0, R0, 3,  4'd5, FALSE, FALSE);
      6'd42: word = INSTR_ELEMENT;
      6'd43: word = element(8'd19, UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd44: word = INSTR_ELEMENT;
      6'd45: word = element(8'd20, DOWN, R1, PG, R0, R0, 3,  4'd5, TRUE,  FALSE);

      // ~D6 then D7 on one erase, legal because the zeros of ~D6 (bits 32 to
      // 63) lie inside those of D7 (bits 0 to 63)
      6'd46: word = INSTR_ELEMENT;
      6'd47: word = element(8'd21, UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd48: word = INSTR_ELEMENT;
      6'd49: word = element(8'd22, UP,   R1, PG, R0, R0, 3,  4'd6, TRUE,  FALSE);
      6'd50: word = INSTR_ELEMENT;
      6'd51: word = element(8'd23, DOWN, PG, R0, R0, R0, 2,  4'd7, FALSE, FALSE);

      // ~D7, D6 and the solid background on one erase, legal because the
      // zeros of ~D7 (bits 64 to 71) lie inside those of D6
      6'd52: word = INSTR_ELEMENT;
      6'd53: word = element(8'd24, UP,   ER, R0, R0, R0, 1,  4'd0, FALSE, TRUE);
      6'd54: word = INSTR_ELEMENT;
      6'd55: word = element(8'd25, DOWN, R1, PG, R0, R0, 3,  4'd7, TRUE,  FALSE);
      6'd56: word = INSTR_ELEMENT;
      6'd57: word = element(8'd26, UP,   PG, R0, R0, R0, 2,  4'd6, FALSE, FALSE);
      6'd58: word = INSTR_ELEMENT;
      6'd59: word = element(8'd27, UP,   PG, R0, R0, R0, 1,  4'd0, FALSE, FALSE);
      6'd60: word = INSTR_ELEMENT;
      6'd61: word = element(8'd28, UP,   R0, PG, R0, R0, 2,  4'd0, FALSE, FALSE);

      default: word = INSTR_END;
    endcase
  end
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Registered read
  // ---------------------------------------------------------------------------
  // The data flop has no reset because the controller reads before it uses
  always_ff @(posedge i_clk) begin
    if (i_read) o_data <= word;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (SECTOR_BITS >= 1 && SECTOR_BITS <= MAX_SECTOR_BITS)
    else $fatal(1, "zmb_instr_rom: SECTOR_BITS out of range");
  end

  a_address_known :
  assert property (@(posedge i_clk) i_read |-> !$isunknown(i_addr));

  a_read_data :
  assert property (@(posedge i_clk) i_read |=> o_data == $past(word));

endmodule
