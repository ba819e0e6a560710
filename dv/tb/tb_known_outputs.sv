// =============================================================================
// tb_known_outputs.sv: outputs of a top known outside reset
// =============================================================================

module tb_known_outputs #(
    parameter int N_MACROS = 4,
    parameter bit SHARED   = 1'b1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      apb_access,
    input logic                      apb_read,
    input logic [        31:0]       prdata,
    input logic [         2:0]       apb_lines,
    input logic                      hreadyout,
    input logic                      hresp,
    input logic [N_MACROS-1:0][16:0] flash_addr,
    input logic [N_MACROS-1:0][71:0] flash_wdata,
    input logic [N_MACROS-1:0]       flash_read,
    input logic [N_MACROS-1:0][ 1:0] flash_margin,
    input logic [N_MACROS-1:0]       flash_prog,
    input logic [N_MACROS-1:0]       flash_erase,
    input logic [N_MACROS-1:0]       flash_erase_mass,
    input logic [N_MACROS-1:0]       flash_suspend,
    input logic [         4:0]       system_lines,
    input logic                      rsp_valid,
    input logic [        32:0]       response
);

  // From the second cycle after the first reset on, outside reset
  logic reset_seen;
  logic previous_rst_n;
  int   reports;

  always @(posedge i_clk) begin
    if (reset_seen && i_rst_n === 1'b1 && previous_rst_n === 1'b1) begin
      if ($isunknown(
              {
                hreadyout,
                hresp,
                flash_addr,
                flash_wdata,
                flash_read,
                flash_margin,
                flash_prog,
                flash_erase,
                flash_erase_mass,
                flash_suspend
              }
          ) || (SHARED && $isunknown(apb_lines)) ||
          (SHARED && apb_access && apb_read && apb_lines[1] === 1'b0 && $isunknown(prdata)) ||
          (!SHARED && $isunknown(system_lines)) ||
          (!SHARED && rsp_valid === 1'b1 && $isunknown(response))) begin
        reports++;
        if (reports <= 4)
          $error(
              "unknown output: hready %b hresp %b read %b prog %b erase %b mass %b suspend %b margin %b apb %b system %b",
              hreadyout, hresp, flash_read, flash_prog, flash_erase, flash_erase_mass,
              flash_suspend, flash_margin, apb_lines, system_lines);
      end
    end
    if (i_rst_n === 1'b0) reset_seen <= 1'b1;
    previous_rst_n <= i_rst_n;
  end

endmodule
