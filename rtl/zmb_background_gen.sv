// =============================================================================
// zmb_background_gen.sv: data background patterns with inversion
// =============================================================================

module zmb_background_gen #(
    parameter int WIDTH = 72
) (
    input  logic [      3:0] i_index,
    input  logic             i_invert,
    output logic [WIDTH-1:0] o_pattern,
    output logic             o_index_valid
);

  // ---------------------------------------------------------------------------
  // Pattern table
  // ---------------------------------------------------------------------------
  localparam int PATTERN_COUNT = $clog2(WIDTH) + 1;
  localparam int TABLE_SIZE = 16;

  typedef logic [TABLE_SIZE-1:0][WIDTH-1:0] pattern_table_t;

  // Entries at and above PATTERN_COUNT stay zero, so an index out of range
  // gives the all-zero word (or all ones when inverted).
  /* verilator coverage_off */  // Runs at elaboration only, for the pattern table parameter
  function automatic pattern_table_t build_patterns();
    pattern_table_t patterns;
    patterns = '0;
    for (int index = 1; index < PATTERN_COUNT; index++) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        patterns[index][bit_index] = 1'((bit_index >> (index - 1)) & 1);
      end
    end
    return patterns;
  endfunction
  /* verilator coverage_on */

  localparam pattern_table_t PATTERNS = build_patterns();

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  assign o_index_valid = 32'(i_index) < PATTERN_COUNT;
  assign o_pattern     = PATTERNS[i_index] ^ {WIDTH{i_invert}};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 1 || PATTERN_COUNT > TABLE_SIZE) begin : gen_width_check
    $error("zmb_background_gen: WIDTH must be 1 to 32768");
  end

endmodule
