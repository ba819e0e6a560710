// =============================================================================
// zmb_repair_decoder.sv: fuse stream window and payload token decoder
// =============================================================================

module zmb_repair_decoder
  import zmb_repair_pkg::*;
#(
    parameter int CHAIN_BITS = 864,
    localparam int WORD_ADDR_W = FUSE_ADDR_W - 5,
    localparam int FILL_W = $clog2(3 * FUSE_WORD_W + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Fuse stream
    input  logic                         i_restart,
    input  fuse_addr_t                   i_restart_addr,
    input  logic       [WORD_ADDR_W-1:0] i_restart_last,
    input  logic                         i_restart_margin,
    input  logic                         i_stream_on,
    input  logic       [     FILL_W-1:0] i_consume,
    output logic                         o_read_valid,
    output fuse_addr_t                   o_read_addr,
    output logic                         o_read_margin,
    input  logic                         i_read_ready,
    input  logic                         i_done,
    input  logic                         i_timeout,
    input  fuse_word_t                   i_rdata,
    output logic       [           31:0] o_window,
    output logic       [     FILL_W-1:0] o_fill,
    output logic                         o_inflight,
    // Tokens
    input  logic                         i_start,
    input  logic                         i_count_only,
    input  logic                         i_token_valid,
    input  logic       [    TOKEN_W-1:0] i_token,
    input  logic                         i_token_pair,
    input  logic       [    TOKEN_W-1:0] i_token_next,
    output logic                         o_token_ready,
    output logic                         o_bit_valid,
    output logic                         o_bit,
    output logic                         o_complete,
    output logic                         o_error
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int LEFT_W = $clog2(RUN_MAX + 1);
  localparam int IMAGE_W = $clog2(CHAIN_BITS + 1);
  localparam int COUNT_W = ((IMAGE_W > LEFT_W) ? IMAGE_W : LEFT_W) + 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LEFT_W-1:0] left_t;

  localparam count_t CHAIN_COUNT = count_t'(CHAIN_BITS);

  // ---------------------------------------------------------------------------
  // Fuse window and stream reader
  // ---------------------------------------------------------------------------
  // Fuses enter at the top of the valid part and leave from bit 0, so bit 0 is
  // always the next fuse in address order. A word is asked for only when the
  // window will have room for it on arrival, and never in the cycle of a
  // timeout, which ends the pass.
  //
  // A word lands above the fill before this cycle's consume, so the late
  // consume drives a single shifter. The read data is merged while a read is
  // in flight without waiting for done, which fuse busy reaches through the
  // end of a pulse recovery. This relies on the sequencer holding the data at
  // zero outside the done cycle of a good read.
  localparam int WINDOW_W = 3 * FUSE_WORD_W;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam fill_t WINDOW_FILL = fill_t'(WINDOW_W);
  localparam fill_t ROOM_ONE = fill_t'(WINDOW_W - FUSE_WORD_W);
  localparam fill_t ROOM_TWO = fill_t'(WINDOW_W - 2 * FUSE_WORD_W);

  logic       [WINDOW_W-1:0] window_r;
  logic       [WINDOW_W-1:0] window_nxt;
  fill_t                     fill_r;
  fill_t                     fill_nxt;
  logic                      margin_r;
  logic                      margin_nxt;
  word_addr_t                word_r;
  word_addr_t                word_nxt;
  word_addr_t                last_r;
  word_addr_t                last_nxt;
  logic       [         4:0] skip_r;
  logic       [         4:0] skip_nxt;
  logic                      first_r;
  logic                      first_nxt;
  logic                      inflight_r;
  logic                      inflight_nxt;
  logic                      ended_r;
  logic                      ended_nxt;

  logic                      accepted;
  logic                      arrive;
  logic       [        31:0] arrive_bits;
  fill_t                     arrive_count;
  logic       [WINDOW_W-1:0] landed;

  assign o_read_valid = i_stream_on && !ended_r && !(i_done && i_timeout)
      && (fill_r <= (inflight_r ? ROOM_TWO : ROOM_ONE));
  assign o_read_addr = {word_r, 5'b0};
  assign o_read_margin = margin_r;
  assign accepted = o_read_valid && i_read_ready;
  assign arrive = i_done && inflight_r && !i_timeout;
  assign arrive_bits = first_r ? (i_rdata >> skip_r) : i_rdata;
  assign arrive_count = first_r ? fill_t'(FUSE_WORD_W) - fill_t'(skip_r) : fill_t'(FUSE_WORD_W);
  assign landed = window_r | ({{(WINDOW_W - FUSE_WORD_W) {1'b0}}, inflight_r ? arrive_bits : '0}
      << fill_r);

  always_comb begin
    window_nxt   = landed >> i_consume;
    fill_nxt     = fill_r;
    inflight_nxt = (inflight_r && !i_done) || accepted;
    word_nxt     = word_r;
    last_nxt     = last_r;
    skip_nxt     = skip_r;
    first_nxt    = first_r;
    margin_nxt   = margin_r;
    ended_nxt    = ended_r;

    if (arrive) begin
      fill_nxt  = fill_r + arrive_count;
      first_nxt = 1'b0;
    end
    fill_nxt = fill_nxt - i_consume;

    if (accepted) begin
      if (word_r == last_r) ended_nxt = 1'b1;
      else word_nxt = word_r + 1'b1;
    end

    if (i_restart) begin
      window_nxt = '0;
      fill_nxt   = '0;
      word_nxt   = i_restart_addr[FUSE_ADDR_W-1:5];
      last_nxt   = i_restart_last;
      skip_nxt   = i_restart_addr[4:0];
      first_nxt  = 1'b1;
      margin_nxt = i_restart_margin;
      ended_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r   <= '0;
      fill_r     <= '0;
      margin_r   <= 1'b0;
      word_r     <= '0;
      last_r     <= '0;
      skip_r     <= '0;
      first_r    <= 1'b0;
      inflight_r <= 1'b0;
      ended_r    <= 1'b0;
    end else begin
      window_r   <= window_nxt;
      fill_r     <= fill_nxt;
      margin_r   <= margin_nxt;
      word_r     <= word_nxt;
      last_r     <= last_nxt;
      skip_r     <= skip_nxt;
      first_r    <= first_nxt;
      inflight_r <= inflight_nxt;
      ended_r    <= ended_nxt;
    end
  end

  assign o_window   = window_r[31:0];
  assign o_fill     = fill_r;
  assign o_inflight = inflight_r;

  // ---------------------------------------------------------------------------
  // Token decode
  // ---------------------------------------------------------------------------
  // count_r is the number of image bits given by the tokens taken so far, so
  // the checks act when a token is taken and not when its bits leave.
  count_t                     count_r;
  count_t                     count_nxt;
  left_t                      left_r;
  left_t                      left_nxt;
  logic   [TOKEN_VALUE_W-1:0] bits_r;
  logic   [TOKEN_VALUE_W-1:0] bits_nxt;
  logic                       error_r;
  logic                       error_nxt;

  logic                       kind;
  logic   [TOKEN_VALUE_W-1:0] value;
  count_t                     image_left;
  count_t                     token_bits;
  count_t                     count_next;
  logic                       take;
  logic                       emit;
  logic                       next_kind;
  logic   [TOKEN_VALUE_W-1:0] next_value;
  count_t                     next_left;
  count_t                     next_bits;
  count_t                     pair_next;

  assign kind       = i_token[0];
  assign value      = i_token[TOKEN_W-1:1];
  assign image_left = CHAIN_COUNT - count_r;
  assign count_next = count_r + token_bits;

  // A literal at the end of the image gives only the bits left
  always_comb begin
    if (kind == TOKEN_RUN) begin
      token_bits = count_t'(value) + count_t'(1);
    end else if (image_left < count_t'(TOKEN_VALUE_W)) begin
      token_bits = image_left;
    end else begin
      token_bits = count_t'(TOKEN_VALUE_W);
    end
  end

  // The count-only pass may take a second token in the same cycle, counted
  // from where the first one ends
  assign next_kind  = i_token_next[0];
  assign next_value = i_token_next[TOKEN_W-1:1];
  assign next_left  = CHAIN_COUNT - count_next;
  assign pair_next  = count_next + next_bits;

  always_comb begin
    if (next_kind == TOKEN_RUN) begin
      next_bits = count_t'(next_value) + count_t'(1);
    end else if (next_left < count_t'(TOKEN_VALUE_W)) begin
      next_bits = next_left;
    end else begin
      next_bits = count_t'(TOKEN_VALUE_W);
    end
  end

  assign emit          = !i_count_only && (left_r != '0);
  assign o_token_ready = i_count_only || (left_r == '0) || (left_r == left_t'(1));
  assign take          = i_token_valid && o_token_ready && !error_r;

  always_comb begin
    count_nxt = count_r;
    left_nxt  = left_r;
    bits_nxt  = bits_r;
    error_nxt = error_r;

    if (emit) begin
      left_nxt = left_r - 1'b1;
      bits_nxt = {1'b0, bits_r[TOKEN_VALUE_W-1:1]};
    end

    if (take) begin
      if ((count_r == CHAIN_COUNT) || (count_next > CHAIN_COUNT)) begin
        error_nxt = 1'b1;
        left_nxt  = '0;
      end else if (i_token_pair) begin
        if ((count_next == CHAIN_COUNT) || (pair_next > CHAIN_COUNT)) error_nxt = 1'b1;
        else count_nxt = pair_next;
      end else begin
        count_nxt = count_next;
        if (!i_count_only) begin
          left_nxt = left_t'(token_bits);
          bits_nxt = (kind == TOKEN_RUN) ? '0 : value;
        end
      end
    end

    if (i_start) begin
      count_nxt = '0;
      left_nxt  = '0;
      bits_nxt  = '0;
      error_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      left_r  <= '0;
      bits_r  <= '0;
      error_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      left_r  <= left_nxt;
      bits_r  <= bits_nxt;
      error_r <= error_nxt;
    end
  end

  assign o_bit_valid = emit;
  assign o_bit       = bits_r[0];
  assign o_complete  = (count_r == CHAIN_COUNT) && (left_r == '0) && !error_r;
  assign o_error     = error_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_window_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= WINDOW_FILL);

  a_arrive_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive |-> fill_r <= ROOM_ONE);

  a_data_only_on_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r && !arrive |-> i_rdata == '0);

  a_consume_within_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume <= fill_r);

  a_restart_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> !inflight_r);

  a_count_within_image :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CHAIN_COUNT);

  a_no_bits_when_counting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count_only |-> !o_bit_valid);

  a_no_bits_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_r |-> !o_bit_valid);

  a_pair_when_counting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_token_pair |-> i_count_only && i_token_valid);

endmodule
