// =============================================================================
// tb_func_arbiter_pkg.sv: shared testbench types for the arbiter
// =============================================================================

package tb_func_arbiter_pkg;
  import zmb_pkg::*;

  // ---------------------------------------------------------------------------
  // Test channel stub modes
  // ---------------------------------------------------------------------------
  localparam int MODE_IDLE = 0;
  localparam int MODE_READ = 1;
  localparam int MODE_PROGRAM = 2;
  localparam int MODE_ERASE = 3;
  localparam int MODE_PARKED = 4;
  localparam int MODE_MIXED = 5;
  localparam int MODE_COUNT = 6;

  // ---------------------------------------------------------------------------
  // Stub activity seen at an address phase
  // ---------------------------------------------------------------------------
  localparam int ACT_YIELDED = 0;
  localparam int ACT_OWNED = 1;
  localparam int ACT_READ = 2;
  localparam int ACT_PROGRAM = 3;
  localparam int ACT_ERASE = 4;
  localparam int ACT_SPLIT = 5;
  localparam int ACT_PARKED = 6;
  localparam int ACT_COUNT = 7;

  function automatic string activity_name(int activity);
    case (activity)
      ACT_YIELDED: return "yielded, idle";
      ACT_OWNED:   return "owned, between ops";
      ACT_READ:    return "test read";
      ACT_PROGRAM: return "program pulse";
      ACT_ERASE:   return "erase pulse";
      ACT_SPLIT:   return "program pulse split";
      ACT_PARKED:  return "erase suspended";
      default:     return "unknown";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Macro content
  // ---------------------------------------------------------------------------
  // Every (macro, address, margin) reads a different word, so a read of the
  // wrong macro, address or reference shows up as a data mismatch.
  function automatic data_t word_content(int macro, addr_t addr, margin_e margin);
    logic [31:0] low;
    logic [31:0] high;
    low  = (32'(addr) + 32'd1) * 32'h9E37_79B9 ^ 32'(macro) * 32'h85EB_CA6B
         ^ 32'(margin) * 32'hC2B2_AE35;
    high = {low[15:0], low[31:16]} ^ {15'd0, addr} ^ 32'h5A5A_0F0F;
    return {low[7:0] ^ 8'(macro * 16 + 32'(margin)), high, low};
  endfunction

endpackage
