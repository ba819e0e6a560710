// =============================================================================
// zmb_pulse_timer.sv: pulse width counter with tick prescaler
// =============================================================================

module zmb_pulse_timer
  import zmb_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_load,
    input  width_t i_width,
    input  width_t i_prescale,
    input  logic   i_count,
    output logic   o_last
);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  width_t ticks_left_r;
  width_t ticks_left_nxt;
  width_t cycles_left_r;
  width_t cycles_left_nxt;
  width_t prescale_r;
  width_t prescale_nxt;

  // A width of 0 runs as 1 tick
  always_comb begin
    ticks_left_nxt  = ticks_left_r;
    cycles_left_nxt = cycles_left_r;
    prescale_nxt    = prescale_r;

    if (i_load) begin
      ticks_left_nxt  = (i_width == '0) ? '0 : i_width - 1'b1;
      cycles_left_nxt = i_prescale;
      prescale_nxt    = i_prescale;
    end else if (i_count && !o_last) begin
      if (cycles_left_r == '0) begin
        cycles_left_nxt = prescale_r;
        ticks_left_nxt  = ticks_left_r - 1'b1;
      end else begin
        cycles_left_nxt = cycles_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ticks_left_r  <= '0;
      cycles_left_r <= '0;
      prescale_r    <= '0;
    end else begin
      ticks_left_r  <= ticks_left_nxt;
      cycles_left_r <= cycles_left_nxt;
      prescale_r    <= prescale_nxt;
    end
  end

  assign o_last = (ticks_left_r == '0) && (cycles_left_r == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_load_not_counting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_count);

  a_frozen_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_load && !i_count |=> $stable(
      ticks_left_r
  ) && $stable(
      cycles_left_r
  ));

  a_cycles_within_prescale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycles_left_r <= prescale_r);

endmodule
