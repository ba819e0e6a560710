// =============================================================================
// tb_sn_if.sv: tester pins of the scan network
// =============================================================================

interface tb_sn_if (
    input logic clk
);
  logic        rst_n;
  logic        sn_rst_n;
  logic        valid;
  logic [31:0] data;
  logic        out_valid;
  logic [31:0] out_data;
  logic        error;
  logic        repair_valid;
  logic        repair_error;
endinterface
