// =============================================================================
// zmb_sr_framing_formal.sv: two chained parsers agree on packet boundaries
// =============================================================================

module zmb_sr_framing_formal
  import zmb_sn_pkg::*;
#(
    parameter int BUS_WIDTH = 8
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_sn_rst_n,
    input logic                 i_valid,
    input logic [BUS_WIDTH-1:0] i_data,
    input frame_t               i_frame_words
);

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic node_rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign node_rst_n = i_rst_n & i_sn_rst_n;

  assume property (@(posedge i_clk) started_r || !node_rst_n);

  // Nodes never hold FRAME_WORDS at 0
  assume property (@(posedge i_clk) i_frame_words != '0);

  // ---------------------------------------------------------------------------
  // First node
  // ---------------------------------------------------------------------------
  sn_word_t first_word;
  header_t  first_header_nxt;
  header_t  first_header;
  logic     first_error_set;
  logic     first_error;

  zmb_sn_parser #(
      .BUS_WIDTH(BUS_WIDTH)
  ) u_first (
      .i_clk        (i_clk),
      .i_rst_n      (node_rst_n),
      .i_valid      (i_valid),
      .i_data       (i_data),
      .i_frame_words(i_frame_words),
      .o_word       (first_word),
      .o_header_nxt (first_header_nxt),
      .o_header     (first_header),
      .o_error_set  (first_error_set),
      .o_error      (first_error)
  );

  // Bus register of the first node, as in every node
  logic                 link_valid_r;
  logic [BUS_WIDTH-1:0] link_data_r;
  frame_t               link_frame_words_r;

  always_ff @(posedge i_clk) begin
    if (!node_rst_n) begin
      link_valid_r <= 1'b0;
      link_data_r  <= '0;
    end else begin
      link_valid_r <= i_valid;
      link_data_r  <= i_data;
    end
    link_frame_words_r <= i_frame_words;
  end

  // ---------------------------------------------------------------------------
  // Second node
  // ---------------------------------------------------------------------------
  // Its FRAME_WORDS follows the first node's a cycle late, as a broadcast
  // write reaches it a cycle later.
  sn_word_t second_word;
  header_t  second_header_nxt;
  header_t  second_header;
  logic     second_error_set;
  logic     second_error;

  zmb_sn_parser #(
      .BUS_WIDTH(BUS_WIDTH)
  ) u_second (
      .i_clk        (i_clk),
      .i_rst_n      (node_rst_n),
      .i_valid      (link_valid_r),
      .i_data       (link_data_r),
      .i_frame_words(link_frame_words_r),
      .o_word       (second_word),
      .o_header_nxt (second_header_nxt),
      .o_header     (second_header),
      .o_error_set  (second_error_set),
      .o_error      (second_error)
  );

  // ---------------------------------------------------------------------------
  // First node a cycle ago
  // ---------------------------------------------------------------------------
  // A cycle of reset leaves both nodes at their reset state, so the copy is
  // reset with them.
  sn_word_t past_word_r;
  header_t  past_header_r;
  logic     past_error_set_r;
  logic     past_error_r;
  logic     check;

  always_ff @(posedge i_clk) begin
    past_word_r      <= first_word;
    past_error_set_r <= first_error_set;
    if (!node_rst_n) begin
      past_header_r <= '0;
      past_error_r  <= 1'b0;
    end else begin
      past_header_r <= first_header;
      past_error_r  <= first_error;
    end
  end

  assign check = started_r && node_rst_n;

  // ---------------------------------------------------------------------------
  // Agreement
  // ---------------------------------------------------------------------------
  words_agree :
  assert property (@(posedge i_clk) !check || second_word == past_word_r);

  headers_agree :
  assert property (@(posedge i_clk) !check || second_header == past_header_r);

  errors_agree :
  assert property (@(posedge i_clk)
    !check || (second_error == past_error_r && second_error_set == past_error_set_r));

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // The second node holds the first node's state of a cycle ago
  localparam int ACC_W = WORD_W - BUS_WIDTH;

  logic             past_in_header_r;
  frame_t           past_position_r;
  frame_t           past_unit_end_r;
  logic             past_unit_last_r;
  count_t           past_units_left_r;
  logic             past_first_r;
  logic             past_last_r;
  logic             past_addr_word_r;
  logic             past_subword_r;
  count_t           past_index_r;
  logic [ACC_W-1:0] past_shift_r;

  always_ff @(posedge i_clk) begin
    if (!node_rst_n) begin
      past_in_header_r  <= 1'b1;
      past_position_r   <= '0;
      past_unit_end_r   <= frame_t'(WORD_W / BUS_WIDTH - 1);
      past_unit_last_r  <= (WORD_W == BUS_WIDTH);
      past_units_left_r <= '0;
      past_first_r      <= 1'b0;
      past_last_r       <= 1'b0;
      past_addr_word_r  <= 1'b0;
      past_subword_r    <= 1'b1;
      past_index_r      <= '0;
      past_shift_r      <= '0;
    end else begin
      past_in_header_r  <= u_first.in_header_r;
      past_position_r   <= u_first.position_r;
      past_unit_end_r   <= u_first.unit_end_r;
      past_unit_last_r  <= u_first.unit_last_r;
      past_units_left_r <= u_first.units_left_r;
      past_first_r      <= u_first.first_r;
      past_last_r       <= u_first.last_r;
      past_addr_word_r  <= u_first.addr_word_r;
      past_subword_r    <= u_first.subword_r;
      past_index_r      <= u_first.index_r;
      past_shift_r      <= u_first.gen_header_shift.shift_r;
    end
  end

  state_follows :
  assert property (@(posedge i_clk)
    !started_r || (
      u_second.in_header_r == past_in_header_r &&
      u_second.position_r == past_position_r &&
      u_second.unit_end_r == past_unit_end_r &&
      u_second.unit_last_r == past_unit_last_r &&
      u_second.units_left_r == past_units_left_r &&
      u_second.first_r == past_first_r &&
      u_second.last_r == past_last_r &&
      u_second.addr_word_r == past_addr_word_r &&
      u_second.subword_r == past_subword_r &&
      u_second.index_r == past_index_r &&
      u_second.gen_header_shift.shift_r == past_shift_r &&
      u_second.header_r == past_header_r &&
      u_second.error_r == past_error_r));

  link_follows :
  assert property (@(posedge i_clk) !started_r || link_frame_words_r != '0);

endmodule
