// =============================================================================
// tb_shared_cover.sv: reset cover points at the shared top ports
// =============================================================================

module tb_shared_cover #(
    parameter int N_MACROS = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [        11:0]       paddr,
    input logic [        31:0]       pwdata,
    input logic [        31:0]       prdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic                      hsel,
    input logic [        31:0]       haddr,
    input logic [         1:0]       htrans,
    input logic                      hwrite,
    input logic                      hready,
    input logic                      hreadyout,
    input logic                      hresp,
    input logic [N_MACROS-1:0][16:0] flash_addr,
    input logic [N_MACROS-1:0]       flash_read,
    input logic [N_MACROS-1:0][ 1:0] flash_margin,
    input logic [N_MACROS-1:0]       flash_prog,
    input logic [N_MACROS-1:0]       flash_erase,
    input logic [N_MACROS-1:0]       flash_erase_mass,
    input logic [N_MACROS-1:0]       flash_suspend,
    input logic [N_MACROS-1:0]       flash_busy
);

  // ---------------------------------------------------------------------------
  // Bus phases
  // ---------------------------------------------------------------------------
  logic ahb_address;
  logic ahb_data_r;

  assign ahb_address = rst_n && hsel && htrans[1] && hready;

  // A data phase follows every accepted address phase and lasts through its
  // wait states
  always_ff @(posedge clk) begin
    ahb_data_r <= ahb_address || (ahb_data_r && !hreadyout);
  end

  // ---------------------------------------------------------------------------
  // Reset against pulses, suspends and bus phases
  // ---------------------------------------------------------------------------
  cover_reset_in_pulse :
  cover property (@(posedge clk) (rst_n && |(flash_prog | (flash_erase & ~flash_suspend))) ##1 !rst_n);
  cover_reset_in_suspended_erase :
  cover property (@(posedge clk) (rst_n && |(flash_erase & flash_suspend)) ##1 !rst_n);
  cover_reset_in_ahb_data :
  cover property (@(posedge clk) rst_n ##1 (!rst_n && ahb_data_r));

  // ---------------------------------------------------------------------------
  // Access in the first cycle after reset
  // ---------------------------------------------------------------------------
  cover_apb_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && psel && !penable) ##1 (psel && penable && pready));
  cover_ahb_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 ahb_address);

endmodule
