// =============================================================================
// zmb_pkg.sv: shared types, layouts and codes
// =============================================================================

package zmb_pkg;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int ADDR_W          = 17;
  localparam int DATA_W          = 72;
  localparam int CHECK_W         = 8;
  localparam int MACRO_W         = 2;
  localparam int MAX_MACROS      = 4;
  localparam int MAX_SECTOR_BITS = 6;
  localparam int MAX_SECTORS     = 64;
  localparam int SECTOR_COUNT_W  = 7;
  localparam int ELEMENT_ID_W    = 8;
  localparam int PULSE_COUNT_W   = 4;
  localparam int WIDTH_W         = 16;
  localparam int REG_ADDR_W      = 6;
  localparam int REG_DATA_W      = 32;

  typedef logic [ADDR_W-1:0]          addr_t;
  typedef logic [DATA_W-1:0]          data_t;
  typedef logic [MACRO_W-1:0]         macro_t;
  typedef logic [MAX_SECTORS-1:0]     spare_map_t;
  typedef logic [PULSE_COUNT_W-1:0]   pulse_count_t;
  typedef logic [WIDTH_W-1:0]         width_t;
  typedef logic [REG_ADDR_W-1:0]      reg_addr_t;
  typedef logic [REG_DATA_W-1:0]      reg_data_t;

  // ---------------------------------------------------------------------------
  // Flash macro port
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MARGIN_NORMAL         = 2'd0,
    MARGIN_PROGRAM_VERIFY = 2'd1,
    MARGIN_ERASE_VERIFY   = 2'd2,
    MARGIN_OVER_ERASE     = 2'd3
  } margin_e;

  typedef struct packed {
    addr_t   addr;
    data_t   wdata;
    logic    read;
    margin_e margin;
    logic    prog;
    logic    erase;
    logic    erase_mass;
    logic    suspend;
  } flash_req_t;

  typedef struct packed {
    data_t rdata;
    logic  busy;
  } flash_rsp_t;

  // ---------------------------------------------------------------------------
  // Flash sequencer (control, op datapath and pin side)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PH_READ       = 3'd0,
    PH_PROGRAM    = 3'd1,
    PH_ERASE      = 3'd2,
    PH_OVER_ERASE = 3'd3,
    PH_SOFT       = 3'd4
  } seq_phase_e;

  typedef enum logic [2:0] {
    STROBE_HOLD    = 3'd0,  // strobes as they are
    STROBE_READ    = 3'd1,  // new read access
    STROBE_PROGRAM = 3'd2,  // program pulse, new or resumed
    STROBE_ERASE   = 3'd3,  // erase pulse, new or resumed
    STROBE_SPLIT   = 3'd4,  // program dropped, erase suspended
    STROBE_RELEASE = 3'd5,  // parked erase kept only under the preempt
    STROBE_STOP    = 3'd6   // program and erase dropped
  } seq_strobe_e;

  typedef enum logic [2:0] {
    REC_NONE        = 3'd0,
    REC_TIMEOUT_END = 3'd1,
    REC_ABORT       = 3'd2,
    REC_TIMEOUT     = 3'd3,
    REC_END         = 3'd4
  } seq_record_e;

  // Steps of the op datapath, one cycle each
  typedef struct packed {
    logic        load;     // op taken from the queue
    logic        pulse;    // new pulse (counts, address, first data)
    logic        read;     // new read of the next word
    logic        sample;   // read data taken
    logic        advance;  // sweep reads ahead of the check
    logic        restore;  // back to the word still to be checked
    logic        check;    // sampled word judged
    seq_record_e record;   // end, abort and timeout records
  } seq_step_t;

  // ---------------------------------------------------------------------------
  // March element (WIR payload)
  // ---------------------------------------------------------------------------
  // Op codes 4 to 7 are reserved and refused by the decoder
  localparam logic [2:0] OP_READ0   = 3'd0;
  localparam logic [2:0] OP_READ1   = 3'd1;
  localparam logic [2:0] OP_PROGRAM = 3'd2;
  localparam logic [2:0] OP_ERASE   = 3'd3;

  typedef enum logic [1:0] {
    COUNT_BINARY   = 2'd0,
    COUNT_GRAY     = 2'd1,
    COUNT_LFSR     = 2'd2,
    COUNT_RESERVED = 2'd3
  } count_mode_e;

  typedef struct packed {
    logic [ELEMENT_ID_W-1:0] elem_id;      // 31:24
    logic                    mass_erase;   // 23
    logic                    column_fast;  // 22
    count_mode_e             count_mode;   // 21:20
    logic                    invert;       // 19
    logic [3:0]              background;   // 18:15
    logic [3:0][2:0]         op;           // 14:3, op[0] in 5:3
    logic [1:0]              op_count_m1;  // 2:1
    logic                    down;         // 0
  } element_t;

  // ---------------------------------------------------------------------------
  // Element end codes
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    END_OK               = 4'd0,
    END_RESERVED_OP      = 4'd1,
    END_ERASE_MIXED      = 4'd2,
    END_BACKGROUND_RANGE = 4'd3,
    END_BAD_MACRO        = 4'd4,
    END_BAD_RANGE        = 4'd5,
    END_NOT_SPARE        = 4'd6,
    END_ZERO_TO_ONE      = 4'd7,
    END_ABORTED          = 4'd8,
    END_TIMEOUT          = 4'd9
  } end_code_e;

  // ---------------------------------------------------------------------------
  // Fail types
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FAIL_READ                = 3'd0,
    FAIL_PROGRAM             = 3'd1,
    FAIL_ERASE               = 3'd2,
    FAIL_OVER_ERASE          = 3'd3,
    FAIL_OVER_ERASE_REPAIRED = 3'd4,
    FAIL_TIMEOUT             = 3'd5
  } fail_type_e;

  // ---------------------------------------------------------------------------
  // Op queue entry (decoder to sequencer)
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    QOP_READ    = 2'd0,
    QOP_PROGRAM = 2'd1,
    QOP_ERASE   = 2'd2,
    QOP_END     = 2'd3
  } qop_kind_e;

  typedef struct packed {
    qop_kind_e kind;
    addr_t     addr;
    data_t     data;       // expected word for reads, D for programs
    logic      mass;       // erase of the whole macro
    logic [1:0] op_index;
    end_code_e end_code;   // end records only
  } queue_op_t;

  // ---------------------------------------------------------------------------
  // Result record (sequencer to diagnosis)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RES_READ       = 3'd0,
    RES_PROGRAM    = 3'd1,
    RES_ERASE      = 3'd2,
    RES_OVER_ERASE = 3'd3,
    RES_REPAIRED   = 3'd4,
    RES_TIMEOUT    = 3'd5,
    RES_END        = 3'd6
  } result_kind_e;

  typedef struct packed {
    result_kind_e kind;
    logic         fail;      // program, erase and over-erase verdicts
    addr_t        addr;
    logic [1:0]   op_index;
    pulse_count_t pulses;
    data_t        rdata;
    data_t        expected;
    end_code_e    end_code;  // end records only
  } result_t;

  // ---------------------------------------------------------------------------
  // Fail record (fail log, ERR registers)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    macro_t                  macro;
    addr_t                   addr;
    logic [ELEMENT_ID_W-1:0] elem_id;
    logic [1:0]              op_index;
    fail_type_e              fail_type;
    pulse_count_t            pulses;
    data_t                   rdata;
    data_t                   expected;
  } fail_record_t;

  // ---------------------------------------------------------------------------
  // Wrapper register map (32-bit words)
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_START_ADDR     = 6'h00;
  localparam reg_addr_t REG_SIZE           = 6'h01;
  localparam reg_addr_t REG_MACRO          = 6'h02;
  localparam reg_addr_t REG_MODE           = 6'h03;
  localparam reg_addr_t REG_PROG_WIDTH     = 6'h04;
  localparam reg_addr_t REG_SOFT_WIDTH     = 6'h05;
  localparam reg_addr_t REG_ERASE_WIDTH    = 6'h06;
  localparam reg_addr_t REG_ERASE_PRESCALE = 6'h07;
  localparam reg_addr_t REG_MAX_PULSES     = 6'h08;
  localparam reg_addr_t REG_ELEMENT        = 6'h0C;
  localparam reg_addr_t REG_CONTROL        = 6'h10;
  localparam reg_addr_t REG_STATUS         = 6'h11;
  localparam reg_addr_t REG_ERR_ADDR       = 6'h12;
  localparam reg_addr_t REG_ERR_DATA0      = 6'h13;
  localparam reg_addr_t REG_ERR_DATA1      = 6'h14;
  localparam reg_addr_t REG_ERR_DATA2      = 6'h15;
  localparam reg_addr_t REG_OVERFLOW       = 6'h16;
  localparam reg_addr_t REG_LOG_ADDR       = 6'h18;
  localparam reg_addr_t REG_LOG_DATA0      = 6'h19;
  localparam reg_addr_t REG_LOG_DATA1      = 6'h1A;
  localparam reg_addr_t REG_LOG_DATA2      = 6'h1B;
  localparam reg_addr_t REG_LOG_EXP0       = 6'h1C;
  localparam reg_addr_t REG_LOG_EXP1       = 6'h1D;
  localparam reg_addr_t REG_LOG_EXP2       = 6'h1E;
  localparam reg_addr_t REG_HIST_BASE      = 6'h20;

  // Configuration reset values
  localparam width_t       PROG_WIDTH_RESET     = 16'd512;
  localparam width_t       SOFT_WIDTH_RESET     = 16'd128;
  localparam width_t       ERASE_WIDTH_RESET    = 16'd256;
  localparam width_t       ERASE_PRESCALE_RESET = 16'd255;
  localparam pulse_count_t PROG_MAX_RESET       = 4'd8;
  localparam pulse_count_t ERASE_MAX_RESET      = 4'd8;
  localparam pulse_count_t SOFT_MAX_RESET       = 4'd4;

  // CONTROL bits
  localparam int CONTROL_CONTINUE      = 0;
  localparam int CONTROL_ABORT         = 1;
  localparam int CONTROL_LOG_POP       = 2;
  localparam int CONTROL_LOG_CLEAR     = 3;
  localparam int CONTROL_HIST_CLEAR    = 4;
  localparam int CONTROL_CLEAR_REFUSED = 5;

  // STATUS bits
  localparam int STATUS_FINISH     = 0;
  localparam int STATUS_ERROR      = 1;
  localparam int STATUS_HALTED     = 2;
  localparam int STATUS_BUSY       = 3;
  localparam int STATUS_REFUSED    = 4;
  localparam int STATUS_ABORTED    = 5;
  localparam int STATUS_TIMEOUT    = 6;
  localparam int STATUS_SATURATED  = 7;
  localparam int STATUS_END_CODE   = 8;   // 11:8
  localparam int STATUS_LOG_COUNT  = 12;  // 16:12

  // ---------------------------------------------------------------------------
  // Fail log and histogram
  // ---------------------------------------------------------------------------
  localparam int LOG_DEPTH      = 16;
  localparam int LOG_COUNT_W    = 5;
  localparam int OVERFLOW_W     = 24;
  localparam int HIST_BINS      = 16;
  localparam int HIST_COUNTER_W = 24;

endpackage
