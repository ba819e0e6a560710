// =============================================================================
// zmb_core_model.sv: core with scan chains, capture and update registers
// =============================================================================

module zmb_core_model #(
    parameter int                          MAX_CHAINS = 4,
    parameter int                          MAX_LENGTH = 64,
    parameter logic [MAX_CHAINS-1:0][15:0] LENGTHS    = '0
) (
    input  logic                                  i_clk,
    input  logic                                  i_scan_enable,
    input  logic                                  i_shift,
    input  logic                                  i_capture,
    input  logic                                  i_update,
    input  logic [MAX_CHAINS-1:0]                 i_scan_in,
    output logic [MAX_CHAINS-1:0]                 o_scan_out,
    input  logic                                  i_load,
    input  logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] i_load_value,
    output logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] o_chains,
    output logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] o_updates,
    output int                                    o_violations
);

  // ---------------------------------------------------------------------------
  // Chain lengths
  // ---------------------------------------------------------------------------
  function automatic int length_of(int chain);
    int length;
    length = int'(LENGTHS[chain]);
    if (length < 1) length = 1;
    if (length > MAX_LENGTH) length = MAX_LENGTH;
    return length;
  endfunction

  // ---------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------
  // Bit 0 of a chain is its tail and bit length - 1 its head. Capture gives each
  // flop its own value XOR the flop nearer the head XOR its update register,
  // inverted, so that an all-zero chain changes as well.
  logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] chains;
  logic [MAX_CHAINS-1:0][MAX_LENGTH-1:0] updates;
  int                                    violations = 0;

  always @(posedge i_clk) begin
    if (i_load) begin
      for (int c = 0; c < MAX_CHAINS; c++) begin
        chains[c]  <= i_load_value[c] & ((MAX_LENGTH'(1) << length_of(c)) - 1'b1);
        updates[c] <= '0;
      end
    end else begin
      for (int c = 0; c < MAX_CHAINS; c++) begin
        automatic int length = length_of(c);
        if (i_shift) begin
          for (int j = 0; j < MAX_LENGTH; j++) begin
            if (j == length - 1) chains[c][j] <= i_scan_in[c];
            else if (j < length - 1) chains[c][j] <= chains[c][j+1];
          end
        end else if (i_capture && !i_scan_enable) begin
          for (int j = 0; j < length; j++) begin
            chains[c][j] <= ~(chains[c][j] ^ chains[c][(j+1)%length] ^ updates[c][j]);
          end
        end
        if (i_update) updates[c] <= chains[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control checks
  // ---------------------------------------------------------------------------
  // A capture with scan enable high would load the chains from functional logic
  // in mid-shift, and a shift with scan enable low would shift functional paths.
  always @(posedge i_clk) begin
    if (i_capture && i_scan_enable) begin
      violations++;
      $display("ERROR at %0t: %m capture with scan enable high", $time);
    end
    if (i_shift && !i_scan_enable) begin
      violations++;
      $display("ERROR at %0t: %m shift with scan enable low", $time);
    end
    if (i_shift && i_capture) begin
      violations++;
      $display("ERROR at %0t: %m shift and capture in one cycle", $time);
    end
  end

  always_comb begin
    for (int c = 0; c < MAX_CHAINS; c++) o_scan_out[c] = chains[c][0];
  end

  assign o_chains     = chains;
  assign o_updates    = updates;
  assign o_violations = violations;

endmodule
