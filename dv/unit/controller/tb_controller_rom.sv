// =============================================================================
// tb_controller_rom.sv: loadable test ROM for the controller testbench
// =============================================================================

module tb_controller_rom (
    input  logic        i_clk,
    input  logic        i_read,
    input  logic [ 5:0] i_addr,
    output logic [31:0] o_data
);

  logic [31:0] words[64];

  task automatic load(input int addr, input logic [31:0] word);
    words[addr] = word;
  endtask

  task automatic clear();
    for (int i = 0; i < 64; i++) begin
      words[i] = '0;
    end
  endtask

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      o_data <= words[i_addr];
    end
  end

endmodule
