// =============================================================================
// zmb_sn_pkg.sv: scan network header, packet and register layouts
// =============================================================================

package zmb_sn_pkg;

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------
  localparam int HEADER_W     = 32;
  localparam int TYPE_W       = 4;
  localparam int NODE_ADDR_W  = 6;
  localparam int COUNT_W      = 16;
  localparam int HCHECK_W     = 6;
  localparam int HFIELDS_W    = TYPE_W + NODE_ADDR_W + COUNT_W;
  localparam int WORD_W       = 32;
  localparam int MAX_SUB_W    = 2;

  localparam logic [NODE_ADDR_W-1:0] BROADCAST = 6'd63;

  typedef logic [NODE_ADDR_W-1:0] node_addr_t;
  typedef logic [COUNT_W-1:0]     count_t;
  typedef logic [WORD_W-1:0]      word_t;

  // Codes 0 and 6 to 15 are reserved and put the network into its error state
  typedef enum logic [TYPE_W-1:0] {
    PKT_WRITE   = 4'd1,
    PKT_READ    = 4'd2,
    PKT_SCAN    = 4'd3,
    PKT_CAPTURE = 4'd4,
    PKT_UPDATE  = 4'd5
  } pkt_type_e;

  typedef struct packed {
    logic [HCHECK_W-1:0]    check;  // 31:26
    count_t                 count;  // 25:10
    node_addr_t             addr;   // 9:4
    logic [TYPE_W-1:0]      ptype;  // 3:0
  } header_t;

  // Header check: CRC-6, x^6 + x + 1, register cleared, fed with header bits
  // 0 to 25 in order. The register is stored most significant bit first, in
  // header bits 26 to 31, so a check over all 32 bits leaves zero.
  localparam logic [HCHECK_W-1:0] HCHECK_POLY = 6'h03;

  function automatic logic [HCHECK_W-1:0] header_check(input logic [HFIELDS_W-1:0] fields);
    logic [HCHECK_W-1:0] crc;
    logic                feedback;
    crc = '0;
    for (int i = 0; i < HFIELDS_W; i++) begin
      feedback = crc[HCHECK_W-1] ^ fields[i];
      crc      = {crc[HCHECK_W-2:0], 1'b0} ^ (feedback ? HCHECK_POLY : '0);
    end
    for (int i = 0; i < HCHECK_W; i++) begin
      header_check[i] = crc[HCHECK_W-1-i];
    end
  endfunction

  function automatic logic header_ok(input header_t header);
    return header.check == header_check(header[HFIELDS_W-1:0]);
  endfunction

  function automatic logic type_known(input logic [TYPE_W-1:0] ptype);
    return ptype inside {PKT_WRITE, PKT_READ, PKT_SCAN, PKT_CAPTURE, PKT_UPDATE};
  endfunction

  // ---------------------------------------------------------------------------
  // Address word of WRITE and READ
  // ---------------------------------------------------------------------------
  localparam int REG_ADDR_W = 16;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;

  typedef struct packed {
    logic [14:0] reserved;   // 31:17, ignored
    logic        increment;  // 16
    reg_addr_t   addr;       // 15:0
  } address_word_t;

  // ---------------------------------------------------------------------------
  // Parser view of the word at the node input
  // ---------------------------------------------------------------------------
  // Every flag is qualified by the input valid and is zero in the error state.
  // frame_word and index describe the current word and are don't-care when
  // payload is low.
  localparam int FRAME_W = 8;

  typedef logic [FRAME_W-1:0] frame_t;

  typedef struct packed {
    logic             header_last;  // last bus word of a header
    logic             payload;      // payload word of the current packet
    logic             first;        // first payload word
    logic             last;         // last payload word
    logic             addr_word;    // WRITE and READ: part of the address word
    logic             sub_first;    // first bus word of a 32-bit word
    logic             sub_last;     // last bus word of a 32-bit word
    logic [MAX_SUB_W-1:0] sub_index;  // bus word inside the 32-bit word
    frame_t           frame_word;   // SCAN: position inside the frame
    count_t           index;        // CAPTURE, UPDATE: payload word;
                                    // WRITE, READ: data word
  } sn_word_t;

  // ---------------------------------------------------------------------------
  // Node registers
  // ---------------------------------------------------------------------------
  localparam reg_addr_t NODE_ID          = 16'h0000;
  localparam reg_addr_t NODE_STATUS      = 16'h0001;
  localparam reg_addr_t NODE_FRAME_WORDS = 16'h0002;
  localparam reg_addr_t NODE_ENABLE      = 16'h0003;
  localparam reg_addr_t NODE_SLOT        = 16'h0004;
  localparam reg_addr_t NODE_CAPTURE_AT  = 16'h0005;
  localparam reg_addr_t INSTRUMENT_BASE  = 16'h0100;
  localparam reg_addr_t INSTRUMENT_LAST  = 16'h01FF;
  localparam int        INSTRUMENT_W     = 8;

  typedef logic [INSTRUMENT_W-1:0] instrument_addr_t;

  typedef enum logic [7:0] {
    KIND_REGISTER = 8'd1,
    KIND_SCAN     = 8'd2
  } node_kind_e;

  typedef struct packed {
    logic [7:0]  bus_width;   // 31:24
    logic [7:0]  max_chains;  // 23:16, 0 for a register node
    logic [1:0]  reserved;    // 15:14
    node_addr_t  node_addr;   // 13:8
    node_kind_e  kind;        // 7:0
  } node_id_t;

  // Sticky status bits, cleared by writing 1
  localparam int STATUS_WRITE_REFUSED = 0;
  localparam int STATUS_READ_REFUSED  = 1;
  localparam int STATUS_CAPTURE_SHORT = 2;
  localparam int STATUS_SLOT_OUTSIDE  = 3;
  localparam int STATUS_W             = 4;

  typedef struct packed {
    logic [7:0] chains;  // 23:16, 1 to MAX_CHAINS
    logic [7:0] lane;    // 15:8
    frame_t     word;    // 7:0
  } slot_t;

  localparam slot_t SLOT_RESET = '{chains: 8'd1, lane: 8'd0, word: 8'd0};

endpackage
