// =============================================================================
// zmb_sn_parser.sv: packet framing of one scan network node
// =============================================================================

module zmb_sn_parser
  import zmb_sn_pkg::*;
#(
    parameter int BUS_WIDTH = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic     [BUS_WIDTH-1:0] i_data,
    input  frame_t                   i_frame_words,
    output sn_word_t                 o_word,
    output header_t                  o_header_nxt,
    output header_t                  o_header,
    output logic                     o_error_set,
    output logic                     o_error
);

  // A unit is the span that one position counter walks: a header or a 32-bit
  // payload word (HW bus words), a SCAN frame (FRAME_WORDS bus words) or one
  // CAPTURE or UPDATE payload word. Every flag below describes the next valid
  // word, so the word flags are only gated by the input valid.
  // verilog_format: off
  localparam int     HW       = WORD_W / BUS_WIDTH;
  localparam int     ACC_W    = WORD_W - BUS_WIDTH;
  localparam frame_t HW_LAST  = frame_t'(HW - 1);
  localparam logic   HW_ONE   = (HW == 1);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic    in_header_r;
  logic    in_header_nxt;
  frame_t  position_r;
  frame_t  position_nxt;
  frame_t  unit_end_r;
  frame_t  unit_end_nxt;
  logic    unit_last_r;
  logic    unit_last_nxt;
  count_t  units_left_r;
  count_t  units_left_nxt;
  logic    first_r;
  logic    first_nxt;
  logic    last_r;
  logic    last_nxt;
  logic    addr_word_r;
  logic    addr_word_nxt;
  logic    subword_r;
  logic    subword_nxt;
  count_t  index_r;
  count_t  index_nxt;
  header_t header_r;
  header_t header_nxt;
  logic    error_r;
  logic    error_nxt;

  logic    take;
  logic    header_fail;
  logic    header_empty;
  logic    packet_end;

  // ---------------------------------------------------------------------------
  // Header assembly
  // ---------------------------------------------------------------------------
  if (HW > 1) begin : gen_header_shift
    logic [ACC_W-1:0] shift_r;
    logic [ACC_W-1:0] shift_nxt;

    // The first HW - 1 words of a header end up in shift_r, lowest first
    always_comb begin
      shift_nxt = shift_r;
      if (take && in_header_r) begin
        shift_nxt = ACC_W'({i_data, shift_r} >> BUS_WIDTH);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        shift_r <= '0;
      end else begin
        shift_r <= shift_nxt;
      end
    end

    assign o_header_nxt = header_t'({i_data, shift_r});
  end else begin : gen_header_direct
    assign o_header_nxt = header_t'(i_data);
  end

  assign header_fail = !header_ok(o_header_nxt) || !type_known(o_header_nxt.ptype);

  // ---------------------------------------------------------------------------
  // Word meaning
  // ---------------------------------------------------------------------------
  // Words at the input while the reset is low are dropped
  assign take = i_valid && i_rst_n && !error_r;

  always_comb begin
    o_word             = '0;
    o_word.header_last = take && in_header_r && unit_last_r;
    o_word.payload     = take && !in_header_r;
    o_word.first       = take && !in_header_r && first_r;
    o_word.last        = take && !in_header_r && last_r;
    o_word.addr_word   = take && !in_header_r && addr_word_r;
    o_word.sub_first   = take && subword_r && (position_r == '0);
    o_word.sub_last    = take && subword_r && unit_last_r;
    if (take) begin
      o_word.sub_index  = position_r[MAX_SUB_W-1:0];
      o_word.frame_word = position_r;
      o_word.index      = index_r;
    end
  end

  assign o_error_set = o_word.header_last && header_fail;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  // SCAN, CAPTURE and UPDATE of count 0 carry no payload
  always_comb begin
    unique case (o_header_nxt.ptype)
      PKT_SCAN, PKT_CAPTURE, PKT_UPDATE: header_empty = (o_header_nxt.count == '0);
      PKT_WRITE, PKT_READ:               header_empty = 1'b0;
      default:                           header_empty = 1'b1;
    endcase
  end

  assign packet_end = take && unit_last_r && (in_header_r ? header_empty : last_r);

  always_comb begin
    in_header_nxt  = in_header_r;
    position_nxt   = position_r;
    unit_end_nxt   = unit_end_r;
    unit_last_nxt  = unit_last_r;
    units_left_nxt = units_left_r;
    first_nxt      = first_r;
    last_nxt       = last_r;
    addr_word_nxt  = addr_word_r;
    subword_nxt    = subword_r;
    index_nxt      = index_r;
    header_nxt     = header_r;
    error_nxt      = error_r || o_error_set;

    if (take && in_header_r && !unit_last_r) begin
      // Header word before the last
      position_nxt  = position_r + 1'b1;
      unit_last_nxt = (position_r + 1'b1 == HW_LAST);

    end else if (take && in_header_r) begin
      // Header decode
      in_header_nxt = 1'b0;
      header_nxt    = o_header_nxt;
      position_nxt  = '0;
      first_nxt     = 1'b1;
      index_nxt     = '0;
      unique case (o_header_nxt.ptype)
        PKT_WRITE, PKT_READ: begin
          unit_end_nxt   = HW_LAST;
          unit_last_nxt  = HW_ONE;
          units_left_nxt = o_header_nxt.count;
          last_nxt       = HW_ONE && (o_header_nxt.count == '0);
          addr_word_nxt  = 1'b1;
          subword_nxt    = 1'b1;
        end
        PKT_SCAN: begin
          unit_end_nxt   = i_frame_words - 1'b1;
          unit_last_nxt  = (i_frame_words == frame_t'(1));
          units_left_nxt = o_header_nxt.count - 1'b1;
          last_nxt       = (i_frame_words == frame_t'(1)) && (o_header_nxt.count == count_t'(1));
          addr_word_nxt  = 1'b0;
          subword_nxt    = 1'b0;
        end
        default: begin
          unit_end_nxt   = '0;
          unit_last_nxt  = 1'b1;
          units_left_nxt = o_header_nxt.count - 1'b1;
          last_nxt       = (o_header_nxt.count == count_t'(1));
          addr_word_nxt  = 1'b0;
          subword_nxt    = 1'b0;
        end
      endcase

    end else if (take && !unit_last_r) begin
      // Payload word inside its unit
      position_nxt  = position_r + 1'b1;
      first_nxt     = 1'b0;
      unit_last_nxt = (position_r + 1'b1 == unit_end_r);
      last_nxt      = (position_r + 1'b1 == unit_end_r) && (units_left_r == '0);

    end else if (take) begin
      // Payload word that ends its unit
      position_nxt   = '0;
      first_nxt      = 1'b0;
      units_left_nxt = units_left_r - 1'b1;
      unit_last_nxt  = (unit_end_r == '0);
      last_nxt       = (unit_end_r == '0) && (units_left_r == count_t'(1));
      addr_word_nxt  = 1'b0;
      if (!addr_word_r) begin
        index_nxt = index_r + 1'b1;
      end
    end

    // The next packet starts with a header
    if (packet_end) begin
      in_header_nxt = 1'b1;
      position_nxt  = '0;
      unit_end_nxt  = HW_LAST;
      unit_last_nxt = HW_ONE;
      last_nxt      = 1'b0;
      addr_word_nxt = 1'b0;
      subword_nxt   = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_header_r  <= 1'b1;
      position_r   <= '0;
      unit_end_r   <= HW_LAST;
      unit_last_r  <= HW_ONE;
      units_left_r <= '0;
      first_r      <= 1'b0;
      last_r       <= 1'b0;
      addr_word_r  <= 1'b0;
      subword_r    <= 1'b1;
      index_r      <= '0;
      header_r     <= '0;
      error_r      <= 1'b0;
    end else begin
      in_header_r  <= in_header_nxt;
      position_r   <= position_nxt;
      unit_end_r   <= unit_end_nxt;
      unit_last_r  <= unit_last_nxt;
      units_left_r <= units_left_nxt;
      first_r      <= first_nxt;
      last_r       <= last_nxt;
      addr_word_r  <= addr_word_nxt;
      subword_r    <= subword_nxt;
      index_r      <= index_nxt;
      header_r     <= header_nxt;
      error_r      <= error_nxt;
    end
  end

  assign o_header = header_r;
  assign o_error  = error_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_frame_words_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word.header_last && o_header_nxt.ptype == PKT_SCAN |-> i_frame_words != '0)
  else $error("zmb_sn_parser: SCAN decoded with FRAME_WORDS 0");

  a_header_or_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_word.header_last && o_word.payload))
  else $error("zmb_sn_parser: word is both header and payload");

  a_payload_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_word.first || o_word.last || o_word.addr_word) |-> o_word.payload)
  else $error("zmb_sn_parser: payload flag outside the payload");

  a_header_last_is_subword_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word.header_last |-> o_word.sub_last && o_word.sub_index == MAX_SUB_W'(HW - 1))
  else $error("zmb_sn_parser: header ended off its last bus word");

  a_address_word_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word.first && o_header.ptype inside {PKT_WRITE, PKT_READ} |-> o_word.addr_word)
  else $error("zmb_sn_parser: WRITE or READ payload not led by its address word");

  a_no_word_in_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error |-> o_word == '0)
  else $error("zmb_sn_parser: word interpreted in the error state");

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error |=> o_error)
  else $error("zmb_sn_parser: error state left without a reset");

  a_error_set_on_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error_set |-> o_word.header_last)
  else $error("zmb_sn_parser: error set away from a header");

  a_error_follows_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error_set |=> o_error)
  else $error("zmb_sn_parser: failing header did not enter the error state");

  a_header_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word.last |=> in_header_r)
  else $error("zmb_sn_parser: payload continued past its last word");

  a_position_in_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) position_r <= unit_end_r)
  else $error("zmb_sn_parser: position beyond the end of its unit");

  a_unit_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unit_last_r == (position_r == unit_end_r))
  else $error("zmb_sn_parser: unit end flag out of step with the position");

endmodule
