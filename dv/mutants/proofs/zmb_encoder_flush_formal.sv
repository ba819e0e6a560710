// =============================================================================
// zmb_encoder_flush_formal.sv: repair encoder flush only after a run token
// =============================================================================

module zmb_encoder_flush_formal
  import zmb_repair_pkg::*;
#(
    parameter int CHAIN_BITS = 864
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_start,
    input logic              i_bit_valid,
    input logic              i_bit,
    input logic              i_token_ready,
    input logic              i_session,
    input logic       [31:0] i_header,
    input fuse_addr_t        i_base,
    input logic              i_seg_ready
);

  logic                     bit_ready;
  logic                     token_valid;
  logic       [TOKEN_W-1:0] token;
  logic                     done;
  logic                     seg_valid;
  logic       [       31:0] seg_bits;
  logic       [        5:0] seg_len;
  fuse_addr_t               seg_addr;
  logic                     session_done;

  zmb_repair_encoder #(
      .CHAIN_BITS(CHAIN_BITS)
  ) u_encoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_bit_valid   (i_bit_valid),
      .i_bit         (i_bit),
      .o_bit_ready   (bit_ready),
      .o_token_valid (token_valid),
      .o_token       (token),
      .i_token_ready (i_token_ready),
      .o_done        (done),
      .i_session     (i_session),
      .i_header      (i_header),
      .i_base        (i_base),
      .o_seg_valid   (seg_valid),
      .o_seg_bits    (seg_bits),
      .o_seg_len     (seg_len),
      .o_seg_addr    (seg_addr),
      .i_seg_ready   (i_seg_ready),
      .o_session_done(session_done)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign check = started_r && i_rst_n;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ---------------------------------------------------------------------------
  // State of the run and literal counters
  // ---------------------------------------------------------------------------
  localparam int POS_W = $clog2(CHAIN_BITS + 1);

  logic end_of_image;

  assign end_of_image = u_encoder.position_r == POS_W'(CHAIN_BITS);

  assert property (@(posedge i_clk) !check || u_encoder.position_r <= POS_W'(CHAIN_BITS));
  assert property (@(posedge i_clk) !check || !(u_encoder.zeros_r != '0 && u_encoder.lit_fill_r != '0));

  // The last image bit closes every run
  assert property (@(posedge i_clk) !check || !end_of_image || u_encoder.zeros_r == '0);

  // A literal left over at the end waits behind the run token before it
  assert property (@(posedge i_clk) !check || !end_of_image || u_encoder.lit_fill_r == '0 ||
                   u_encoder.out_valid_r);

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  // The flush finds the output valid (S14 holds it instead of setting it) and
  // never finds a run (S19 keeps the zero count of a run)
  assert property (@(posedge i_clk) !check || !u_encoder.flush || u_encoder.out_valid_r);
  assert property (@(posedge i_clk) !check || !u_encoder.flush || u_encoder.zeros_r == '0);

endmodule
