// =============================================================================
// zmb_repair_program.sv: PROGRAM size, program and verify passes
// =============================================================================

module zmb_repair_program
  import zmb_repair_pkg::*;
#(
    parameter int CHAIN_BITS = 864,
    parameter int FUSE_BITS  = 2048
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    output logic                     o_busy,
    output logic                     o_idle_nxt,
    output logic              [ 3:0] o_state,
    input  logic              [ 3:0] i_max_pulses,
    input  fuse_addr_t               i_fuse_end,
    // Fuse stream
    input  logic              [31:0] i_window,
    input  repair_fill_t             i_fill,
    input  logic                     i_inflight,
    output logic                     o_restart,
    output fuse_addr_t               o_restart_addr,
    output repair_word_addr_t        o_restart_last,
    output logic                     o_restart_margin,
    output logic                     o_stream_stop,
    output repair_fill_t             o_consume,
    // Pulse and PROG_OFF requests
    output logic                     o_req_valid,
    output fuse_op_e                 o_req_op,
    output fuse_addr_t               o_req_addr,
    input  logic                     i_req_ready,
    input  logic                     i_req_pending,
    input  logic                     i_done,
    input  logic                     i_timeout,
    input  logic                     i_prog_on,
    // Repair chain
    output logic                     o_shift,
    output logic                     o_in,
    input  logic                     i_chain_out,
    output logic                     o_capture,
    // Results
    output logic                     o_result_write,
    output result_e                  o_result,
    output logic                     o_fail_write,
    output fuse_addr_t               o_fail_addr,
    output logic                     o_end_write,
    output fuse_addr_t               o_end_addr
);

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam int SEG_LEN_W = 6;

  typedef repair_span_t span_t;
  typedef repair_word_addr_t word_addr_t;
  typedef repair_fill_t fill_t;
  typedef logic [SEG_LEN_W-1:0] seg_len_t;

  // verilog_format: off
  localparam span_t FUSE_SPAN   = span_t'(FUSE_BITS);
  localparam span_t FRAME_SPAN  = REPAIR_FRAME_SPAN;
  localparam span_t HEADER_SPAN = span_t'(SESSION_HEADER_W);
  localparam span_t TOKEN_SPAN  = span_t'(TOKEN_W);
  localparam span_t LENGTH_MAX  = span_t'(16'hFFFF);
  // verilog_format: on

  // Fuses of a segment, bit 0 first
  function automatic logic [31:0] segment_mask(seg_len_t length);
    logic [31:0] mask;
    for (int i = 0; i < 32; i++) begin
      mask[i] = (length > seg_len_t'(i));
    end
    return mask;
  endfunction

  typedef enum logic [3:0] {
    S_IDLE,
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
  // Registers
  // ---------------------------------------------------------------------------
  state_e                   state_r;
  state_e                   state_nxt;
  result_e                  outcome_r;
  result_e                  outcome_nxt;
  logic       [       31:0] header_r;
  logic       [       31:0] header_nxt;
  span_t                    length_r;
  span_t                    length_nxt;
  logic                     literal_r;
  logic                     literal_nxt;
  span_t                    session_end_r;
  span_t                    session_end_nxt;
  span_t                    payload_end_r;
  span_t                    payload_end_nxt;
  span_t                    token_limit_r;
  span_t                    token_limit_nxt;
  logic                     programming_r;
  logic                     programming_nxt;
  logic                     seg_valid_r;
  logic                     seg_valid_nxt;
  logic       [       31:0] seg_bits_r;
  logic       [       31:0] seg_bits_nxt;
  seg_len_t                 seg_len_r;
  seg_len_t                 seg_len_nxt;
  logic       [       31:0] seg_mask_r;
  logic       [       31:0] seg_mask_nxt;
  span_t                    seg_addr_r;
  span_t                    seg_addr_nxt;
  span_t                    retry_addr_r;
  span_t                    retry_addr_nxt;
  logic       [        3:0] retry_count_r;
  logic       [        3:0] retry_count_nxt;

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  logic                     enc_start;
  logic                     enc_bit_valid;
  logic                     enc_bit_ready;
  logic                     enc_token_valid;
  // The size pass needs only the kind of each token
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [TOKEN_W-1:0] enc_token;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     enc_token_ready;
  logic                     enc_done;
  logic                     enc_session;
  logic                     enc_seg_valid;
  logic       [       31:0] enc_seg_bits;
  seg_len_t                 enc_seg_len;
  fuse_addr_t               enc_seg_addr;
  logic                     enc_seg_ready;
  logic                     enc_session_done;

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
      .i_base        (i_fuse_end),
      .o_seg_valid   (enc_seg_valid),
      .o_seg_bits    (enc_seg_bits),
      .o_seg_len     (enc_seg_len),
      .o_seg_addr    (enc_seg_addr),
      .i_seg_ready   (enc_seg_ready),
      .o_session_done(enc_session_done)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic         timed_out;
  logic         pulse_free;
  logic  [31:0] seg_diff;
  logic  [31:0] diff_below;
  logic  [31:0] diff_first;
  logic         diff_unexpected;
  logic  [ 4:0] pulse_index;
  logic  [ 4:0] diff_index;
  span_t        diff_addr;
  logic         retry_hit;
  logic  [ 3:0] pulses_now;
  logic         pulses_spent;
  logic  [ 4:0] retry_offset;
  logic  [ 3:0] pulse_limit;
  logic         seg_take;
  logic         seg_finish;
  logic         seg_misplaced;

  assign timed_out = i_done && i_timeout;

  // A pulse request is put up in the done cycle of the last request, so
  // that the next pulse starts right after the recovery
  assign pulse_free = (!i_req_pending || i_done) && !timed_out;

  assign pulse_index = repair_first_one(seg_bits_r);
  assign retry_offset = 5'(retry_addr_r - seg_addr_r);
  assign pulse_limit = (i_max_pulses == '0) ? 4'd1 : i_max_pulses;

  // Verify compare
  // The compare can put up a pulse request and a consume in its own cycle,
  // so every term of that decision is kept shallow. The mask is kept in
  // flops beside the length, the first difference comes from a prefix OR,
  // and a repeated failure can only be bit 0, because the retry cut moves
  // the segment start to that fuse.
  assign seg_diff = (i_window ^ seg_bits_r) & seg_mask_r;

  always_comb begin
    diff_below = {seg_diff[30:0], 1'b0};
    for (int level = 0; level < 5; level++) begin
      diff_below = diff_below | (diff_below << (1 << level));
    end
  end

  assign diff_first = seg_diff & ~diff_below;
  assign diff_unexpected = |(diff_first & ~seg_bits_r);

  always_comb begin
    diff_index = '0;
    for (int i = 0; i < 32; i++) begin
      if (diff_first[i]) diff_index = diff_index | 5'(i);
    end
  end

  assign diff_addr = seg_addr_r + span_t'(diff_index);
  assign retry_hit = seg_diff[0] && (seg_addr_r == retry_addr_r);
  assign pulses_now = retry_hit ? retry_count_r : 4'd1;
  assign pulses_spent = retry_hit ? (retry_count_r >= pulse_limit) : (pulse_limit == 4'd1);

  // Segments of the program and verify passes: header, tokens, CRC
  assign enc_session = (state_r == S_PRG_PULSE) || (state_r == S_PRG_VERIFY);
  assign enc_seg_ready = enc_session && !seg_valid_r;
  assign seg_take = enc_seg_ready && enc_seg_valid;
  assign seg_finish = enc_seg_ready && enc_session_done;

  // Payload length check
  // Tokens start 9 fuses apart from the payload start, so a token that does
  // not end by the sized payload end is one that starts at or past it. The
  // bound is kept as the last start of a whole token, which holds the
  // pulses inside the session whatever the chain gives.
  always_comb begin
    case (enc_seg_len)
      seg_len_t'(TOKEN_W):       seg_misplaced = span_t'(enc_seg_addr) > token_limit_r;
      seg_len_t'(SESSION_CRC_W): seg_misplaced = span_t'(enc_seg_addr) != payload_end_r;
      default:                   seg_misplaced = 1'b0;
    endcase
  end

  always_comb begin
    state_nxt        = state_r;
    outcome_nxt      = outcome_r;
    header_nxt       = header_r;
    length_nxt       = length_r;
    literal_nxt      = literal_r;
    session_end_nxt  = session_end_r;
    payload_end_nxt  = payload_end_r;
    token_limit_nxt  = token_limit_r;
    programming_nxt  = programming_r;
    seg_valid_nxt    = seg_valid_r;
    seg_bits_nxt     = seg_bits_r;
    seg_len_nxt      = seg_len_r;
    seg_addr_nxt     = seg_addr_r;
    retry_addr_nxt   = retry_addr_r;
    retry_count_nxt  = retry_count_r;

    o_consume        = '0;
    o_restart        = 1'b0;
    o_restart_addr   = '0;
    o_restart_last   = '0;
    o_restart_margin = 1'b0;
    o_stream_stop    = 1'b0;
    o_req_valid      = 1'b0;
    o_req_op         = FUSE_READ;
    o_req_addr       = '0;
    o_shift          = 1'b0;
    o_in             = 1'b0;
    o_capture        = 1'b0;
    o_result_write   = 1'b0;
    o_result         = RES_NONE;
    o_fail_write     = 1'b0;
    o_fail_addr      = '0;
    o_end_write      = 1'b0;
    o_end_addr       = '0;
    enc_start        = 1'b0;
    enc_bit_valid    = 1'b0;
    enc_token_ready  = 1'b0;

    if (i_start) state_nxt = S_PRG_CAPTURE;

    case (state_r)
      S_IDLE: ;

      // -----------------------------------------------------------------------
      // Capture and size pass
      // -----------------------------------------------------------------------
      S_PRG_CAPTURE: begin
        o_capture   = 1'b1;
        enc_start   = 1'b1;
        length_nxt  = '0;
        literal_nxt = 1'b0;
        state_nxt   = S_PRG_SIZE;
      end

      S_PRG_SIZE: begin
        enc_bit_valid   = 1'b1;
        o_shift         = enc_bit_ready;
        o_in            = i_chain_out;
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
          o_result_write = 1'b1;
          o_result       = RES_REFUSED_EMPTY;
          state_nxt      = S_IDLE;
        end else if (span_t'(i_fuse_end) + FRAME_SPAN + length_r > FUSE_SPAN) begin
          o_result_write = 1'b1;
          o_result       = RES_REFUSED_NO_ROOM;
          state_nxt      = S_IDLE;
        end else begin
          enc_start       = 1'b1;
          session_end_nxt = span_t'(i_fuse_end) + FRAME_SPAN + length_r;
          payload_end_nxt = span_t'(i_fuse_end) + HEADER_SPAN + length_r;
          token_limit_nxt = span_t'(i_fuse_end) + HEADER_SPAN - TOKEN_SPAN + length_r;
          programming_nxt = 1'b1;
          seg_valid_nxt   = 1'b0;
          outcome_nxt     = RES_OK;
          state_nxt       = S_PRG_PULSE;
        end
      end

      // -----------------------------------------------------------------------
      // Program pass
      // -----------------------------------------------------------------------
      // The rotation goes on while the pulses run and stalls only when the
      // encoder holds a token that no segment has taken yet.
      S_PRG_PULSE: begin
        enc_bit_valid = 1'b1;
        o_shift       = enc_bit_valid && enc_bit_ready;
        o_in          = i_chain_out;
        // A fuse leaves the segment when its pulse is taken, so the next
        // segment and the verify pass may start while the last pulse runs
        if (seg_valid_r) begin
          if (seg_bits_r == '0) begin
            seg_valid_nxt = 1'b0;
          end else if (pulse_free) begin
            o_req_valid = 1'b1;
            o_req_op    = FUSE_PULSE;
            o_req_addr  = fuse_addr_t'(seg_addr_r + span_t'(pulse_index));
            if (i_req_ready) seg_bits_nxt[pulse_index] = 1'b0;
          end
        end
        if (seg_finish) begin
          enc_start        = 1'b1;
          o_restart        = 1'b1;
          o_restart_addr   = i_fuse_end;
          o_restart_last   = word_addr_t'((session_end_r - 1'b1) >> 5);
          o_restart_margin = 1'b1;
          retry_addr_nxt   = '1;
          state_nxt        = S_PRG_VERIFY;
        end
      end

      // -----------------------------------------------------------------------
      // Verify pass
      // -----------------------------------------------------------------------
      S_PRG_VERIFY: begin
        enc_bit_valid = 1'b1;
        o_shift       = enc_bit_valid && enc_bit_ready;
        o_in          = i_chain_out;
        if (seg_valid_r && (i_fill >= fill_t'(seg_len_r))) begin
          if (seg_diff == '0) begin
            o_consume     = fill_t'(seg_len_r);
            seg_valid_nxt = 1'b0;
          end else if (diff_unexpected) begin
            outcome_nxt   = RES_FUSE_UNEXPECTED;
            o_fail_write  = 1'b1;
            o_fail_addr   = fuse_addr_t'(diff_addr);
            o_stream_stop = 1'b1;
            state_nxt     = S_PRG_DRAIN;
          end else if (pulses_spent) begin
            outcome_nxt   = RES_FUSE_NOT_BLOWN;
            o_fail_write  = 1'b1;
            o_fail_addr   = fuse_addr_t'(diff_addr);
            o_stream_stop = 1'b1;
            state_nxt     = S_PRG_DRAIN;
          end else begin
            retry_addr_nxt  = diff_addr;
            retry_count_nxt = pulses_now + 1'b1;
            o_stream_stop   = 1'b1;
            state_nxt       = S_PRG_RETRY;
            if ((!i_inflight || i_done) && pulse_free) begin
              o_req_valid = 1'b1;
              o_req_op    = FUSE_PULSE;
              o_req_addr  = fuse_addr_t'(diff_addr);
              if (i_req_ready) state_nxt = S_PRG_RETRY_WAIT;
            end
          end
        end
        if (seg_finish) begin
          o_stream_stop = 1'b1;
          state_nxt     = S_PRG_DRAIN;
        end
      end

      // The segment is cut to start at the failing fuse, where the reads
      // start again. The cut is taken from flops here, a cycle after the
      // compare, to keep it off the compare's path. A pulse put up by the
      // compare itself gets the cut in the wait state.
      S_PRG_RETRY: begin
        seg_bits_nxt = seg_bits_r >> retry_offset;
        seg_len_nxt  = seg_len_r - seg_len_t'(retry_offset);
        seg_addr_nxt = retry_addr_r;
        if ((!i_inflight || i_done) && pulse_free) begin
          o_req_valid = 1'b1;
          o_req_op    = FUSE_PULSE;
          o_req_addr  = fuse_addr_t'(retry_addr_r);
          if (i_req_ready) state_nxt = S_PRG_RETRY_WAIT;
        end
      end

      // The reads start again while the pulse runs, and the sequencer takes
      // the first one in the pulse's done cycle
      S_PRG_RETRY_WAIT: begin
        seg_bits_nxt     = seg_bits_r >> retry_offset;
        seg_len_nxt      = seg_len_r - seg_len_t'(retry_offset);
        seg_addr_nxt     = retry_addr_r;
        o_restart        = 1'b1;
        o_restart_addr   = fuse_addr_t'(retry_addr_r);
        o_restart_last   = word_addr_t'((session_end_r - 1'b1) >> 5);
        o_restart_margin = 1'b1;
        state_nxt        = S_PRG_VERIFY;
      end

      // The rotation is completed after a failure so that the shift stages
      // again hold the captured image
      S_PRG_DRAIN: begin
        enc_bit_valid   = 1'b1;
        o_shift         = enc_bit_valid && enc_bit_ready;
        o_in            = i_chain_out;
        enc_token_ready = 1'b1;
        if (enc_done && !i_inflight && !i_req_pending) begin
          state_nxt = i_prog_on ? S_PRG_OFF : S_PRG_FINISH;
        end
      end

      S_PRG_OFF: begin
        if (!i_req_pending) begin
          o_req_valid = 1'b1;
          o_req_op    = FUSE_PROG_OFF;
          o_req_addr  = '0;
        end else if (i_done) begin
          state_nxt = S_PRG_FINISH;
        end
      end

      S_PRG_FINISH: begin
        o_result_write  = 1'b1;
        o_result        = outcome_r;
        o_end_write     = programming_r;
        o_end_addr      = fuse_addr_t'(session_end_r);
        programming_nxt = 1'b0;
        state_nxt       = S_IDLE;
      end

      default: state_nxt = S_IDLE;
    endcase

    // Segment loading
    // A segment outside the sized payload is dropped unused, and the drain
    // completes the rotation. Earlier segments have had all their pulses
    // asked for or their compare done by then.
    if (seg_take) begin
      if (seg_misplaced) begin
        outcome_nxt   = RES_IMAGE_CHANGED;
        o_fail_write  = 1'b1;
        o_fail_addr   = enc_seg_addr;
        o_stream_stop = 1'b1;
        state_nxt     = S_PRG_DRAIN;
      end else begin
        seg_valid_nxt = 1'b1;
        seg_addr_nxt  = span_t'(enc_seg_addr);
        seg_bits_nxt  = enc_seg_bits;
        seg_len_nxt   = enc_seg_len;
      end
    end

    // Watchdog
    // A timeout cancels a stream restart in the same cycle. Otherwise the
    // verify reads would start after the command has ended with the timeout.
    if (timed_out) begin
      case (state_r)
        S_PRG_PULSE, S_PRG_VERIFY, S_PRG_RETRY, S_PRG_RETRY_WAIT, S_PRG_DRAIN: begin
          outcome_nxt = RES_BUSY_TIMEOUT;
          o_restart   = 1'b0;
          state_nxt   = S_PRG_DRAIN;
        end
        S_PRG_OFF: begin
          outcome_nxt = RES_BUSY_TIMEOUT;
          state_nxt   = S_PRG_FINISH;
        end
        default: ;
      endcase
    end
  end

  assign seg_mask_nxt = segment_mask(seg_len_nxt);

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= S_IDLE;
      outcome_r     <= RES_NONE;
      header_r      <= '0;
      length_r      <= '0;
      literal_r     <= 1'b0;
      session_end_r <= '0;
      payload_end_r <= '0;
      token_limit_r <= '0;
      programming_r <= 1'b0;
      seg_valid_r   <= 1'b0;
      seg_bits_r    <= '0;
      seg_len_r     <= '0;
      seg_addr_r    <= '0;
      retry_addr_r  <= '0;
      retry_count_r <= '0;
    end else begin
      state_r       <= state_nxt;
      outcome_r     <= outcome_nxt;
      header_r      <= header_nxt;
      length_r      <= length_nxt;
      literal_r     <= literal_nxt;
      session_end_r <= session_end_nxt;
      payload_end_r <= payload_end_nxt;
      token_limit_r <= token_limit_nxt;
      programming_r <= programming_nxt;
      seg_valid_r   <= seg_valid_nxt;
      seg_bits_r    <= seg_bits_nxt;
      seg_len_r     <= seg_len_nxt;
      seg_addr_r    <= seg_addr_nxt;
      retry_addr_r  <= retry_addr_nxt;
      retry_count_r <= retry_count_nxt;
    end
  end

  // The mask follows the length in every cycle and is used only with a
  // segment, so it needs no reset
  always_ff @(posedge i_clk) begin
    seg_mask_r <= seg_mask_nxt;
  end

  assign o_busy     = (state_r != S_IDLE);
  assign o_idle_nxt = (state_nxt == S_IDLE);
  assign o_state    = state_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);

  a_pulse_in_program :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && (o_req_op == FUSE_PULSE) |->
      programming_r && (state_r inside {S_PRG_PULSE, S_PRG_VERIFY, S_PRG_RETRY}));

  a_pulse_in_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && (o_req_op == FUSE_PULSE) |->
      (span_t'(o_req_addr) >= span_t'(i_fuse_end)) && (span_t'(o_req_addr) < session_end_r));

  a_segment_in_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid_r && (state_r inside {S_PRG_PULSE, S_PRG_VERIFY, S_PRG_RETRY, S_PRG_RETRY_WAIT}) |->
      (seg_addr_r >= span_t'(i_fuse_end)) && (seg_addr_r + span_t'(seg_len_r) <= session_end_r));

  a_retry_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_PRG_VERIFY) && seg_valid_r && (seg_diff != '0) |->
      retry_hit == (diff_addr == retry_addr_r));

  // verilog_format: off
  a_segment_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   seg_valid_r |-> seg_mask_r == segment_mask(seg_len_r));
  // verilog_format: on

endmodule
