// =============================================================================
// zmb_op_queue_formal.sv: op queue order and occupancy proofs
// =============================================================================

module zmb_op_queue_formal
  import zmb_pkg::*;
#(
    parameter int DEPTH = 3
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_flush,
    input logic      i_push_valid,
    input queue_op_t i_push_op,
    input logic      i_pop_ready,
    input logic      i_track
);

  localparam int POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;

  logic      push_ready;
  logic      pop_valid;
  queue_op_t pop_op;

  zmb_op_queue #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_push_valid),
      .i_push_op   (i_push_op),
      .o_push_ready(push_ready),
      .o_pop_valid (pop_valid),
      .o_pop_op    (pop_op),
      .i_pop_ready (i_pop_ready)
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
  // Reference occupancy and one tracked entry
  // ---------------------------------------------------------------------------
  // An entry picked by i_track is followed from push to pop. Entries pushed
  // ahead of it are counted down as they leave, so it must be the head when
  // the count reaches zero, with the data it was pushed with.
  logic      push;
  logic      pop;
  count_t    model_count_r;
  logic      tracking_r;
  queue_op_t tracked_op_r;
  count_t    ahead_r;

  assign push = i_push_valid && push_ready && !i_flush;
  assign pop  = pop_valid && i_pop_ready && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      model_count_r <= '0;
      tracking_r    <= 1'b0;
    end else begin
      model_count_r <= model_count_r + count_t'(push) - count_t'(pop);
      if (tracking_r && pop) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end else if (!tracking_r && push && i_track) begin
        tracking_r   <= 1'b1;
        tracked_op_r <= i_push_op;
        ahead_r      <= model_count_r - count_t'(pop);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue properties
  // ---------------------------------------------------------------------------
  // Ready only below the depth, so no push is taken when full and none refused
  // below it. Valid only with an entry held, so nothing is popped twice.
  ready_below_depth :
  assert property (@(posedge i_clk) !check || push_ready == (model_count_r != count_t'(DEPTH)));

  valid_when_filled :
  assert property (@(posedge i_clk) !check || pop_valid == (model_count_r != '0));

  tracked_entry_in_order :
  assert property (@(posedge i_clk)
    !check || !tracking_r || ahead_r != '0 || (pop_valid && pop_op == tracked_op_r));

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  logic [POINTER_W-1:0] tracked_slot;

  assign tracked_slot = POINTER_W'((32'(u_dut.read_pointer_r) + 32'(ahead_r)) % DEPTH);

  count_matches :
  assert property (@(posedge i_clk) !check || u_dut.count_r == model_count_r);

  pointers_match_count :
  assert property (@(posedge i_clk)
    !check || 32'(u_dut.write_pointer_r) ==
      (32'(u_dut.read_pointer_r) + 32'(u_dut.count_r)) % DEPTH);

  pointers_in_range :
  assert property (@(posedge i_clk)
    !check || (32'(u_dut.write_pointer_r) < DEPTH && 32'(u_dut.read_pointer_r) < DEPTH));

  tracked_entry_held :
  assert property (@(posedge i_clk)
    !check || !tracking_r ||
      (ahead_r < model_count_r && u_dut.entries_r[tracked_slot] == tracked_op_r));

endmodule
