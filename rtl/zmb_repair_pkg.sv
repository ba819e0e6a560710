// =============================================================================
// zmb_repair_pkg.sv: fuse session format, commands and repair layouts
// =============================================================================

package zmb_repair_pkg;

  // ---------------------------------------------------------------------------
  // Fuse macro
  // ---------------------------------------------------------------------------
  localparam int FUSE_ADDR_W = 16;
  localparam int FUSE_WORD_W = 32;
  localparam int WIDTH_W     = 16;

  typedef logic [FUSE_ADDR_W-1:0] fuse_addr_t;
  typedef logic [FUSE_WORD_W-1:0] fuse_word_t;
  typedef logic [WIDTH_W-1:0]     width_t;

  // ---------------------------------------------------------------------------
  // Session header
  // ---------------------------------------------------------------------------
  // Header bit i is fuse start + i. The check is a CRC-8, x^8 + x^2 + x + 1,
  // register cleared, fed with header bits 0 to 23 in order and stored most
  // significant bit first in bits 24 to 31.
  localparam int                 SESSION_HEADER_W = 32;
  localparam int                 SESSION_CRC_W    = 16;
  localparam logic [7:0]         SESSION_MARKER   = 8'hA5;
  localparam logic [7:0]         HEADER_CRC_POLY  = 8'h07;

  typedef struct packed {
    logic [7:0]  check;   // 31:24
    logic [15:0] length;  // 23:8, payload fuses
    logic [7:0]  marker;  // 7:0
  } session_header_t;

  function automatic logic [7:0] session_check(input logic [23:0] fields);
    logic [7:0] crc;
    logic       feedback;
    crc = '0;
    for (int i = 0; i < 24; i++) begin
      feedback = crc[7] ^ fields[i];
      crc      = {crc[6:0], 1'b0} ^ (feedback ? HEADER_CRC_POLY : 8'h00);
    end
    for (int i = 0; i < 8; i++) begin
      session_check[i] = crc[7-i];
    end
  endfunction

  // Session CRC: CRC-16, x^16 + x^12 + x^5 + 1, register preset to all ones,
  // fed with the header and payload fuses in address order and stored most
  // significant bit first in the 16 fuses after the payload. Run over the
  // whole session the register ends at zero.
  localparam logic [15:0] SESSION_CRC_POLY = 16'h1021;
  localparam logic [15:0] SESSION_CRC_INIT = 16'hFFFF;

  function automatic logic [15:0] crc16_step(input logic [15:0] crc, input logic bit_in);
    logic feedback;
    feedback = crc[15] ^ bit_in;
    return {crc[14:0], 1'b0} ^ (feedback ? SESSION_CRC_POLY : 16'h0000);
  endfunction

  // ---------------------------------------------------------------------------
  // Payload tokens
  // ---------------------------------------------------------------------------
  // A token is 9 fuses: a kind fuse, then 8 value fuses, least significant
  // first. A run carries length - 1 (1 to 256 zeros). A literal carries the
  // next image bits in image order, fewer than 8 at the end of the image with
  // the unused value fuses 0.
  localparam int   TOKEN_W      = 9;
  localparam int   TOKEN_VALUE_W = 8;
  localparam logic TOKEN_LITERAL = 1'b0;
  localparam logic TOKEN_RUN     = 1'b1;
  localparam int   RUN_MAX       = 256;

  // ---------------------------------------------------------------------------
  // Commands and results
  // ---------------------------------------------------------------------------
  localparam int CMD_W    = 4;
  localparam int RESULT_W = 8;

  typedef enum logic [CMD_W-1:0] {
    CMD_NONE          = 4'd0,
    CMD_LOAD          = 4'd1,
    CMD_PROGRAM       = 4'd2,
    CMD_READ_FUSE     = 4'd3,
    CMD_CHAIN_ACCESS  = 4'd4,
    CMD_CHAIN_RELEASE = 4'd5
  } command_e;

  typedef enum logic [RESULT_W-1:0] {
    RES_NONE              = 8'd0,
    RES_OK                = 8'd1,
    RES_REFUSED_KEY       = 8'd2,
    RES_REFUSED_NOT_LOADED = 8'd3,
    RES_REFUSED_DROPPED   = 8'd4,
    RES_REFUSED_EMPTY     = 8'd5,
    RES_REFUSED_NO_ROOM   = 8'd6,
    RES_REFUSED_CHAIN_HELD = 8'd7,
    RES_REFUSED_UNKNOWN   = 8'd8,
    RES_REFUSED_ADDRESS   = 8'd9,
    RES_FUSE_NOT_BLOWN    = 8'd10,
    RES_FUSE_UNEXPECTED   = 8'd11,
    RES_APPLY_FAILED      = 8'd12,
    RES_BUSY_TIMEOUT      = 8'd13,
    RES_IMAGE_CHANGED     = 8'd14
  } result_e;

  localparam logic [31:0] PROGRAM_KEY = 32'hF05E_C0DE;

  // ---------------------------------------------------------------------------
  // Controller registers, offsets from the instrument base
  // ---------------------------------------------------------------------------
  localparam logic [7:0] REG_COMMAND     = 8'h00;
  localparam logic [7:0] REG_STATUS      = 8'h01;
  localparam logic [7:0] REG_RESULT      = 8'h02;
  localparam logic [7:0] REG_SESSIONS    = 8'h03;
  localparam logic [7:0] REG_FUSE_END    = 8'h04;
  localparam logic [7:0] REG_FAIL_ADDR   = 8'h05;
  localparam logic [7:0] REG_FUSE_DATA   = 8'h06;
  localparam logic [7:0] REG_KEY         = 8'h07;
  localparam logic [7:0] REG_PULSE_WIDTH = 8'h08;
  localparam logic [7:0] REG_PROG_TIMING = 8'h09;
  localparam logic [7:0] REG_MAX_PULSES  = 8'h0A;

  typedef struct packed {
    logic [15:0]     word;      // 31:16, READ_FUSE word address
    logic [10:0]     reserved;  // 15:5
    logic            margin;    // 4, READ_FUSE at margin
    logic [CMD_W-1:0] code;     // 3:0
  } command_t;

  localparam int ST_BUSY          = 0;
  localparam int ST_REPAIR_VALID  = 1;
  localparam int ST_REPAIR_ERROR  = 2;
  localparam int ST_CHAIN_ACCESS  = 3;
  localparam int ST_DROPPED       = 4;
  localparam int ST_NO_SESSION    = 5;
  localparam int ST_FALLBACK      = 6;
  localparam int ST_HEADER_ERROR  = 7;
  localparam int ST_APPLY_RERUN   = 8;
  localparam int ST_CMD_REFUSED   = 9;
  localparam int ST_LIST_FULL     = 10;
  localparam int ST_LOADED        = 11;
  localparam int ST_COMMAND_LSB   = 12;
  localparam int ST_COMMAND_MSB   = 15;

  // Register reset values
  localparam width_t     PULSE_WIDTH_RESET = 16'd320;
  localparam width_t     PROG_SETUP_RESET  = 16'd16;
  localparam width_t     PROG_HOLD_RESET   = 16'd16;
  localparam logic [3:0] MAX_PULSES_RESET  = 4'd8;

  // ---------------------------------------------------------------------------
  // Fuse sequencer requests
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FUSE_READ     = 2'd0,
    FUSE_PULSE    = 2'd1,
    FUSE_PROG_OFF = 2'd2
  } fuse_op_e;

  // ---------------------------------------------------------------------------
  // SRAM repair register
  // ---------------------------------------------------------------------------
  // Two spare rows and one spare column. Image bit i of the chain is bit
  // i mod SRAM_REPAIR_BITS of SRAM i / SRAM_REPAIR_BITS.
  localparam int SRAM_ROW_W         = 9;
  localparam int SRAM_COL_W         = 6;
  localparam int SRAM_REPAIR_BITS_DEFAULT = 2 * (1 + SRAM_ROW_W) + 1 + SRAM_COL_W;

  typedef struct packed {
    logic [SRAM_COL_W-1:0] col;        // 26:21
    logic                  col_en;     // 20
    logic [SRAM_ROW_W-1:0] row1;       // 19:11
    logic                  row1_en;    // 10
    logic [SRAM_ROW_W-1:0] row0;       // 9:1
    logic                  row0_en;    // 0
  } sram_repair_t;

  // ---------------------------------------------------------------------------
  // Repair controller parts
  // ---------------------------------------------------------------------------
  // Fuse arithmetic is done on REPAIR_SPAN_W bits so that a start, a header, a
  // CRC and the longest payload add up without wrapping.
  localparam int REPAIR_SPAN_W      = FUSE_ADDR_W + 2;
  localparam int REPAIR_WORD_ADDR_W = FUSE_ADDR_W - 5;
  localparam int REPAIR_FILL_W      = $clog2(3 * FUSE_WORD_W + 1);
  localparam int REPAIR_FRAME_FUSES = SESSION_HEADER_W + SESSION_CRC_W;

  typedef logic [REPAIR_SPAN_W-1:0] repair_span_t;
  typedef logic [REPAIR_WORD_ADDR_W-1:0] repair_word_addr_t;
  typedef logic [REPAIR_FILL_W-1:0] repair_fill_t;

  localparam repair_span_t REPAIR_FRAME_SPAN = repair_span_t'(REPAIR_FRAME_FUSES);

  function automatic logic [15:0] repair_crc_feed(input logic [15:0] crc, input logic [31:0] bits,
                                                  input int count);
    logic [15:0] value;
    value = crc;
    for (int i = 0; i < 32; i++) begin
      if (i < count) value = crc16_step(value, bits[i]);
    end
    return value;
  endfunction

  function automatic logic [4:0] repair_first_one(input logic [31:0] bits);
    logic [4:0] index;
    index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (bits[i]) index = 5'(i);
    end
    return index;
  endfunction

endpackage
