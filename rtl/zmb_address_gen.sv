// =============================================================================
// zmb_address_gen.sv: sector-bounded March address walk
// =============================================================================

module zmb_address_gen
  import zmb_pkg::*;
#(
    parameter int SECTOR_BITS = 6,
    parameter int ROW_BITS    = 7,
    parameter int COL_BITS    = 4
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_load,
    input  logic        [5:0] i_first_sector,
    input  logic        [6:0] i_sector_count,
    input  logic              i_down,
    input  count_mode_e       i_count_mode,
    input  logic              i_column_fast,
    input  logic              i_sector_step,
    input  logic              i_advance,
    output addr_t             o_addr,
    output logic              o_valid,
    output logic              o_last
);

  // ---------------------------------------------------------------------------
  // Geometry and LFSR taps
  // ---------------------------------------------------------------------------
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int MACRO_ADDR_BITS = SECTOR_BITS + OFFSET_BITS;

  typedef logic [SECTOR_BITS-1:0] sector_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;

  // Bit t-1 is set for every tap t of the n-bit register
  /* verilator coverage_off */  // Runs at elaboration only, for the tap parameter
  function automatic offset_t tap_mask(int bits);
    case (bits)
      2:       return offset_t'(11'b000_0000_0011);
      3:       return offset_t'(11'b000_0000_0110);
      4:       return offset_t'(11'b000_0000_1100);
      5:       return offset_t'(11'b000_0001_0100);
      6:       return offset_t'(11'b000_0011_0000);
      7:       return offset_t'(11'b000_0110_0000);
      8:       return offset_t'(11'b000_1011_1000);
      9:       return offset_t'(11'b001_0001_0000);
      10:      return offset_t'(11'b010_0100_0000);
      11:      return offset_t'(11'b101_0000_0000);
      default: return '0;
    endcase
  endfunction
  /* verilator coverage_on */

  localparam offset_t TAPS = tap_mask(OFFSET_BITS);
  localparam offset_t OFFSET_ONES = '1;
  localparam offset_t LFSR_FINAL = offset_t'(1) << (OFFSET_BITS - 1);

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  logic        valid_r;
  logic        down_r;
  count_mode_e count_mode_r;
  logic        column_fast_r;
  logic        sector_step_r;
  sector_t     sector_r;
  sector_t     last_sector_r;
  offset_t     counter_r;

  logic        valid_nxt;
  logic        down_nxt;
  count_mode_e count_mode_nxt;
  logic        column_fast_nxt;
  logic        sector_step_nxt;
  sector_t     sector_nxt;
  sector_t     last_sector_nxt;
  offset_t     counter_nxt;

  // ---------------------------------------------------------------------------
  // Offset sequence
  // ---------------------------------------------------------------------------
  // The counter holds the binary index for binary and Gray order and the
  // register itself for LFSR order. The up walk starts at 0 in every mode and
  // the down walk ends there.
  function automatic offset_t final_offset(count_mode_e mode);
    return (mode == COUNT_LFSR) ? LFSR_FINAL : OFFSET_ONES;
  endfunction

  function automatic offset_t lfsr_forward(offset_t state);
    logic feedback;
    feedback = ^(state & TAPS);
    feedback = feedback ^ (state[OFFSET_BITS-2:0] == '0);
    return {state[OFFSET_BITS-2:0], feedback};
  endfunction

  // The top tap is always n, so the bit shifted out is recovered from the
  // feedback bit and the remaining taps.
  function automatic offset_t lfsr_reverse(offset_t state);
    logic [OFFSET_BITS-2:0] low_bits;
    logic                   top_bit;
    low_bits = state[OFFSET_BITS-1:1];
    top_bit  = state[0] ^ (low_bits == '0) ^ (^(low_bits & TAPS[OFFSET_BITS-2:0]));
    return {top_bit, low_bits};
  endfunction

  offset_t counter_step;
  offset_t walk_start;
  offset_t walk_final;
  logic    offset_final;
  logic    sector_final;

  always_comb begin
    if (count_mode_r == COUNT_LFSR) begin
      counter_step = down_r ? lfsr_reverse(counter_r) : lfsr_forward(counter_r);
    end else begin
      counter_step = down_r ? counter_r - 1'b1 : counter_r + 1'b1;
    end
  end

  assign walk_start   = down_r ? final_offset(count_mode_r) : '0;
  assign walk_final   = down_r ? '0 : final_offset(count_mode_r);
  assign offset_final = sector_step_r || (counter_r == walk_final);
  assign sector_final = sector_r == last_sector_r;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  sector_t load_first;
  sector_t load_last;

  assign load_first = i_first_sector[SECTOR_BITS-1:0];
  assign load_last  = sector_t'(7'(i_first_sector) + i_sector_count - 7'd1);

  always_comb begin
    valid_nxt       = valid_r;
    down_nxt        = down_r;
    count_mode_nxt  = count_mode_r;
    column_fast_nxt = column_fast_r;
    sector_step_nxt = sector_step_r;
    sector_nxt      = sector_r;
    last_sector_nxt = last_sector_r;
    counter_nxt     = counter_r;

    if (i_load) begin
      valid_nxt       = 1'b1;
      down_nxt        = i_down;
      count_mode_nxt  = i_count_mode;
      column_fast_nxt = i_column_fast;
      sector_step_nxt = i_sector_step;
      sector_nxt      = i_down ? load_last : load_first;
      last_sector_nxt = i_down ? load_first : load_last;
      counter_nxt     = i_down ? final_offset(i_count_mode) : '0;
    end else if (i_advance && valid_r) begin
      if (offset_final && sector_final) begin
        valid_nxt = 1'b0;
      end else if (offset_final) begin
        sector_nxt  = down_r ? sector_r - 1'b1 : sector_r + 1'b1;
        counter_nxt = walk_start;
      end else begin
        counter_nxt = counter_step;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= 1'b0;
      down_r        <= 1'b0;
      count_mode_r  <= COUNT_BINARY;
      column_fast_r <= 1'b0;
      sector_step_r <= 1'b0;
      sector_r      <= '0;
      last_sector_r <= '0;
      counter_r     <= '0;
    end else begin
      valid_r       <= valid_nxt;
      down_r        <= down_nxt;
      count_mode_r  <= count_mode_nxt;
      column_fast_r <= column_fast_nxt;
      sector_step_r <= sector_step_nxt;
      sector_r      <= sector_nxt;
      last_sector_r <= last_sector_nxt;
      counter_r     <= counter_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Address mapping
  // ---------------------------------------------------------------------------
  offset_t offset;
  offset_t row_column;

  always_comb begin
    if (sector_step_r) begin
      offset = '0;
    end else if (count_mode_r == COUNT_GRAY) begin
      offset = counter_r ^ (counter_r >> 1);
    end else begin
      offset = counter_r;
    end
  end

  // Row-fast puts the low offset bits in the row field
  assign row_column = column_fast_r ? offset : {offset[ROW_BITS-1:0], offset[OFFSET_BITS-1:ROW_BITS]};

  assign o_addr = addr_t'({sector_r, row_column});
  assign o_valid = valid_r;
  assign o_last = valid_r && offset_final && sector_final;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (SECTOR_BITS < 1 || SECTOR_BITS > MAX_SECTOR_BITS || ROW_BITS < 1 || COL_BITS < 1 ||
      OFFSET_BITS > 11 || MACRO_ADDR_BITS > ADDR_W) begin : gen_geometry_check
    $error("zmb_address_gen: unsupported geometry");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance && !i_load |-> valid_r)
  else $error("zmb_address_gen: advance without a walk");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> i_sector_count != '0 && 32'(i_first_sector) + 32'(i_sector_count) <= (1 << SECTOR_BITS))
  else $error("zmb_address_gen: sector range outside the macro");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> (down_r ? sector_r >= last_sector_r : sector_r <= last_sector_r))
  else $error("zmb_address_gen: walk passed its last sector");

endmodule
