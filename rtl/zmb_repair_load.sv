// =============================================================================
// zmb_repair_load.sv: autoload and LOAD check and apply passes
// =============================================================================

module zmb_repair_load
  import zmb_repair_pkg::*;
#(
    parameter int FUSE_BITS = 2048
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    output logic                     o_busy,
    output logic                     o_idle_nxt,
    output logic                     o_starting,
    output logic              [ 3:0] o_state,
    output repair_span_t             o_last_start,
    output repair_span_t             o_last_length,
    output repair_span_t             o_remaining,
    // Fuse stream and decoder
    input  logic              [31:0] i_window,
    input  repair_fill_t             i_fill,
    input  logic                     i_inflight,
    input  logic                     i_timed_out,
    output logic                     o_restart,
    output fuse_addr_t               o_restart_addr,
    output repair_word_addr_t        o_restart_last,
    output logic                     o_stream_stop,
    output repair_fill_t             o_consume,
    output logic                     o_dec_start,
    output logic                     o_dec_token_valid,
    output logic                     o_applying,
    input  logic                     i_dec_token_ready,
    input  logic                     i_dec_bit_valid,
    input  logic                     i_dec_bit,
    input  logic                     i_dec_complete,
    input  logic                     i_dec_error,
    // Repair chain
    output logic                     o_shift,
    output logic                     o_in,
    output logic                     o_clear,
    output logic                     o_update,
    // Status
    output logic                     o_counts_clear,
    output logic                     o_passed_add,
    output logic                     o_failed_add,
    output logic                     o_header_error,
    output logic                     o_list_full,
    output logic                     o_apply_rerun,
    output logic                     o_applied,
    output fuse_addr_t               o_applied_start,
    output logic                     o_finish,
    output result_e                  o_outcome,
    output logic                     o_found,
    output logic                     o_end_ok,
    output logic                     o_fallback,
    output fuse_addr_t               o_end_addr
);

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  typedef repair_span_t span_t;
  typedef repair_word_addr_t word_addr_t;
  typedef repair_fill_t fill_t;

  // verilog_format: off
  localparam span_t      FUSE_SPAN  = span_t'(FUSE_BITS);
  localparam span_t      FRAME_SPAN = REPAIR_FRAME_SPAN;
  localparam word_addr_t LAST_WORD  = word_addr_t'((FUSE_BITS - 1) >> 5);
  // verilog_format: on

  typedef enum logic [3:0] {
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
    S_LOAD_FINISH
  } state_e;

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
  state_e         state_r;
  state_e         state_nxt;
  result_e        outcome_r;
  result_e        outcome_nxt;
  span_t          cursor_r;
  span_t          cursor_nxt;
  span_t          next_start_r;
  span_t          next_start_nxt;
  logic    [31:0] header_r;
  logic    [31:0] header_nxt;
  span_t          remaining_r;
  span_t          remaining_nxt;
  logic    [15:0] crc_r;
  logic    [15:0] crc_nxt;
  logic           odd_length_r;
  logic           odd_length_nxt;
  logic           found_r;
  logic           found_nxt;
  logic           failed_after_r;
  logic           failed_after_nxt;
  span_t          last_start_r;
  span_t          last_start_nxt;
  span_t          last_length_r;
  span_t          last_length_nxt;
  logic           rerun_r;
  logic           rerun_nxt;
  logic           end_ok_r;
  logic           end_ok_nxt;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic           chk_token;
  logic           apply_token;
  span_t          header_length;
  span_t          window_length;
  logic    [15:0] session_crc;

  assign header_length = span_t'(header_r[23:8]);
  assign window_length = span_t'(i_window[23:8]);
  assign session_crc = repair_crc_feed(crc_r, {16'b0, i_window[15:0]}, 16);

  assign chk_token   = (state_r == S_CHK_PAYLOAD) && (remaining_r >= span_t'(TOKEN_W))
      && (i_fill >= fill_t'(TOKEN_W));
  assign apply_token = (state_r == S_APPLY_PAYLOAD) && (remaining_r >= span_t'(TOKEN_W))
      && (i_fill >= fill_t'(TOKEN_W)) && !i_dec_error;

  assign o_applying = (state_r == S_APPLY_PAYLOAD);
  assign o_dec_token_valid = chk_token || apply_token;

  always_comb begin
    state_nxt        = state_r;
    outcome_nxt      = outcome_r;
    cursor_nxt       = cursor_r;
    next_start_nxt   = next_start_r;
    header_nxt       = header_r;
    remaining_nxt    = remaining_r;
    crc_nxt          = crc_r;
    odd_length_nxt   = odd_length_r;
    found_nxt        = found_r;
    failed_after_nxt = failed_after_r;
    last_start_nxt   = last_start_r;
    last_length_nxt  = last_length_r;
    rerun_nxt        = rerun_r;
    end_ok_nxt       = end_ok_r;

    o_consume        = '0;
    o_restart        = 1'b0;
    o_restart_addr   = '0;
    o_restart_last   = '0;
    o_stream_stop    = 1'b0;
    o_dec_start      = 1'b0;
    o_shift          = 1'b0;
    o_in             = 1'b0;
    o_clear          = 1'b0;
    o_update         = 1'b0;
    o_counts_clear   = 1'b0;
    o_passed_add     = 1'b0;
    o_failed_add     = 1'b0;
    o_header_error   = 1'b0;
    o_list_full      = 1'b0;
    o_apply_rerun    = 1'b0;
    o_applied        = 1'b0;
    o_applied_start  = '0;
    o_finish         = 1'b0;

    if (i_start) state_nxt = S_LOAD_START;

    case (state_r)
      S_IDLE: ;

      // -----------------------------------------------------------------------
      // Check pass
      // -----------------------------------------------------------------------
      S_LOAD_START: begin
        if (!i_inflight) begin
          o_restart        = 1'b1;
          o_restart_addr   = '0;
          o_restart_last   = LAST_WORD;
          cursor_nxt       = '0;
          found_nxt        = 1'b0;
          failed_after_nxt = 1'b0;
          o_counts_clear   = 1'b1;
          rerun_nxt        = 1'b0;
          state_nxt        = S_CHK_HEADER;
        end
      end

      // The header is checked as it leaves the window, and a session's CRC
      // with it, so a session costs one cycle more than its tokens
      S_CHK_HEADER: begin
        if (cursor_r + span_t'(SESSION_HEADER_W) > FUSE_SPAN) begin
          o_list_full   = 1'b1;
          end_ok_nxt    = 1'b1;
          o_stream_stop = 1'b1;
          state_nxt     = S_CHK_END;
        end else if (i_fill >= fill_t'(SESSION_HEADER_W)) begin
          o_consume = fill_t'(SESSION_HEADER_W);
          if (i_window == '0) begin
            end_ok_nxt    = 1'b1;
            o_stream_stop = 1'b1;
            state_nxt     = S_CHK_END;
          end else if (!header_passes(i_window, cursor_r)) begin
            o_header_error = 1'b1;
            end_ok_nxt     = 1'b1;
            o_failed_add   = 1'b1;
            if (found_r) failed_after_nxt = 1'b1;
            o_stream_stop = 1'b1;
            state_nxt     = S_CHK_END;
          end else begin
            crc_nxt        = repair_crc_feed(SESSION_CRC_INIT, i_window, 32);
            remaining_nxt  = window_length;
            next_start_nxt = cursor_r + FRAME_SPAN + window_length;
            odd_length_nxt = 1'b0;
            o_dec_start    = 1'b1;
            state_nxt      = S_CHK_PAYLOAD;
          end
        end
      end

      // Tokens at one a cycle, and a length that is not a multiple of 9 is
      // stepped through a fuse a cycle only to reach its CRC
      S_CHK_PAYLOAD: begin
        if (chk_token) begin
          o_consume     = fill_t'(TOKEN_W);
          crc_nxt       = repair_crc_feed(crc_r, {23'b0, i_window[TOKEN_W-1:0]}, TOKEN_W);
          remaining_nxt = remaining_r - span_t'(TOKEN_W);
        end else if (remaining_r == '0) begin
          if (i_fill >= fill_t'(SESSION_CRC_W)) begin
            o_consume = fill_t'(SESSION_CRC_W);
            if ((session_crc == '0) && i_dec_complete && !odd_length_r) begin
              found_nxt        = 1'b1;
              failed_after_nxt = 1'b0;
              last_start_nxt   = cursor_r;
              last_length_nxt  = next_start_r - cursor_r - FRAME_SPAN;
              o_passed_add     = 1'b1;
            end else begin
              if (found_r) failed_after_nxt = 1'b1;
              o_failed_add = 1'b1;
            end
            cursor_nxt = next_start_r;
            state_nxt  = S_CHK_HEADER;
          end
        end else if ((remaining_r < span_t'(TOKEN_W)) && (i_fill != '0)) begin
          o_consume      = fill_t'(1);
          crc_nxt        = repair_crc_feed(crc_r, {31'b0, i_window[0]}, 1);
          remaining_nxt  = remaining_r - 1'b1;
          odd_length_nxt = 1'b1;
        end
      end

      S_CHK_END: begin
        if (!i_inflight) begin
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
        o_clear        = 1'b1;
        o_restart      = 1'b1;
        o_restart_addr = fuse_addr_t'(last_start_r);
        o_restart_last = word_addr_t'((last_start_r + FRAME_SPAN + last_length_r - 1'b1) >> 5);
        state_nxt      = S_APPLY_HEADER;
      end

      S_APPLY_HEADER: begin
        if (i_fill >= fill_t'(SESSION_HEADER_W)) begin
          header_nxt = i_window;
          o_consume  = fill_t'(SESSION_HEADER_W);
          state_nxt  = S_APPLY_EVAL;
        end
      end

      S_APPLY_EVAL: begin
        if (header_passes(header_r, last_start_r) && (header_length == last_length_r)) begin
          crc_nxt       = repair_crc_feed(SESSION_CRC_INIT, header_r, 32);
          remaining_nxt = header_length;
          o_dec_start   = 1'b1;
          state_nxt     = S_APPLY_PAYLOAD;
        end else begin
          o_stream_stop = 1'b1;
          state_nxt     = S_APPLY_FAIL;
        end
      end

      S_APPLY_PAYLOAD: begin
        o_shift = i_dec_bit_valid;
        o_in    = i_dec_bit;
        if (apply_token && i_dec_token_ready) begin
          o_consume     = fill_t'(TOKEN_W);
          crc_nxt       = repair_crc_feed(crc_r, {23'b0, i_window[TOKEN_W-1:0]}, TOKEN_W);
          remaining_nxt = remaining_r - span_t'(TOKEN_W);
        end
        if (i_dec_error) begin
          o_stream_stop = 1'b1;
          state_nxt     = S_APPLY_FAIL;
        end else if ((remaining_r == '0) && !i_dec_bit_valid) begin
          if (i_dec_complete) begin
            state_nxt = S_APPLY_CRC;
          end else begin
            o_stream_stop = 1'b1;
            state_nxt     = S_APPLY_FAIL;
          end
        end
      end

      S_APPLY_CRC: begin
        if (i_fill >= fill_t'(SESSION_CRC_W)) begin
          crc_nxt       = repair_crc_feed(crc_r, {16'b0, i_window[15:0]}, 16);
          o_consume     = fill_t'(SESSION_CRC_W);
          o_stream_stop = 1'b1;
          state_nxt     = S_APPLY_CHECK;
        end
      end

      S_APPLY_CHECK: begin
        if (crc_r == '0) begin
          outcome_nxt     = RES_OK;
          o_applied       = 1'b1;
          o_applied_start = fuse_addr_t'(last_start_r);
          state_nxt       = S_LOAD_FINISH;
        end else begin
          state_nxt = S_APPLY_FAIL;
        end
      end

      S_APPLY_FAIL: begin
        if (!i_inflight) begin
          if (!rerun_r) begin
            rerun_nxt     = 1'b1;
            o_apply_rerun = 1'b1;
            state_nxt     = S_APPLY_START;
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
        o_clear   = 1'b1;
        state_nxt = S_LOAD_FINISH;
      end

      S_LOAD_FINISH: begin
        o_update  = 1'b1;
        o_finish  = 1'b1;
        state_nxt = S_IDLE;
      end

      default: state_nxt = S_IDLE;
    endcase

    // Watchdog
    // The timeout wins over a restart in the same cycle, so the stream stays
    // off until the next command starts it.
    if (i_timed_out && (state_r != S_IDLE)) begin
      o_restart     = 1'b0;
      o_stream_stop = 1'b1;
      outcome_nxt   = RES_BUSY_TIMEOUT;
      end_ok_nxt    = 1'b0;
      found_nxt     = 1'b0;
      state_nxt     = S_LOAD_CLEAR;
    end

    if (i_start || (state_r == S_LOAD_START)) end_ok_nxt = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_LOAD_START;
      outcome_r      <= RES_NONE;
      cursor_r       <= '0;
      next_start_r   <= '0;
      header_r       <= '0;
      remaining_r    <= '0;
      crc_r          <= '0;
      odd_length_r   <= 1'b0;
      found_r        <= 1'b0;
      failed_after_r <= 1'b0;
      last_start_r   <= '0;
      last_length_r  <= '0;
      rerun_r        <= 1'b0;
      end_ok_r       <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      outcome_r      <= outcome_nxt;
      cursor_r       <= cursor_nxt;
      next_start_r   <= next_start_nxt;
      header_r       <= header_nxt;
      remaining_r    <= remaining_nxt;
      crc_r          <= crc_nxt;
      odd_length_r   <= odd_length_nxt;
      found_r        <= found_nxt;
      failed_after_r <= failed_after_nxt;
      last_start_r   <= last_start_nxt;
      last_length_r  <= last_length_nxt;
      rerun_r        <= rerun_nxt;
      end_ok_r       <= end_ok_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_busy        = (state_r != S_IDLE);
  assign o_idle_nxt    = (state_nxt == S_IDLE);
  assign o_starting    = (state_r == S_LOAD_START);
  assign o_state       = state_r;
  assign o_last_start  = last_start_r;
  assign o_last_length = last_length_r;
  assign o_remaining   = remaining_r;
  assign o_outcome     = outcome_r;
  assign o_found       = found_r;
  assign o_end_ok      = end_ok_r;
  assign o_fallback    = found_r && failed_after_r;
  assign o_end_addr    = fuse_addr_t'(cursor_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);

  a_restart_in_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_restart |-> span_t'(o_restart_addr) < FUSE_SPAN);

endmodule
