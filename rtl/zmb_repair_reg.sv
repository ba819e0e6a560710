// =============================================================================
// zmb_repair_reg.sv: SRAM repair register with shift and update stages
// =============================================================================

module zmb_repair_reg #(
    parameter int BITS = 27
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_shift,
    input  logic            i_shift_in,
    output logic            o_shift_out,
    input  logic            i_capture,
    input  logic            i_update,
    input  logic            i_clear,
    output logic [BITS-1:0] o_repair
);

  // ---------------------------------------------------------------------------
  // Shift and update stages
  // ---------------------------------------------------------------------------
  logic [BITS-1:0] shift_r;
  logic [BITS-1:0] shift_nxt;
  logic [BITS-1:0] update_r;
  logic [BITS-1:0] update_nxt;

  // Clear wins over capture, and capture over shift
  always_comb begin
    shift_nxt = shift_r;
    if (i_clear) begin
      shift_nxt = '0;
    end else if (i_capture) begin
      shift_nxt = update_r;
    end else if (i_shift) begin
      shift_nxt = BITS'({i_shift_in, shift_r} >> 1);
    end
  end

  assign update_nxt = i_update ? shift_r : update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r  <= '0;
      update_r <= '0;
    end else begin
      shift_r  <= shift_nxt;
      update_r <= update_nxt;
    end
  end

  assign o_shift_out = shift_r[0];
  assign o_repair    = update_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> shift_r == '0);

  a_pins_only_on_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_update |=> $stable(update_r));

  a_update_takes_shift_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update |=> update_r == $past(shift_r));

endmodule
