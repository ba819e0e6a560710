// =============================================================================
// zmb_repair_ctrl.sv: fuse repair autoload, program and chain ownership
// =============================================================================

module zmb_repair_ctrl
  import zmb_repair_pkg::*;
#(
    parameter int CHAIN_BITS = 864,
    parameter int FUSE_BITS  = 2048
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Register port
    input  logic              i_reg_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reads have no side effect
    input  logic              i_reg_read,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ 7:0] i_reg_addr,
    input  logic       [31:0] i_reg_wdata,
    output logic       [31:0] o_reg_rdata,
    output logic              o_reg_hit,
    // Repair chain node
    input  logic              i_node_shift,
    input  logic              i_node_scan_in,
    output logic              o_node_scan_out,
    input  logic              i_node_capture,
    input  logic              i_node_update,
    // Repair chain
    output logic              o_chain_shift,
    output logic              o_chain_in,
    input  logic              i_chain_out,
    output logic              o_chain_capture,
    output logic              o_chain_update,
    output logic              o_chain_clear,
    // Fuse sequencer
    output logic              o_req_valid,
    input  logic              i_req_ready,
    output fuse_op_e          o_req_op,
    output fuse_addr_t        o_req_addr,
    output logic              o_req_margin,
    input  logic              i_done,
    input  fuse_word_t        i_rdata,
    input  logic              i_timeout,
    output width_t            o_pulse_width,
    output width_t            o_prog_setup,
    output width_t            o_prog_hold,
    input  logic              i_prog_on,
    // Repair state
    output logic              o_repair_valid,
    output logic              o_repair_error
);

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  // Fuse arithmetic is done on SPAN_W bits so that a start, a header, a CRC
  // and the longest payload add up without wrapping.
  // verilog_format: off
  localparam int WORD_ADDR_W  = FUSE_ADDR_W - 5;
  localparam int SPAN_W       = FUSE_ADDR_W + 2;
  localparam int WINDOW_W     = 3 * FUSE_WORD_W;
  localparam int FILL_W       = $clog2(WINDOW_W + 1);
  localparam int SEG_LEN_W    = 6;
  localparam int COUNT_SAT_W  = 8;
  localparam int FRAME_FUSES  = SESSION_HEADER_W + SESSION_CRC_W;
  // verilog_format: on

  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [SEG_LEN_W-1:0] seg_len_t;

  // verilog_format: off
  localparam span_t      FUSE_SPAN  = span_t'(FUSE_BITS);
  localparam span_t      FRAME_SPAN = span_t'(FRAME_FUSES);
  localparam word_addr_t LAST_WORD  = word_addr_t'((FUSE_BITS - 1) >> 5);
  localparam span_t      LENGTH_MAX = span_t'(16'hFFFF);
  // verilog_format: on

  typedef enum logic [4:0] {
    S_IDLE,
    S_LOAD_START,
    S_CHK_HEADER,
    S_CHK_PAYLOAD,
    S_CHK_END,
    S_APPLY_START,
    S_APPLY_HEADER,
    S_APPLY_EVAL,
    S_APPLY_PAYLOAD,
    S_APPLY_CRC,
    S_APPLY_CHECK,
    S_APPLY_FAIL,
    S_LOAD_CLEAR,
    S_LOAD_FINISH,
    S_READ,
    S_READ_WAIT,
    S_PRG_CAPTURE,
    S_PRG_SIZE,
    S_PRG_SIZE_EVAL,
    S_PRG_PULSE,
    S_PRG_VERIFY,
    S_PRG_RETRY,
    S_PRG_RETRY_WAIT,
    S_PRG_DRAIN,
    S_PRG_OFF,
    S_PRG_FINISH
  } state_e;


  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] crc_feed(input logic [15:0] crc, input logic [31:0] bits,
                                           input int count);
    logic [15:0] value;
    value = crc;
    for (int i = 0; i < 32; i++) begin
      if (i < count) value = crc16_step(value, bits[i]);
    end
    return value;
  endfunction

  function automatic logic [4:0] first_one(input logic [31:0] bits);
    logic [4:0] index;
    index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (bits[i]) index = 5'(i);
    end
    return index;
  endfunction

  function automatic logic header_passes(input logic [31:0] header, input span_t start);
    session_header_t fields;
    logic            marker_ok;
    logic            check_ok;
    logic            fits;
    fields    = session_header_t'(header);
    marker_ok = (fields.marker == SESSION_MARKER);
    check_ok  = (fields.check == session_check(header[23:0]));
    fits      = (start + FRAME_SPAN + span_t'(fields.length) <= FUSE_SPAN);
    return marker_ok && check_ok && fits;
  endfunction


  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                       state_r;
  state_e                       state_nxt;
  command_t                     command_r;
  command_t                     command_nxt;
  logic       [           31:0] key_r;
  logic       [           31:0] key_nxt;
  width_t                       pulse_width_r;
  width_t                       pulse_width_nxt;
  width_t                       prog_setup_r;
  width_t                       prog_setup_nxt;
  width_t                       prog_hold_r;
  width_t                       prog_hold_nxt;
  logic       [            3:0] max_pulses_r;
  logic       [            3:0] max_pulses_nxt;
  result_e                      result_r;
  result_e                      result_nxt;
  result_e                      outcome_r;
  result_e                      outcome_nxt;
  logic       [      CMD_W-1:0] result_cmd_r;
  logic       [      CMD_W-1:0] result_cmd_nxt;
  logic       [      CMD_W-1:0] status_cmd_r;
  logic       [      CMD_W-1:0] status_cmd_nxt;

  // Status
  logic                         access_r;
  logic                         access_nxt;
  logic                         dropped_r;
  logic                         dropped_nxt;
  logic                         no_session_r;
  logic                         no_session_nxt;
  logic                         fallback_r;
  logic                         fallback_nxt;
  logic                         header_error_r;
  logic                         header_error_nxt;
  logic                         apply_rerun_r;
  logic                         apply_rerun_nxt;
  logic                         cmd_refused_r;
  logic                         cmd_refused_nxt;
  logic                         list_full_r;
  logic                         list_full_nxt;
  logic                         loaded_r;
  logic                         loaded_nxt;
  logic                         repair_valid_r;
  logic                         repair_valid_nxt;
  logic                         repair_error_r;
  logic                         repair_error_nxt;
  logic       [COUNT_SAT_W-1:0] passed_r;
  logic       [COUNT_SAT_W-1:0] passed_nxt;
  logic       [COUNT_SAT_W-1:0] failed_r;
  logic       [COUNT_SAT_W-1:0] failed_nxt;
  fuse_addr_t                   applied_start_r;
  fuse_addr_t                   applied_start_nxt;
  fuse_addr_t                   fuse_end_r;
  fuse_addr_t                   fuse_end_nxt;
  fuse_addr_t                   fail_addr_r;
  fuse_addr_t                   fail_addr_nxt;
  fuse_word_t                   fuse_data_r;
  fuse_word_t                   fuse_data_nxt;

  // Pass state
  span_t                        cursor_r;
  span_t                        cursor_nxt;
  span_t                        next_start_r;
  span_t                        next_start_nxt;
  logic       [           31:0] header_r;
  logic       [           31:0] header_nxt;
  span_t                        remaining_r;
  span_t                        remaining_nxt;
  logic       [           15:0] crc_r;
  logic       [           15:0] crc_nxt;
  logic                         odd_length_r;
  logic                         odd_length_nxt;
  logic                         found_r;
  logic                         found_nxt;
  logic                         failed_after_r;
  logic                         failed_after_nxt;
  span_t                        last_start_r;
  span_t                        last_start_nxt;
  span_t                        last_length_r;
  span_t                        last_length_nxt;
  logic                         rerun_r;
  logic                         rerun_nxt;
  logic                         end_ok_r;
  logic                         end_ok_nxt;

  // Program state
  span_t                        length_r;
  span_t                        length_nxt;
  logic                         literal_r;
  logic                         literal_nxt;
  span_t                        session_end_r;
  span_t                        session_end_nxt;
  logic                         programming_r;
  logic                         programming_nxt;
  logic                         seg_valid_r;
  logic                         seg_valid_nxt;
  logic       [           31:0] seg_bits_r;
  logic       [           31:0] seg_bits_nxt;
  seg_len_t                     seg_len_r;
  seg_len_t                     seg_len_nxt;
  span_t                        seg_addr_r;
  span_t                        seg_addr_nxt;
  logic                         req_pending_r;
  logic                         req_pending_nxt;
  span_t                        retry_addr_r;
  span_t                        retry_addr_nxt;
  logic       [            3:0] retry_count_r;
  logic       [            3:0] retry_count_nxt;

  // Fuse stream
  logic                         stream_r;
  logic                         stream_nxt;
  logic       [           31:0] window;
  fill_t                        fill;
  logic                         stream_inflight;
  logic                         stream_valid;
  fuse_addr_t                   stream_addr;
  logic                         stream_margin;
  logic                         restart;
  fuse_addr_t                   restart_addr;
  word_addr_t                   restart_last;
  logic                         restart_margin;
  fill_t                        consume;
  logic                         own_valid;

  // ---------------------------------------------------------------------------
  // Encoder and decoder
  // ---------------------------------------------------------------------------
  logic                         enc_start;
  logic                         enc_bit_valid;
  logic                         enc_bit_ready;
  logic                         enc_token_valid;
  // The size pass needs only the kind of each token
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    TOKEN_W-1:0] enc_token;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         enc_token_ready;
  logic                         enc_done;
  logic                         enc_session;
  logic                         enc_seg_valid;
  logic       [           31:0] enc_seg_bits;
  seg_len_t                     enc_seg_len;
  fuse_addr_t                   enc_seg_addr;
  logic                         enc_seg_ready;
  logic                         enc_session_done;

  logic                         dec_start;
  logic                         dec_count_only;
  logic                         dec_token_valid;
  logic                         dec_token_ready;
  logic                         dec_bit_valid;
  logic                         dec_bit;
  logic                         dec_complete;
  logic                         dec_error;

  zmb_repair_encoder #(
      .CHAIN_BITS(CHAIN_BITS)
  ) u_encoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (enc_start),
      .i_bit_valid   (enc_bit_valid),
      .i_bit         (i_chain_out),
      .o_bit_ready   (enc_bit_ready),
      .o_token_valid (enc_token_valid),
      .o_token       (enc_token),
      .i_token_ready (enc_token_ready),
      .o_done        (enc_done),
      .i_session     (enc_session),
      .i_header      (header_r),
      .i_base        (fuse_end_r),
      .o_seg_valid   (enc_seg_valid),
      .o_seg_bits    (enc_seg_bits),
      .o_seg_len     (enc_seg_len),
      .o_seg_addr    (enc_seg_addr),
      .i_seg_ready   (enc_seg_ready),
      .o_session_done(enc_session_done)
  );

  zmb_repair_decoder #(
      .CHAIN_BITS(CHAIN_BITS)
  ) u_decoder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (dec_start),
      .i_count_only    (dec_count_only),
      .i_token_valid   (dec_token_valid),
      .i_token         (window[TOKEN_W-1:0]),
      .i_restart       (restart),
      .i_restart_addr  (restart_addr),
      .i_restart_last  (restart_last),
      .i_restart_margin(restart_margin),
      .i_stream_on     (stream_r),
      .i_consume       (consume),
      .o_read_valid    (stream_valid),
      .o_read_addr     (stream_addr),
      .o_read_margin   (stream_margin),
      .i_read_ready    (i_req_ready && !own_valid),
      .i_done          (i_done),
      .i_timeout       (i_timeout),
      .i_rdata         (i_rdata),
      .o_window        (window),
      .o_fill          (fill),
      .o_inflight      (stream_inflight),
      .o_token_ready   (dec_token_ready),
      .o_bit_valid     (dec_bit_valid),
      .o_bit           (dec_bit),
      .o_complete      (dec_complete),
      .o_error         (dec_error)
  );

  // ---------------------------------------------------------------------------
  // Fuse requests
  // ---------------------------------------------------------------------------
  // At most one request is outstanding, because the sequencer takes the next
  // one no earlier than the cycle of the last one's done. The passes' own
  // requests go ahead of the stream reads, which wait while they run.
  fuse_op_e   own_op;
  fuse_addr_t own_addr;
  logic       own_margin;
  logic       accepted;
  logic       own_done;
  logic       timed_out;

  always_comb begin
    if (own_valid) begin
      o_req_valid  = 1'b1;
      o_req_op     = own_op;
      o_req_addr   = own_addr;
      o_req_margin = own_margin;
    end else begin
      o_req_valid  = stream_valid;
      o_req_op     = FUSE_READ;
      o_req_addr   = stream_addr;
      o_req_margin = stream_margin;
    end
  end

  assign accepted  = o_req_valid && i_req_ready;
  assign own_done  = i_done && req_pending_r;
  assign timed_out = i_done && i_timeout;

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  logic busy;
  logic command_write;
  logic command_take;
  logic drop;

  assign busy          = (state_r != S_IDLE);
  assign command_write = i_reg_write && (i_reg_addr == REG_COMMAND);
  assign command_take  = command_write && !busy;
  assign drop          = !access_r && (i_node_shift || i_node_capture || i_node_update);

  always_comb begin
    o_reg_rdata = '0;
    case (i_reg_addr)
      REG_COMMAND:     o_reg_rdata = command_r;
      REG_STATUS: begin
        o_reg_rdata[ST_BUSY]                       = busy;
        o_reg_rdata[ST_REPAIR_VALID]               = repair_valid_r;
        o_reg_rdata[ST_REPAIR_ERROR]               = repair_error_r;
        o_reg_rdata[ST_CHAIN_ACCESS]               = access_r;
        o_reg_rdata[ST_DROPPED]                    = dropped_r;
        o_reg_rdata[ST_NO_SESSION]                 = no_session_r;
        o_reg_rdata[ST_FALLBACK]                   = fallback_r;
        o_reg_rdata[ST_HEADER_ERROR]               = header_error_r;
        o_reg_rdata[ST_APPLY_RERUN]                = apply_rerun_r;
        o_reg_rdata[ST_CMD_REFUSED]                = cmd_refused_r;
        o_reg_rdata[ST_LIST_FULL]                  = list_full_r;
        o_reg_rdata[ST_LOADED]                     = loaded_r;
        o_reg_rdata[ST_COMMAND_MSB:ST_COMMAND_LSB] = status_cmd_r;
      end
      REG_RESULT:      o_reg_rdata = {20'b0, result_cmd_r, result_r};
      REG_SESSIONS:    o_reg_rdata = {applied_start_r, failed_r, passed_r};
      REG_FUSE_END:    o_reg_rdata = {16'b0, fuse_end_r};
      REG_FAIL_ADDR:   o_reg_rdata = {16'b0, fail_addr_r};
      REG_FUSE_DATA:   o_reg_rdata = fuse_data_r;
      REG_PULSE_WIDTH: o_reg_rdata = {16'b0, pulse_width_r};
      REG_PROG_TIMING: o_reg_rdata = {prog_hold_r, prog_setup_r};
      REG_MAX_PULSES:  o_reg_rdata = {28'b0, max_pulses_r};
      default:         o_reg_rdata = '0;
    endcase
  end

  always_comb begin
    case (i_reg_addr)
      REG_COMMAND, REG_KEY, REG_PULSE_WIDTH, REG_PROG_TIMING, REG_MAX_PULSES: o_reg_hit = 1'b1;
      REG_STATUS, REG_RESULT, REG_SESSIONS, REG_FUSE_END, REG_FAIL_ADDR, REG_FUSE_DATA:
      o_reg_hit = !i_reg_write;
      default: o_reg_hit = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Chain ownership
  // ---------------------------------------------------------------------------
  logic own_shift;
  logic own_in;
  logic own_capture;
  logic own_update;
  logic own_clear;

  assign o_chain_shift   = access_r ? i_node_shift : own_shift;
  assign o_chain_in      = access_r ? i_node_scan_in : own_in;
  assign o_chain_capture = access_r ? i_node_capture : own_capture;
  assign o_chain_update  = access_r ? i_node_update : own_update;
  assign o_chain_clear   = !access_r && own_clear;
  assign o_node_scan_out = access_r && i_chain_out;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic         load_begin;
  logic         chk_token;
  logic         apply_token;
  span_t        header_length;
  logic  [31:0] window_header;
  span_t        window_length;
  logic  [15:0] session_crc;
  logic  [31:0] seg_mask;
  logic  [31:0] seg_diff;
  logic  [ 4:0] pulse_index;
  logic  [ 4:0] diff_index;
  span_t        diff_addr;
  logic  [ 3:0] pulses_now;
  logic  [ 4:0] retry_offset;
  logic  [ 3:0] pulse_limit;
  logic         seg_take;
  logic         seg_finish;

  assign header_length = span_t'(header_r[23:8]);
  assign window_header = window;
  assign window_length = span_t'(window[23:8]);
  assign session_crc = crc_feed(crc_r, {16'b0, window[15:0]}, 16);
  assign seg_mask = (seg_len_r == seg_len_t'(32)) ? '1 : ((32'd1 << seg_len_r) - 1'b1);
  assign seg_diff = (window ^ seg_bits_r) & seg_mask;
  assign pulse_index = first_one(seg_bits_r);
  assign diff_index = first_one(seg_diff);
  assign diff_addr = seg_addr_r + span_t'(diff_index);
  assign pulses_now = (diff_addr == retry_addr_r) ? retry_count_r : 4'd1;
  assign retry_offset = 5'(retry_addr_r - seg_addr_r);
  assign pulse_limit = (max_pulses_r == '0) ? 4'd1 : max_pulses_r;

  assign chk_token     = (state_r == S_CHK_PAYLOAD) && (remaining_r >= span_t'(TOKEN_W))
      && (fill >= fill_t'(TOKEN_W));
  assign apply_token   = (state_r == S_APPLY_PAYLOAD) && (remaining_r >= span_t'(TOKEN_W))
      && (fill >= fill_t'(TOKEN_W)) && !dec_error;

  assign dec_count_only = (state_r != S_APPLY_PAYLOAD);
  assign dec_token_valid = chk_token || apply_token;

  // Segments of the program and verify passes: header, tokens, CRC
  assign enc_session = (state_r == S_PRG_PULSE) || (state_r == S_PRG_VERIFY);
  assign enc_seg_ready = enc_session && !seg_valid_r;
  assign seg_take = enc_seg_ready && enc_seg_valid;
  assign seg_finish = enc_seg_ready && enc_session_done;

  always_comb begin
    state_nxt         = state_r;
    command_nxt       = command_r;
    key_nxt           = key_r;
    pulse_width_nxt   = pulse_width_r;
    prog_setup_nxt    = prog_setup_r;
    prog_hold_nxt     = prog_hold_r;
    max_pulses_nxt    = max_pulses_r;
    result_nxt        = result_r;
    outcome_nxt       = outcome_r;
    result_cmd_nxt    = result_cmd_r;
    status_cmd_nxt    = status_cmd_r;
    access_nxt        = access_r;
    dropped_nxt       = dropped_r;
    no_session_nxt    = no_session_r;
    fallback_nxt      = fallback_r;
    header_error_nxt  = header_error_r;
    apply_rerun_nxt   = apply_rerun_r;
    cmd_refused_nxt   = cmd_refused_r;
    list_full_nxt     = list_full_r;
    loaded_nxt        = loaded_r;
    repair_valid_nxt  = repair_valid_r;
    repair_error_nxt  = repair_error_r;
    passed_nxt        = passed_r;
    failed_nxt        = failed_r;
    applied_start_nxt = applied_start_r;
    fuse_end_nxt      = fuse_end_r;
    fail_addr_nxt     = fail_addr_r;
    fuse_data_nxt     = fuse_data_r;
    cursor_nxt        = cursor_r;
    next_start_nxt    = next_start_r;
    header_nxt        = header_r;
    remaining_nxt     = remaining_r;
    crc_nxt           = crc_r;
    odd_length_nxt    = odd_length_r;
    found_nxt         = found_r;
    failed_after_nxt  = failed_after_r;
    last_start_nxt    = last_start_r;
    last_length_nxt   = last_length_r;
    rerun_nxt         = rerun_r;
    end_ok_nxt        = end_ok_r;
    length_nxt        = length_r;
    literal_nxt       = literal_r;
    session_end_nxt   = session_end_r;
    programming_nxt   = programming_r;
    seg_valid_nxt     = seg_valid_r;
    seg_bits_nxt      = seg_bits_r;
    seg_len_nxt       = seg_len_r;
    seg_addr_nxt      = seg_addr_r;
    retry_addr_nxt    = retry_addr_r;
    retry_count_nxt   = retry_count_r;

    consume           = '0;
    restart           = 1'b0;
    restart_addr      = '0;
    restart_last      = '0;
    restart_margin    = 1'b0;
    stream_nxt        = stream_r;
    load_begin        = 1'b0;
    own_valid         = 1'b0;
    own_op            = FUSE_READ;
    own_addr          = '0;
    own_margin        = 1'b0;
    own_shift         = 1'b0;
    own_in            = 1'b0;
    own_capture       = 1'b0;
    own_update        = 1'b0;
    own_clear         = 1'b0;
    enc_start         = 1'b0;
    enc_bit_valid     = 1'b0;
    enc_token_ready   = 1'b0;
    dec_start         = 1'b0;

    // Register writes
    if (i_reg_write) begin
      case (i_reg_addr)
        REG_KEY:         key_nxt = i_reg_wdata;
        REG_PULSE_WIDTH: pulse_width_nxt = i_reg_wdata[15:0];
        REG_PROG_TIMING: begin
          prog_setup_nxt = i_reg_wdata[15:0];
          prog_hold_nxt  = i_reg_wdata[31:16];
        end
        REG_MAX_PULSES:  max_pulses_nxt = i_reg_wdata[3:0];
        default:         ;
      endcase
    end
    if (command_write && (i_reg_wdata[CMD_W-1:0] == CMD_PROGRAM)) key_nxt = '0;
    if (command_write && busy) cmd_refused_nxt = 1'b1;

    // Commands
    if (command_take) begin
      command_nxt          = command_t'(i_reg_wdata);
      command_nxt.reserved = '0;
      cmd_refused_nxt      = 1'b0;
      status_cmd_nxt       = i_reg_wdata[CMD_W-1:0];
      case (i_reg_wdata[CMD_W-1:0])
        CMD_LOAD: begin
          if (access_r) result_nxt = RES_REFUSED_CHAIN_HELD;
          else load_begin = 1'b1;
        end
        CMD_PROGRAM: begin
          if (access_r) result_nxt = RES_REFUSED_CHAIN_HELD;
          else if (key_r != PROGRAM_KEY) result_nxt = RES_REFUSED_KEY;
          else if (!loaded_r) result_nxt = RES_REFUSED_NOT_LOADED;
          else if (dropped_r) result_nxt = RES_REFUSED_DROPPED;
          else state_nxt = S_PRG_CAPTURE;
        end
        CMD_READ_FUSE: begin
          if (i_reg_wdata[31:16] > 16'(LAST_WORD)) result_nxt = RES_REFUSED_ADDRESS;
          else state_nxt = S_READ;
        end
        CMD_CHAIN_ACCESS: begin
          access_nxt = 1'b1;
          result_nxt = RES_OK;
        end
        CMD_CHAIN_RELEASE: begin
          access_nxt = 1'b0;
          result_nxt = RES_OK;
        end
        default: result_nxt = RES_REFUSED_UNKNOWN;
      endcase
    end

    case (state_r)
      S_IDLE: ;

      // -----------------------------------------------------------------------
      // Check pass
      // -----------------------------------------------------------------------
      S_LOAD_START: begin
        if (!stream_inflight) begin
          restart          = 1'b1;
          restart_addr     = '0;
          restart_last     = LAST_WORD;
          restart_margin   = 1'b0;
          cursor_nxt       = '0;
          found_nxt        = 1'b0;
          failed_after_nxt = 1'b0;
          passed_nxt       = '0;
          failed_nxt       = '0;
          rerun_nxt        = 1'b0;
          state_nxt        = S_CHK_HEADER;
        end
      end

      // The header is checked as it leaves the window, and a session's CRC
      // with it, so a session costs one cycle more than its tokens
      S_CHK_HEADER: begin
        if (cursor_r + span_t'(SESSION_HEADER_W) > FUSE_SPAN) begin
          list_full_nxt = 1'b1;
          end_ok_nxt    = 1'b1;
          stream_nxt    = 1'b0;
          state_nxt     = S_CHK_END;
        end else if (fill >= fill_t'(SESSION_HEADER_W)) begin
          consume = fill_t'(SESSION_HEADER_W);
          if (window_header == '0) begin
            end_ok_nxt = 1'b1;
            stream_nxt = 1'b0;
            state_nxt  = S_CHK_END;
          end else if (!header_passes(window_header, cursor_r)) begin
            header_error_nxt = 1'b1;
            end_ok_nxt       = 1'b1;
            if (failed_r != '1) failed_nxt = failed_r + 1'b1;
            if (found_r) failed_after_nxt = 1'b1;
            stream_nxt = 1'b0;
            state_nxt  = S_CHK_END;
          end else begin
            crc_nxt        = crc_feed(SESSION_CRC_INIT, window_header, 32);
            remaining_nxt  = window_length;
            next_start_nxt = cursor_r + FRAME_SPAN + window_length;
            odd_length_nxt = 1'b0;
            dec_start      = 1'b1;
            state_nxt      = S_CHK_PAYLOAD;
          end
        end
      end

      // Tokens at one a cycle, and a length that is not a multiple of 9 is
      // stepped through a fuse a cycle only to reach its CRC
      S_CHK_PAYLOAD: begin
        if (chk_token) begin
          consume       = fill_t'(TOKEN_W);
          crc_nxt       = crc_feed(crc_r, {23'b0, window[TOKEN_W-1:0]}, TOKEN_W);
          remaining_nxt = remaining_r - span_t'(TOKEN_W);
        end else if (remaining_r == '0) begin
          if (fill >= fill_t'(SESSION_CRC_W)) begin
            consume = fill_t'(SESSION_CRC_W);
            if ((session_crc == '0) && dec_complete && !odd_length_r) begin
              found_nxt        = 1'b1;
              failed_after_nxt = 1'b0;
              last_start_nxt   = cursor_r;
              last_length_nxt  = next_start_r - cursor_r - FRAME_SPAN;
              if (passed_r != '1) passed_nxt = passed_r + 1'b1;
            end else begin
              if (found_r) failed_after_nxt = 1'b1;
              if (failed_r != '1) failed_nxt = failed_r + 1'b1;
            end
            cursor_nxt = next_start_r;
            state_nxt  = S_CHK_HEADER;
          end
        end else if ((remaining_r < span_t'(TOKEN_W)) && (fill != '0)) begin
          consume        = fill_t'(1);
          crc_nxt        = crc_feed(crc_r, {31'b0, window[0]}, 1);
          remaining_nxt  = remaining_r - 1'b1;
          odd_length_nxt = 1'b1;
        end
      end

      S_CHK_END: begin
        if (!stream_inflight) begin
          if (found_r) begin
            state_nxt = S_APPLY_START;
          end else begin
            outcome_nxt = RES_OK;
            state_nxt   = S_LOAD_CLEAR;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Apply pass
      // -----------------------------------------------------------------------
      S_APPLY_START: begin
        own_clear      = 1'b1;
        restart        = 1'b1;
        restart_addr   = fuse_addr_t'(last_start_r);
        restart_last   = word_addr_t'((last_start_r + FRAME_SPAN + last_length_r - 1'b1) >> 5);
        restart_margin = 1'b0;
        state_nxt      = S_APPLY_HEADER;
      end

      S_APPLY_HEADER: begin
        if (fill >= fill_t'(SESSION_HEADER_W)) begin
          header_nxt = window;
          consume    = fill_t'(SESSION_HEADER_W);
          state_nxt  = S_APPLY_EVAL;
        end
      end

      S_APPLY_EVAL: begin
        if (header_passes(header_r, last_start_r) && (header_length == last_length_r)) begin
          crc_nxt       = crc_feed(SESSION_CRC_INIT, header_r, 32);
          remaining_nxt = header_length;
          dec_start     = 1'b1;
          state_nxt     = S_APPLY_PAYLOAD;
        end else begin
          stream_nxt = 1'b0;
          state_nxt  = S_APPLY_FAIL;
        end
      end

      S_APPLY_PAYLOAD: begin
        own_shift = dec_bit_valid;
        own_in    = dec_bit;
        if (apply_token && dec_token_ready) begin
          consume       = fill_t'(TOKEN_W);
          crc_nxt       = crc_feed(crc_r, {23'b0, window[TOKEN_W-1:0]}, TOKEN_W);
          remaining_nxt = remaining_r - span_t'(TOKEN_W);
        end
        if (dec_error) begin
          stream_nxt = 1'b0;
          state_nxt  = S_APPLY_FAIL;
        end else if ((remaining_r == '0) && !dec_bit_valid) begin
          if (dec_complete) begin
            state_nxt = S_APPLY_CRC;
          end else begin
            stream_nxt = 1'b0;
            state_nxt  = S_APPLY_FAIL;
          end
        end
      end

      S_APPLY_CRC: begin
        if (fill >= fill_t'(SESSION_CRC_W)) begin
          crc_nxt = crc_feed(crc_r, {16'b0, window[15:0]}, 16);
          consume = fill_t'(SESSION_CRC_W);
          stream_nxt = 1'b0;
          state_nxt = S_APPLY_CHECK;
        end
      end

      S_APPLY_CHECK: begin
        if (crc_r == '0) begin
          outcome_nxt       = RES_OK;
          applied_start_nxt = fuse_addr_t'(last_start_r);
          state_nxt         = S_LOAD_FINISH;
        end else begin
          state_nxt = S_APPLY_FAIL;
        end
      end

      S_APPLY_FAIL: begin
        if (!stream_inflight) begin
          if (!rerun_r) begin
            rerun_nxt       = 1'b1;
            apply_rerun_nxt = 1'b1;
            state_nxt       = S_APPLY_START;
          end else begin
            outcome_nxt = RES_APPLY_FAILED;
            state_nxt   = S_LOAD_CLEAR;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Load end
      // -----------------------------------------------------------------------
      S_LOAD_CLEAR: begin
        own_clear = 1'b1;
        state_nxt = S_LOAD_FINISH;
      end

      S_LOAD_FINISH: begin
        own_update       = 1'b1;
        result_nxt       = outcome_r;
        repair_valid_nxt = 1'b1;
        repair_error_nxt = (outcome_r == RES_APPLY_FAILED) || (outcome_r == RES_BUSY_TIMEOUT);
        no_session_nxt   = !found_r && end_ok_r;
        fallback_nxt     = found_r && failed_after_r;
        loaded_nxt       = end_ok_r && !header_error_r;
        if (end_ok_r) fuse_end_nxt = fuse_addr_t'(cursor_r);
        if (!found_r) applied_start_nxt = '0;
        state_nxt = S_IDLE;
      end

      // -----------------------------------------------------------------------
      // READ_FUSE
      // -----------------------------------------------------------------------
      S_READ: begin
        own_valid  = 1'b1;
        own_op     = FUSE_READ;
        own_addr   = {command_r.word[WORD_ADDR_W-1:0], 5'b0};
        own_margin = command_r.margin;
        if (i_req_ready) state_nxt = S_READ_WAIT;
      end

      S_READ_WAIT: begin
        if (own_done) begin
          if (i_timeout) begin
            result_nxt = RES_BUSY_TIMEOUT;
          end else begin
            result_nxt    = RES_OK;
            fuse_data_nxt = i_rdata;
          end
          state_nxt = S_IDLE;
        end
      end

      // -----------------------------------------------------------------------
      // PROGRAM: capture and size pass
      // -----------------------------------------------------------------------
      S_PRG_CAPTURE: begin
        own_capture = 1'b1;
        enc_start   = 1'b1;
        length_nxt  = '0;
        literal_nxt = 1'b0;
        state_nxt   = S_PRG_SIZE;
      end

      S_PRG_SIZE: begin
        enc_bit_valid   = 1'b1;
        own_shift       = enc_bit_ready;
        own_in          = i_chain_out;
        enc_token_ready = 1'b1;
        if (enc_token_valid) begin
          if (length_r < LENGTH_MAX) length_nxt = length_r + span_t'(TOKEN_W);
          if (enc_token[0] == TOKEN_LITERAL) literal_nxt = 1'b1;
        end
        if (enc_done) state_nxt = S_PRG_SIZE_EVAL;
      end

      S_PRG_SIZE_EVAL: begin
        header_nxt = {
          session_check({length_r[15:0], SESSION_MARKER}), length_r[15:0], SESSION_MARKER
        };
        if (!literal_r) begin
          result_nxt = RES_REFUSED_EMPTY;
          state_nxt  = S_IDLE;
        end else if (span_t'(fuse_end_r) + FRAME_SPAN + length_r > FUSE_SPAN) begin
          result_nxt = RES_REFUSED_NO_ROOM;
          state_nxt  = S_IDLE;
        end else begin
          enc_start       = 1'b1;
          session_end_nxt = span_t'(fuse_end_r) + FRAME_SPAN + length_r;
          programming_nxt = 1'b1;
          seg_valid_nxt   = 1'b0;
          outcome_nxt     = RES_OK;
          state_nxt       = S_PRG_PULSE;
        end
      end

      // -----------------------------------------------------------------------
      // PROGRAM: program pass
      // -----------------------------------------------------------------------
      // The rotation goes on while the pulses run and stalls only when the
      // encoder holds a token that no segment has taken yet.
      S_PRG_PULSE: begin
        enc_bit_valid = 1'b1;
        own_shift     = enc_bit_valid && enc_bit_ready;
        own_in        = i_chain_out;
        if (seg_valid_r) begin
          if (seg_bits_r == '0) begin
            seg_valid_nxt = 1'b0;
          end else if (!req_pending_r) begin
            own_valid = 1'b1;
            own_op    = FUSE_PULSE;
            own_addr  = fuse_addr_t'(seg_addr_r + span_t'(pulse_index));
          end else if (own_done && !i_timeout) begin
            seg_bits_nxt[pulse_index] = 1'b0;
          end
        end
        if (seg_finish) begin
          enc_start      = 1'b1;
          restart        = 1'b1;
          restart_addr   = fuse_end_r;
          restart_last   = word_addr_t'((session_end_r - 1'b1) >> 5);
          restart_margin = 1'b1;
          retry_addr_nxt = '1;
          state_nxt      = S_PRG_VERIFY;
        end
      end

      // -----------------------------------------------------------------------
      // PROGRAM: verify pass
      // -----------------------------------------------------------------------
      S_PRG_VERIFY: begin
        enc_bit_valid = 1'b1;
        own_shift     = enc_bit_valid && enc_bit_ready;
        own_in        = i_chain_out;
        if (seg_valid_r && (fill >= fill_t'(seg_len_r))) begin
          if (seg_diff == '0) begin
            consume       = fill_t'(seg_len_r);
            seg_valid_nxt = 1'b0;
          end else if (!seg_bits_r[diff_index]) begin
            outcome_nxt   = RES_FUSE_UNEXPECTED;
            fail_addr_nxt = fuse_addr_t'(diff_addr);
            stream_nxt    = 1'b0;
            state_nxt     = S_PRG_DRAIN;
          end else if (pulses_now >= pulse_limit) begin
            outcome_nxt   = RES_FUSE_NOT_BLOWN;
            fail_addr_nxt = fuse_addr_t'(diff_addr);
            stream_nxt    = 1'b0;
            state_nxt     = S_PRG_DRAIN;
          end else begin
            retry_addr_nxt  = diff_addr;
            retry_count_nxt = pulses_now + 1'b1;
            stream_nxt      = 1'b0;
            state_nxt       = S_PRG_RETRY;
          end
        end
        if (seg_finish) begin
          stream_nxt = 1'b0;
          state_nxt  = S_PRG_DRAIN;
        end
      end

      // The segment is cut to start at the failing fuse, where the reads
      // start again. The cut is taken from flops here, a cycle after the
      // compare, to keep it off the compare's path.
      S_PRG_RETRY: begin
        seg_bits_nxt = seg_bits_r >> retry_offset;
        seg_len_nxt  = seg_len_r - seg_len_t'(retry_offset);
        seg_addr_nxt = retry_addr_r;
        if (!stream_inflight && !req_pending_r) begin
          own_valid = 1'b1;
          own_op    = FUSE_PULSE;
          own_addr  = fuse_addr_t'(retry_addr_r);
          if (i_req_ready) state_nxt = S_PRG_RETRY_WAIT;
        end
      end

      S_PRG_RETRY_WAIT: begin
        if (own_done && !i_timeout) begin
          restart        = 1'b1;
          restart_addr   = fuse_addr_t'(retry_addr_r);
          restart_last   = word_addr_t'((session_end_r - 1'b1) >> 5);
          restart_margin = 1'b1;
          state_nxt      = S_PRG_VERIFY;
        end
      end

      // The rotation is completed after a failure so that the shift stages
      // again hold the captured image
      S_PRG_DRAIN: begin
        enc_bit_valid   = 1'b1;
        own_shift       = enc_bit_valid && enc_bit_ready;
        own_in          = i_chain_out;
        enc_token_ready = 1'b1;
        if (enc_done && !stream_inflight && !req_pending_r) begin
          state_nxt = i_prog_on ? S_PRG_OFF : S_PRG_FINISH;
        end
      end

      S_PRG_OFF: begin
        if (!req_pending_r) begin
          own_valid = 1'b1;
          own_op    = FUSE_PROG_OFF;
          own_addr  = '0;
        end else if (own_done) begin
          state_nxt = S_PRG_FINISH;
        end
      end

      S_PRG_FINISH: begin
        result_nxt = outcome_r;
        if (programming_r) fuse_end_nxt = fuse_addr_t'(session_end_r);
        programming_nxt = 1'b0;
        state_nxt       = S_IDLE;
      end

      default: state_nxt = S_IDLE;
    endcase

    // Segment loading
    if (seg_take) begin
      seg_valid_nxt = 1'b1;
      seg_addr_nxt  = span_t'(enc_seg_addr);
      seg_bits_nxt  = enc_seg_bits;
      seg_len_nxt   = enc_seg_len;
    end

    // Watchdog
    if (timed_out) begin
      stream_nxt = 1'b0;
      if (state_r == S_READ_WAIT) result_nxt = RES_BUSY_TIMEOUT;
      else outcome_nxt = RES_BUSY_TIMEOUT;
      case (state_r)
        S_READ_WAIT: ;
        S_PRG_PULSE, S_PRG_VERIFY, S_PRG_RETRY, S_PRG_RETRY_WAIT, S_PRG_DRAIN:
        state_nxt = S_PRG_DRAIN;
        S_PRG_OFF: state_nxt = S_PRG_FINISH;
        default: begin
          end_ok_nxt = 1'b0;
          found_nxt  = 1'b0;
          state_nxt  = S_LOAD_CLEAR;
        end
      endcase
    end

    // Load and autoload start
    if (load_begin || (state_r == S_LOAD_START)) begin
      repair_valid_nxt = 1'b0;
      repair_error_nxt = 1'b0;
      no_session_nxt   = 1'b0;
      fallback_nxt     = 1'b0;
      header_error_nxt = 1'b0;
      apply_rerun_nxt  = 1'b0;
      list_full_nxt    = 1'b0;
      loaded_nxt       = 1'b0;
      end_ok_nxt       = 1'b0;
      if (load_begin) begin
        dropped_nxt = 1'b0;
        state_nxt   = S_LOAD_START;
      end
    end

    if (drop) dropped_nxt = 1'b1;

    // RESULT takes the command code with its result, when the command ends
    if (command_take && (state_nxt == S_IDLE)) result_cmd_nxt = i_reg_wdata[CMD_W-1:0];
    if (busy && (state_nxt == S_IDLE)) result_cmd_nxt = status_cmd_r;
  end

  assign req_pending_nxt = (req_pending_r && !i_done) || (accepted && own_valid);

  // The stream runs from a restart until its pass turns it off
  logic stream_on;
  assign stream_on = restart ? 1'b1 : stream_nxt;

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= S_LOAD_START;
      command_r       <= '0;
      key_r           <= '0;
      pulse_width_r   <= PULSE_WIDTH_RESET;
      prog_setup_r    <= PROG_SETUP_RESET;
      prog_hold_r     <= PROG_HOLD_RESET;
      max_pulses_r    <= MAX_PULSES_RESET;
      result_r        <= RES_NONE;
      outcome_r       <= RES_NONE;
      result_cmd_r    <= '0;
      status_cmd_r    <= '0;
      access_r        <= 1'b0;
      dropped_r       <= 1'b0;
      no_session_r    <= 1'b0;
      fallback_r      <= 1'b0;
      header_error_r  <= 1'b0;
      apply_rerun_r   <= 1'b0;
      cmd_refused_r   <= 1'b0;
      list_full_r     <= 1'b0;
      loaded_r        <= 1'b0;
      repair_valid_r  <= 1'b0;
      repair_error_r  <= 1'b0;
      passed_r        <= '0;
      failed_r        <= '0;
      applied_start_r <= '0;
      fuse_end_r      <= '0;
      fail_addr_r     <= '0;
      fuse_data_r     <= '0;
      cursor_r        <= '0;
      next_start_r    <= '0;
      header_r        <= '0;
      remaining_r     <= '0;
      crc_r           <= '0;
      odd_length_r    <= 1'b0;
      found_r         <= 1'b0;
      failed_after_r  <= 1'b0;
      last_start_r    <= '0;
      last_length_r   <= '0;
      rerun_r         <= 1'b0;
      end_ok_r        <= 1'b0;
      length_r        <= '0;
      literal_r       <= 1'b0;
      session_end_r   <= '0;
      programming_r   <= 1'b0;
      seg_valid_r     <= 1'b0;
      seg_bits_r      <= '0;
      seg_len_r       <= '0;
      seg_addr_r      <= '0;
      req_pending_r   <= 1'b0;
      retry_addr_r    <= '0;
      retry_count_r   <= '0;
      stream_r        <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      command_r       <= command_nxt;
      key_r           <= key_nxt;
      pulse_width_r   <= pulse_width_nxt;
      prog_setup_r    <= prog_setup_nxt;
      prog_hold_r     <= prog_hold_nxt;
      max_pulses_r    <= max_pulses_nxt;
      result_r        <= result_nxt;
      outcome_r       <= outcome_nxt;
      result_cmd_r    <= result_cmd_nxt;
      status_cmd_r    <= status_cmd_nxt;
      access_r        <= access_nxt;
      dropped_r       <= dropped_nxt;
      no_session_r    <= no_session_nxt;
      fallback_r      <= fallback_nxt;
      header_error_r  <= header_error_nxt;
      apply_rerun_r   <= apply_rerun_nxt;
      cmd_refused_r   <= cmd_refused_nxt;
      list_full_r     <= list_full_nxt;
      loaded_r        <= loaded_nxt;
      repair_valid_r  <= repair_valid_nxt;
      repair_error_r  <= repair_error_nxt;
      passed_r        <= passed_nxt;
      failed_r        <= failed_nxt;
      applied_start_r <= applied_start_nxt;
      fuse_end_r      <= fuse_end_nxt;
      fail_addr_r     <= fail_addr_nxt;
      fuse_data_r     <= fuse_data_nxt;
      cursor_r        <= cursor_nxt;
      next_start_r    <= next_start_nxt;
      header_r        <= header_nxt;
      remaining_r     <= remaining_nxt;
      crc_r           <= crc_nxt;
      odd_length_r    <= odd_length_nxt;
      found_r         <= found_nxt;
      failed_after_r  <= failed_after_nxt;
      last_start_r    <= last_start_nxt;
      last_length_r   <= last_length_nxt;
      rerun_r         <= rerun_nxt;
      end_ok_r        <= end_ok_nxt;
      length_r        <= length_nxt;
      literal_r       <= literal_nxt;
      session_end_r   <= session_end_nxt;
      programming_r   <= programming_nxt;
      seg_valid_r     <= seg_valid_nxt;
      seg_bits_r      <= seg_bits_nxt;
      seg_len_r       <= seg_len_nxt;
      seg_addr_r      <= seg_addr_nxt;
      req_pending_r   <= req_pending_nxt;
      retry_addr_r    <= retry_addr_nxt;
      retry_count_r   <= retry_count_nxt;
      stream_r        <= stream_on;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_pulse_width  = pulse_width_r;
  assign o_prog_setup   = prog_setup_r;
  assign o_prog_hold    = prog_hold_r;
  assign o_repair_valid = repair_valid_r;
  assign o_repair_error = repair_error_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_chain_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_r |-> !(own_shift || own_capture || own_update || own_clear));

  a_access_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_r |-> (state_r inside {S_IDLE, S_READ, S_READ_WAIT}));

  a_no_wrapped_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> (span_t'(o_req_addr) < FUSE_SPAN));

  a_pulse_in_program :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && (o_req_op == FUSE_PULSE) |->
      programming_r && (state_r inside {S_PRG_PULSE, S_PRG_RETRY}));

  a_pulse_in_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && (o_req_op == FUSE_PULSE) |->
      (span_t'(o_req_addr) >= span_t'(fuse_end_r)) && (span_t'(o_req_addr) < session_end_r));

  a_one_request_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stream_inflight && req_pending_r));

  a_valid_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_repair_valid
  ) |-> $past(
      o_chain_update
  ));

endmodule
