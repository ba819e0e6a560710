// =============================================================================
// zmb_op_queue.sv: op FIFO between decoder and sequencer
// =============================================================================

module zmb_op_queue
  import zmb_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_push_valid,
    input  queue_op_t i_push_op,
    output logic      o_push_ready,
    output logic      o_pop_valid,
    output queue_op_t o_pop_op,
    input  logic      i_pop_ready
);

  localparam int POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [POINTER_W-1:0] pointer_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam pointer_t LAST_SLOT = pointer_t'(DEPTH - 1);
  localparam count_t FULL_COUNT = count_t'(DEPTH);

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  pointer_t write_pointer_r;
  pointer_t read_pointer_r;
  count_t   count_r;
  pointer_t write_pointer_nxt;
  pointer_t read_pointer_nxt;
  count_t   count_nxt;
  logic     push;
  logic     pop;

  // A flush drops a push offered in the same cycle
  assign push = i_push_valid && o_push_ready && !i_flush;
  assign pop  = o_pop_valid && i_pop_ready && !i_flush;

  function automatic pointer_t increment(pointer_t pointer);
    return (pointer == LAST_SLOT) ? '0 : pointer + 1'b1;
  endfunction

  always_comb begin
    write_pointer_nxt = push ? increment(write_pointer_r) : write_pointer_r;
    read_pointer_nxt  = pop ? increment(read_pointer_r) : read_pointer_r;
    count_nxt         = count_r + count_t'(push) - count_t'(pop);

    if (i_flush) begin
      write_pointer_nxt = '0;
      read_pointer_nxt  = '0;
      count_nxt         = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r  <= '0;
      count_r         <= '0;
    end else begin
      write_pointer_r <= write_pointer_nxt;
      read_pointer_r  <= read_pointer_nxt;
      count_r         <= count_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  queue_op_t entries_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (push) begin
      entries_r[write_pointer_r] <= i_push_op;
    end
  end

  assign o_push_ready = count_r != FULL_COUNT;
  assign o_pop_valid  = count_r != '0;
  assign o_pop_op     = entries_r[read_pointer_r];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (DEPTH < 2) begin : gen_depth_check
    $error("zmb_op_queue: DEPTH must be at least 2");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_push_ready)
  else $error("zmb_op_queue: push while full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0)
  else $error("zmb_op_queue: pop while empty");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
  else $error("zmb_op_queue: count past depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != '0 && count_r != FULL_COUNT |->
      write_pointer_r != read_pointer_r)
  else $error("zmb_op_queue: pointers disagree with the count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && !i_pop_ready && !i_flush |=> o_pop_valid && $stable(
      o_pop_op
  ))
  else $error("zmb_op_queue: head changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(write_pointer_r) == (32'(read_pointer_r) + 32'(count_r)) % DEPTH)
  else $error("zmb_op_queue: write pointer disagrees with the count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |=> entries_r[$past(write_pointer_r)] == $past(i_push_op))
  else $error("zmb_op_queue: pushed entry not stored at the tail");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |=> read_pointer_r == increment($past(read_pointer_r)))
  else $error("zmb_op_queue: pop did not advance the head by one");

endmodule
