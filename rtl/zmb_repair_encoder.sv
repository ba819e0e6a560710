// =============================================================================
// zmb_repair_encoder.sv: chain image bits to tokens and session fuses
// =============================================================================

module zmb_repair_encoder
  import zmb_repair_pkg::*;
#(
    parameter int CHAIN_BITS = 864
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  logic                     i_bit_valid,
    input  logic                     i_bit,
    output logic                     o_bit_ready,
    output logic                     o_token_valid,
    output logic       [TOKEN_W-1:0] o_token,
    input  logic                     i_token_ready,
    output logic                     o_done,
    // Session fuses
    input  logic                     i_session,
    input  logic       [       31:0] i_header,
    input  fuse_addr_t               i_base,
    output logic                     o_seg_valid,
    output logic       [       31:0] o_seg_bits,
    output logic       [        5:0] o_seg_len,
    output fuse_addr_t               o_seg_addr,
    input  logic                     i_seg_ready,
    output logic                     o_session_done
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int POS_W = $clog2(CHAIN_BITS + 1);
  localparam int RUN_W = $clog2(RUN_MAX + 1);
  localparam int FILL_W = $clog2(TOKEN_VALUE_W + 1);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [TOKEN_VALUE_W-1:0] value_t;

  localparam pos_t LAST_POS = pos_t'(CHAIN_BITS - 1);
  localparam pos_t END_POS = pos_t'(CHAIN_BITS);
  localparam run_t RUN_FULL = run_t'(RUN_MAX);
  localparam fill_t LITERAL_FULL = fill_t'(TOKEN_VALUE_W);

  function automatic logic [TOKEN_W-1:0] run_token(input run_t zeros);
    return {TOKEN_VALUE_W'(zeros - 1'b1), TOKEN_RUN};
  endfunction

  function automatic logic [TOKEN_W-1:0] literal_token(input value_t bits);
    return {bits, TOKEN_LITERAL};
  endfunction

  function automatic logic [15:0] crc_feed(input logic [15:0] crc, input logic [31:0] bits,
                                           input int count);
    logic [15:0] value;
    value = crc;
    for (int i = 0; i < 32; i++) begin
      if (i < count) value = crc16_step(value, bits[i]);
    end
    return value;
  endfunction

  function automatic logic [15:0] crc_fuses(input logic [15:0] crc);
    logic [15:0] bits;
    for (int i = 0; i < 16; i++) begin
      bits[i] = crc[15-i];
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Run and literal state, one output token
  // ---------------------------------------------------------------------------
  // Only the last image bit can close two tokens at once (zeros, then a 1).
  // The run goes out first and the one-bit literal is held in lit_fill_r, to
  // go out from the flush below in a later cycle.
  pos_t                 position_r;
  pos_t                 position_nxt;
  run_t                 zeros_r;
  run_t                 zeros_nxt;
  fill_t                lit_fill_r;
  fill_t                lit_fill_nxt;
  value_t               lit_bits_r;
  value_t               lit_bits_nxt;
  logic                 out_valid_r;
  logic                 out_valid_nxt;
  logic   [TOKEN_W-1:0] out_token_r;
  logic   [TOKEN_W-1:0] out_token_nxt;

  logic                 slot_free;
  logic                 token_taken;
  logic                 seg_token;
  logic                 take;
  logic                 last;
  logic                 flush;
  value_t               lit_next;

  assign token_taken = out_valid_r && (i_token_ready || seg_token);
  assign slot_free = !out_valid_r || token_taken;
  assign o_bit_ready = slot_free && (position_r != END_POS);
  assign take = i_bit_valid && o_bit_ready;
  assign last = (position_r == LAST_POS);
  assign flush = slot_free && (position_r == END_POS) && ((zeros_r != '0) || (lit_fill_r != '0));

  always_comb begin
    lit_next = lit_bits_r;
    lit_next[lit_fill_r[FILL_W-2:0]] = i_bit;
  end

  always_comb begin
    position_nxt  = position_r;
    zeros_nxt     = zeros_r;
    lit_fill_nxt  = lit_fill_r;
    lit_bits_nxt  = lit_bits_r;
    out_valid_nxt = out_valid_r && !token_taken;
    out_token_nxt = out_token_r;

    if (take) begin
      position_nxt = position_r + 1'b1;

      if (lit_fill_r != '0) begin
        if ((lit_fill_r == LITERAL_FULL - 1'b1) || last) begin
          out_valid_nxt = 1'b1;
          out_token_nxt = literal_token(lit_next);
          lit_fill_nxt  = '0;
          lit_bits_nxt  = '0;
        end else begin
          lit_fill_nxt = lit_fill_r + 1'b1;
          lit_bits_nxt = lit_next;
        end
      end else if (!i_bit) begin
        if ((zeros_r == RUN_FULL - 1'b1) || last) begin
          out_valid_nxt = 1'b1;
          out_token_nxt = run_token(zeros_r + 1'b1);
          zeros_nxt     = '0;
        end else begin
          zeros_nxt = zeros_r + 1'b1;
        end
      end else if (zeros_r != '0) begin
        out_valid_nxt = 1'b1;
        out_token_nxt = run_token(zeros_r);
        zeros_nxt     = '0;
        lit_fill_nxt  = fill_t'(1);
        lit_bits_nxt  = value_t'(1);
      end else if (last) begin
        out_valid_nxt = 1'b1;
        out_token_nxt = literal_token(value_t'(1));
      end else begin
        lit_fill_nxt = fill_t'(1);
        lit_bits_nxt = value_t'(1);
      end
    end

    if (flush) begin
      out_valid_nxt = 1'b1;
      if (zeros_r != '0) begin
        out_token_nxt = run_token(zeros_r);
        zeros_nxt     = '0;
      end else begin
        out_token_nxt = literal_token(lit_bits_r);
        lit_fill_nxt  = '0;
        lit_bits_nxt  = '0;
      end
    end

    if (i_start) begin
      position_nxt  = '0;
      zeros_nxt     = '0;
      lit_fill_nxt  = '0;
      lit_bits_nxt  = '0;
      out_valid_nxt = 1'b0;
      out_token_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r  <= '0;
      zeros_r     <= '0;
      lit_fill_r  <= '0;
      lit_bits_r  <= '0;
      out_valid_r <= 1'b0;
      out_token_r <= '0;
    end else begin
      position_r  <= position_nxt;
      zeros_r     <= zeros_nxt;
      lit_fill_r  <= lit_fill_nxt;
      lit_bits_r  <= lit_bits_nxt;
      out_valid_r <= out_valid_nxt;
      out_token_r <= out_token_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Session fuses
  // ---------------------------------------------------------------------------
  // In a session the tokens leave as segments between the header and the
  // CRC-16, each with the address of its first fuse.
  typedef enum logic [1:0] {
    PHASE_HEADER,
    PHASE_TOKENS,
    PHASE_DONE
  } phase_e;

  phase_e            phase_r;
  phase_e            phase_nxt;
  fuse_addr_t        cursor_r;
  fuse_addr_t        cursor_nxt;
  logic       [15:0] crc_r;
  logic       [15:0] crc_nxt;
  logic              seg_take;

  always_comb begin
    o_seg_valid = 1'b0;
    o_seg_bits  = '0;
    o_seg_len   = '0;
    if (i_session) begin
      if (phase_r == PHASE_HEADER) begin
        o_seg_valid = 1'b1;
        o_seg_bits  = i_header;
        o_seg_len   = 6'(SESSION_HEADER_W);
      end else if (phase_r == PHASE_TOKENS && out_valid_r) begin
        o_seg_valid = 1'b1;
        o_seg_bits  = {{(32 - TOKEN_W) {1'b0}}, out_token_r};
        o_seg_len   = 6'(TOKEN_W);
      end else if (phase_r == PHASE_TOKENS && o_done) begin
        o_seg_valid = 1'b1;
        o_seg_bits  = {16'b0, crc_fuses(crc_r)};
        o_seg_len   = 6'(SESSION_CRC_W);
      end
    end
  end

  assign o_seg_addr     = cursor_r;
  assign seg_take       = o_seg_valid && i_seg_ready;
  assign seg_token      = seg_take && (phase_r == PHASE_TOKENS);
  assign o_session_done = (phase_r == PHASE_DONE);

  always_comb begin
    phase_nxt  = phase_r;
    cursor_nxt = cursor_r;
    crc_nxt    = crc_r;
    if (seg_take) begin
      cursor_nxt = cursor_r + fuse_addr_t'(o_seg_len);
      if (phase_r == PHASE_HEADER) begin
        crc_nxt   = crc_feed(SESSION_CRC_INIT, i_header, SESSION_HEADER_W);
        phase_nxt = PHASE_TOKENS;
      end else if (out_valid_r) begin
        crc_nxt = crc_feed(crc_r, o_seg_bits, TOKEN_W);
      end else begin
        phase_nxt = PHASE_DONE;
      end
    end
    if (i_start) begin
      phase_nxt  = PHASE_HEADER;
      cursor_nxt = i_base;
      crc_nxt    = SESSION_CRC_INIT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r  <= PHASE_HEADER;
      cursor_r <= '0;
      crc_r    <= SESSION_CRC_INIT;
    end else begin
      phase_r  <= phase_nxt;
      cursor_r <= cursor_nxt;
      crc_r    <= crc_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_token_valid = out_valid_r;
  assign o_token = out_token_r;
  assign o_done = (position_r == END_POS) && (zeros_r == '0) && (lit_fill_r == '0) && !out_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_position_within_image :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) position_r <= END_POS);

  a_token_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token_valid && !token_taken && !i_start |=> o_token_valid && $stable(
      o_token
  ));

  a_run_and_literal_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((zeros_r != '0) && (lit_fill_r != '0)));

  a_one_token_taker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_token_ready && seg_token));

endmodule
