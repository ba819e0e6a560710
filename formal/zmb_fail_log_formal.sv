// =============================================================================
// zmb_fail_log_formal.sv: fail log accounting and order proofs
// =============================================================================

module zmb_fail_log_formal
  import zmb_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_push,
    input fail_record_t i_record,
    input logic         i_pop,
    input logic         i_clear,
    input logic         i_track
);

  localparam int SLOTS = LOG_DEPTH + 1;
  localparam int PTR_W = $clog2(SLOTS);
  localparam int TALLY_W = OVERFLOW_W + 1;

  localparam logic [LOG_COUNT_W-1:0] COUNT_FULL = LOG_COUNT_W'(LOG_DEPTH);
  localparam logic [OVERFLOW_W-1:0] OVERFLOW_MAX = '1;

  typedef logic [LOG_COUNT_W-1:0] count_t;
  typedef logic [TALLY_W-1:0] tally_t;

  fail_record_t                  head;
  count_t                        count;
  logic         [OVERFLOW_W-1:0] overflow;
  logic                          saturated;

  zmb_fail_log u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_record   (i_record),
      .i_pop      (i_pop),
      .i_clear    (i_clear),
      .o_head     (head),
      .o_count    (count),
      .o_overflow (overflow),
      .o_saturated(saturated)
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
  // Port-level reference
  // ---------------------------------------------------------------------------
  // Every push since the last clear is either still in the log, popped, or
  // counted as overflow, until the counter saturates.
  logic                    pop_taken;
  logic                    store;
  tally_t                  unpopped_r;
  logic                    past_reset_r;
  logic                    past_clear_r;
  logic                    past_push_r;
  logic                    past_store_r;
  logic                    past_full_r;
  count_t                  past_count_r;
  logic   [OVERFLOW_W-1:0] past_overflow_r;

  assign pop_taken = i_pop && !i_clear && count != '0;
  assign store = i_push && (i_clear || count != COUNT_FULL || pop_taken);

  always_ff @(posedge i_clk) begin
    past_reset_r    <= !i_rst_n;
    past_clear_r    <= i_clear;
    past_push_r     <= i_push;
    past_store_r    <= store;
    past_full_r     <= count == COUNT_FULL && !pop_taken;
    past_count_r    <= count;
    past_overflow_r <= overflow;
    if (!i_rst_n) begin
      unpopped_r <= '0;
    end else if (i_clear) begin
      unpopped_r <= tally_t'(i_push);
    end else begin
      unpopped_r <= unpopped_r + tally_t'(i_push) - tally_t'(pop_taken);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked record
  // ---------------------------------------------------------------------------
  logic         tracking_r;
  fail_record_t tracked_record_r;
  count_t       ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tracking_r <= 1'b0;
    end else if (tracking_r && pop_taken) begin
      if (ahead_r == '0) begin
        tracking_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end else if (!tracking_r && store && i_track) begin
      tracking_r       <= 1'b1;
      tracked_record_r <= i_record;
      ahead_r          <= count - count_t'(pop_taken);
    end
  end

  // ---------------------------------------------------------------------------
  // Accounting
  // ---------------------------------------------------------------------------
  pushes_accounted_once :
  assert property (@(posedge i_clk)
    !check || saturated || unpopped_r == tally_t'(count) + tally_t'(overflow));

  count_within_depth :
  assert property (@(posedge i_clk) !check || count <= COUNT_FULL);

  saturated_at_counter_max :
  assert property (@(posedge i_clk) !check || !saturated || overflow == OVERFLOW_MAX);

  overflow_only_when_full :
  assert property (@(posedge i_clk)
    !check || past_reset_r || past_clear_r ||
      overflow == past_overflow_r ||
      (overflow == past_overflow_r + 1'b1 && past_push_r && past_full_r));

  // ---------------------------------------------------------------------------
  // Clear rules
  // ---------------------------------------------------------------------------
  clear_empties_log :
  assert property (@(posedge i_clk)
    !check || past_reset_r || !past_clear_r ||
      (count == count_t'(past_push_r) && overflow == '0 && !saturated));

  store_only_below_depth :
  assert property (@(posedge i_clk)
    !check || past_reset_r || past_clear_r || !past_store_r || past_count_r != COUNT_FULL ||
      count == COUNT_FULL);

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  tracked_record_in_order :
  assert property (@(posedge i_clk)
    !check || !tracking_r || ahead_r != '0 || (count != '0 && head == tracked_record_r));

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // The log has one slot more than its depth, and the pointers wrap at it
  logic [  PTR_W:0] tracked_sum;
  logic [PTR_W-1:0] tracked_slot;
  logic [  PTR_W:0] pointer_distance;

  assign tracked_sum = (PTR_W + 1)'(u_dut.read_ptr_r) + (PTR_W + 1)'(ahead_r);
  assign tracked_slot = PTR_W'((tracked_sum >= (PTR_W + 1)'(SLOTS)) ?
                               tracked_sum - (PTR_W + 1)'(SLOTS) : tracked_sum);
  assign pointer_distance = (u_dut.write_ptr_r >= u_dut.read_ptr_r) ?
      (PTR_W + 1)'(u_dut.write_ptr_r - u_dut.read_ptr_r) :
      (PTR_W + 1)'(SLOTS) + u_dut.write_ptr_r - u_dut.read_ptr_r;

  pointers_match_count :
  assert property (@(posedge i_clk) !check || pointer_distance == (PTR_W + 1)'(count));

  pointers_in_range :
  assert property (@(posedge i_clk)
    !check || (u_dut.read_ptr_r < PTR_W'(SLOTS) && u_dut.write_ptr_r < PTR_W'(SLOTS)));

  tracked_record_held :
  assert property (@(posedge i_clk)
    !check || !tracking_r ||
      (ahead_r < count && u_dut.entry_r[tracked_slot] == tracked_record_r));

endmodule
