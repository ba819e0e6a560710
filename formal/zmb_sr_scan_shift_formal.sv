// =============================================================================
// zmb_sr_scan_shift_formal.sv: one shift per frame of every SCAN
// =============================================================================

module zmb_sr_scan_shift_formal
  import zmb_sn_pkg::*;
#(
    parameter int BUS_WIDTH  = 8,
    parameter int MAX_CHAINS = 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_sn_valid,
    input logic [ BUS_WIDTH-1:0] i_sn_data,
    input logic                  i_sn_error,
    input logic [MAX_CHAINS-1:0] i_scan_out
);

  // verilog_format: off
  localparam int     HW       = WORD_W / BUS_WIDTH;
  localparam int     ACC_W    = WORD_W - BUS_WIDTH;
  localparam int     LEFT_W   = COUNT_W + 3;
  localparam frame_t HW_LAST  = frame_t'(HW - 1);
  // verilog_format: on

  typedef logic [LEFT_W-1:0] left_t;

  logic                  sn_valid;
  logic [ BUS_WIDTH-1:0] sn_data;
  logic                  sn_error;
  logic                  scan_enable;
  logic                  shift;
  logic                  capture;
  logic                  update;
  logic [MAX_CHAINS-1:0] scan_in;

  zmb_sn_scan_node #(
      .BUS_WIDTH   (BUS_WIDTH),
      .NODE_ADDRESS(2),
      .MAX_CHAINS  (MAX_CHAINS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sn_valid   (i_sn_valid),
      .i_sn_data    (i_sn_data),
      .i_sn_error   (i_sn_error),
      .o_sn_valid   (sn_valid),
      .o_sn_data    (sn_data),
      .o_sn_error   (sn_error),
      .o_scan_enable(scan_enable),
      .o_shift      (shift),
      .o_capture    (capture),
      .o_update     (update),
      .o_scan_in    (scan_in),
      .i_scan_out   (i_scan_out)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign check = started_r;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ---------------------------------------------------------------------------
  // Reference framing
  // ---------------------------------------------------------------------------
  // Packets are tracked from the bus alone. ENABLE, SLOT and FRAME_WORDS are
  // taken from the node's registers when a SCAN header ends, because only
  // WRITE packets change them and packets never overlap.
  logic             take;
  logic             in_header_r;
  frame_t           header_words_r;
  logic [ACC_W-1:0] header_low_r;
  logic             error_r;
  header_t          header;
  logic             header_end;
  logic             header_bad;

  logic             scan_r;
  logic             active_r;
  frame_t           slot_word_r;
  frame_t           frame_last_r;
  frame_t           frame_position_r;
  count_t           frames_left_r;
  left_t            words_left_r;
  logic             frame_shifted_r;

  logic             scan_word;
  logic             frame_end;
  logic             expect_shift;

  assign take       = i_sn_valid && i_rst_n && !error_r;
  assign header     = header_t'({i_sn_data, header_low_r});
  assign header_end = take && in_header_r && header_words_r == HW_LAST;
  assign header_bad = !header_ok(header) || !type_known(header.ptype);

  assign scan_word    = take && !in_header_r && scan_r;
  assign frame_end    = scan_word && frame_position_r == frame_last_r;
  assign expect_shift = scan_word && active_r && frame_position_r == slot_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_header_r      <= 1'b1;
      header_words_r   <= '0;
      header_low_r     <= '0;
      error_r          <= 1'b0;
      scan_r           <= 1'b0;
      active_r         <= 1'b0;
      slot_word_r      <= '0;
      frame_last_r     <= '0;
      frame_position_r <= '0;
      frames_left_r    <= '0;
      words_left_r     <= '0;
      frame_shifted_r  <= 1'b0;
    end else if (take && in_header_r && !header_end) begin
      header_words_r <= header_words_r + 1'b1;
      header_low_r   <= ACC_W'({i_sn_data, header_low_r} >> BUS_WIDTH);
    end else if (header_end) begin
      header_words_r   <= '0;
      header_low_r     <= ACC_W'({i_sn_data, header_low_r} >> BUS_WIDTH);
      frame_position_r <= '0;
      frame_shifted_r  <= 1'b0;
      if (header_bad) begin
        error_r <= 1'b1;
      end else if (header.ptype == PKT_SCAN) begin
        in_header_r   <= header.count == '0;
        scan_r        <= 1'b1;
        active_r      <= u_dut.enable_r && u_dut.slot_r.word < u_dut.frame_words_r;
        slot_word_r   <= u_dut.slot_r.word;
        frame_last_r  <= u_dut.frame_words_r - 1'b1;
        frames_left_r <= header.count;
      end else if (header.ptype inside {PKT_WRITE, PKT_READ}) begin
        in_header_r  <= 1'b0;
        scan_r       <= 1'b0;
        words_left_r <= (left_t'(header.count) + 1'b1) * left_t'(HW);
      end else begin
        in_header_r  <= header.count == '0;
        scan_r       <= 1'b0;
        words_left_r <= left_t'(header.count);
      end
    end else if (scan_word) begin
      if (frame_end) begin
        frame_position_r <= '0;
        frame_shifted_r  <= 1'b0;
        frames_left_r    <= frames_left_r - 1'b1;
        in_header_r      <= frames_left_r == count_t'(1);
      end else begin
        frame_position_r <= frame_position_r + 1'b1;
        frame_shifted_r  <= frame_shifted_r || shift;
      end
    end else if (take && !in_header_r) begin
      words_left_r <= words_left_r - 1'b1;
      in_header_r  <= words_left_r == left_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Shifts
  // ---------------------------------------------------------------------------
  shift_only_in_scan :
  assert property (@(posedge i_clk) !check || !shift || scan_word);

  shift_on_slot_word :
  assert property (@(posedge i_clk) !check || shift == expect_shift);

  one_shift_per_frame :
  assert property (@(posedge i_clk)
    !check || !frame_end || (32'(frame_shifted_r) + 32'(shift) == 32'(active_r)));

  no_second_shift :
  assert property (@(posedge i_clk) !check || !(shift && frame_shifted_r));

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // The reference framer and the node's parser walk the same positions
  logic  in_scan;
  logic  in_other;
  left_t other_left;

  assign in_scan = !error_r && !in_header_r && scan_r;
  assign in_other = !error_r && !in_header_r && !scan_r;
  assign other_left =
      left_t'(u_dut.u_parser.units_left_r) * (left_t'(u_dut.u_parser.unit_end_r) + 1'b1) +
      left_t'(u_dut.u_parser.unit_end_r) - left_t'(u_dut.u_parser.position_r) + 1'b1;

  error_follows :
  assert property (@(posedge i_clk) !check || error_r == u_dut.u_parser.error_r);

  header_follows :
  assert property (@(posedge i_clk)
    !check || error_r || (
      in_header_r == u_dut.u_parser.in_header_r &&
      (in_header_r || header_words_r == '0) &&
      header_low_r == u_dut.u_parser.gen_header_shift.shift_r &&
      (!in_header_r || (
        header_words_r == u_dut.u_parser.position_r &&
        u_dut.u_parser.unit_end_r == HW_LAST &&
        !u_dut.u_parser.unit_last_r == (header_words_r != HW_LAST) &&
        !u_dut.slot_next_r))));

  scan_follows :
  assert property (@(posedge i_clk)
    !check || !in_scan || (
      u_dut.u_parser.position_r == frame_position_r &&
      u_dut.u_parser.unit_end_r == frame_last_r &&
      u_dut.u_parser.unit_last_r == (frame_position_r == frame_last_r) &&
      frame_position_r <= frame_last_r &&
      frames_left_r != '0 &&
      u_dut.u_parser.units_left_r == frames_left_r - 1'b1 &&
      u_dut.u_parser.last_r == (frame_position_r == frame_last_r && frames_left_r == count_t'(1)) &&
      !u_dut.u_parser.subword_r &&
      !u_dut.u_parser.addr_word_r &&
      u_dut.frame_words_r == frame_last_r + 1'b1 &&
      u_dut.slot_r.word == slot_word_r &&
      u_dut.scan_active_r == active_r &&
      (!active_r || slot_word_r <= frame_last_r) &&
      u_dut.slot_next_r == (active_r && frame_position_r == slot_word_r) &&
      frame_shifted_r == (active_r && frame_position_r > slot_word_r)));

  other_follows :
  assert property (@(posedge i_clk)
    !check || !in_other || (
      !u_dut.scan_active_r &&
      !u_dut.slot_next_r &&
      words_left_r != '0 &&
      words_left_r == other_left &&
      u_dut.u_parser.position_r <= u_dut.u_parser.unit_end_r &&
      u_dut.u_parser.unit_last_r == (u_dut.u_parser.position_r == u_dut.u_parser.unit_end_r) &&
      u_dut.u_parser.last_r == (u_dut.u_parser.unit_last_r && u_dut.u_parser.units_left_r == '0) &&
      (u_dut.u_parser.unit_end_r == '0 || u_dut.u_parser.unit_end_r == HW_LAST)));

  frame_words_held :
  assert property (@(posedge i_clk) !check || u_dut.frame_words_r != '0);

endmodule
