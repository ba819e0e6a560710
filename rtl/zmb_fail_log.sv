// =============================================================================
// zmb_fail_log.sv: fail record FIFO with overflow counter
// =============================================================================

module zmb_fail_log
  import zmb_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_push,
    input  fail_record_t                   i_record,
    input  logic                           i_pop,
    input  logic                           i_clear,
    output fail_record_t                   o_head,
    output logic         [LOG_COUNT_W-1:0] o_count,
    output logic         [ OVERFLOW_W-1:0] o_overflow,
    output logic                           o_saturated
);

  // One slot more than the depth is built, so the slot under the write
  // pointer is always free and a push is written before the pop and clear
  // decisions, which arrive late from the register port, are known. The
  // record of a push that is only counted lands in the free slot unused.
  // verilog_format: off
  localparam int                     SLOTS        = LOG_DEPTH + 1;
  localparam int                     PTR_W        = $clog2(SLOTS);
  localparam logic [      PTR_W-1:0] SLOT_LAST    = PTR_W'(SLOTS - 1);
  localparam logic [LOG_COUNT_W-1:0] COUNT_FULL   = LOG_COUNT_W'(LOG_DEPTH);
  localparam logic [ OVERFLOW_W-1:0] OVERFLOW_MAX = '1;
  // verilog_format: on

  function automatic logic [PTR_W-1:0] next_slot(logic [PTR_W-1:0] slot);
    return (slot == SLOT_LAST) ? '0 : slot + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  fail_record_t                   entry_r        [SLOTS];
  logic         [      PTR_W-1:0] read_ptr_r;
  logic         [      PTR_W-1:0] read_ptr_nxt;
  logic         [      PTR_W-1:0] write_ptr_r;
  logic         [      PTR_W-1:0] write_ptr_nxt;
  logic         [      PTR_W-1:0] write_slot;
  logic         [LOG_COUNT_W-1:0] count_r;
  logic         [LOG_COUNT_W-1:0] count_nxt;
  logic         [ OVERFLOW_W-1:0] overflow_r;
  logic         [ OVERFLOW_W-1:0] overflow_nxt;
  logic         [ OVERFLOW_W-1:0] overflow_inc;
  logic                           saturated_r;
  logic                           saturated_nxt;

  logic                           pop_taken;
  logic                           full_after_pop;
  logic                           store;
  logic                           count_up;
  logic                           saturate;

  // ---------------------------------------------------------------------------
  // Meeting of clear, pop and push
  // ---------------------------------------------------------------------------
  // A clear is applied before a pop of the same cycle, which then finds the
  // log empty, and the push is applied last. The saturated flag is set by a
  // fail that finds the counter at its maximum, so it means a fail was lost.
  always_comb begin
    pop_taken      = i_pop && !i_clear && (count_r != '0);
    full_after_pop = !i_clear && (count_r == COUNT_FULL) && !pop_taken;
    store          = i_push && !full_after_pop;
    count_up       = i_push && full_after_pop && (overflow_r != OVERFLOW_MAX);
    saturate       = i_push && full_after_pop && (overflow_r == OVERFLOW_MAX);
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  // The increment is written as toggles under a prefix AND of the flops, so
  // that synthesis cannot fold count_up in as the carry into an adder. The pop
  // and clear decisions arrive late from the register port and must only
  // steer the final mux, not ripple through the counter.
  logic [OVERFLOW_W-1:0] overflow_low_ones;

  assign overflow_low_ones[0] = 1'b1;

  for (genvar b = 1; b < OVERFLOW_W; b++) begin : g_low_ones
    assign overflow_low_ones[b] = &overflow_r[b-1:0];
  end

  assign overflow_inc = overflow_r ^ overflow_low_ones;

  // A clear empties the log by moving the read pointer to the write pointer
  assign write_slot   = write_ptr_r;

  always_comb begin
    if (i_clear) begin
      read_ptr_nxt  = write_ptr_r;
      count_nxt     = LOG_COUNT_W'(store);
      overflow_nxt  = '0;
      saturated_nxt = 1'b0;
    end else begin
      read_ptr_nxt  = pop_taken ? next_slot(read_ptr_r) : read_ptr_r;
      count_nxt     = count_r - LOG_COUNT_W'(pop_taken) + LOG_COUNT_W'(store);
      overflow_nxt  = count_up ? overflow_inc : overflow_r;
      saturated_nxt = saturated_r || saturate;
    end
    write_ptr_nxt = store ? next_slot(write_ptr_r) : write_ptr_r;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r  <= '0;
      write_ptr_r <= '0;
      count_r     <= '0;
      overflow_r  <= '0;
      saturated_r <= 1'b0;
    end else begin
      read_ptr_r  <= read_ptr_nxt;
      write_ptr_r <= write_ptr_nxt;
      count_r     <= count_nxt;
      overflow_r  <= overflow_nxt;
      saturated_r <= saturated_nxt;
    end
  end

  // No reset on the entries, because a slot is read only after a write
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_slot] <= i_record;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The head is an AND-OR of the slots, because the pointer range is not a
  // power of two
  fail_record_t head;

  always_comb begin
    head = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      head |= (read_ptr_r == PTR_W'(slot)) ? entry_r[slot] : '0;
    end
  end

  assign o_head      = head;
  assign o_count     = count_r;
  assign o_overflow  = overflow_r;
  assign o_saturated = saturated_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_FULL)
  else $error("fail log count above depth");

  logic [PTR_W:0] check_distance;

  assign check_distance = (write_ptr_r >= read_ptr_r) ?
      (PTR_W + 1)'(write_ptr_r - read_ptr_r) :
      (PTR_W + 1)'(SLOTS) + write_ptr_r - read_ptr_r;

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_distance == (PTR_W + 1)'(count_r))
  else $error("fail log pointers and count disagree");

  a_pointers_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_ptr_r <= SLOT_LAST && write_ptr_r <= SLOT_LAST)
  else $error("fail log pointer past the last slot");

  a_overflow_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> overflow_r >= $past(
      overflow_r
  ))
  else $error("overflow counter decreased without a clear");

  a_saturated_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) saturated_r && !i_clear |=> saturated_r)
  else $error("saturated flag dropped without a clear");

  a_saturated_at_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    saturated_r |-> overflow_r == OVERFLOW_MAX)
  else $error("saturated below the counter maximum");

  a_single_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({store, count_up, saturate}))
  else $error("push taken more than once");

  a_push_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> store || count_up || saturate)
  else $error("push neither stored nor counted");

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |=> count_r == LOG_COUNT_W'($past(i_push)) && overflow_r == '0 && !saturated_r)
  else $error("clear left entries or overflow behind");

  a_overflow_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_clear && !count_up |=> overflow_r == $past(overflow_r))
  else $error("overflow counter moved without a fail on a full log");

  a_store_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    store |=> entry_r[$past(write_slot)] == $past(i_record))
  else $error("stored record not at the tail");

endmodule
