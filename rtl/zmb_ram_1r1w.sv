// =============================================================================
// zmb_ram_1r1w.sv: one-read one-write RAM built from flops
// =============================================================================

module zmb_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_write_addr,
    input  logic [        WIDTH-1:0] i_write_data,
    input  logic                     i_read,
    input  logic [$clog2(DEPTH)-1:0] i_read_addr,
    output logic [        WIDTH-1:0] o_read_data
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // No reset, like the SRAM this stands in for. The program loads every word
  // it fetches before START.
  logic [WIDTH-1:0] memory_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      memory_r[i_write_addr] <= i_write_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Registered read
  // ---------------------------------------------------------------------------
  // Reads the array before this edge's write, so a read and a write of one
  // address in one cycle return the old word
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      o_read_data <= memory_r[i_read_addr];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  write_address_in_range :
  assert property (@(posedge i_clk) i_write |-> 32'(i_write_addr) < DEPTH)
  else $error("RAM write past the last word");

  read_address_in_range :
  assert property (@(posedge i_clk) i_read |-> 32'(i_read_addr) < DEPTH)
  else $error("RAM read past the last word");

endmodule
