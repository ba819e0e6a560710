// =============================================================================
// zmb_dedicated_standins.sv: controller, link and wrapper stand-ins
// =============================================================================

// The real sequencer sits inside, under the reset that the serial front end
// gives it (block reset and link reset). Every other wrapper output and every
// sequencer input is taken from the free inputs of zmb_dedicated_formal,
// whose assumptions keep them to what the wrapper can do.
module zmb_wrapper
  import zmb_pkg::*;
#(
    parameter int N_MACROS       = 4,
    parameter int SECTOR_BITS    = 6,
    parameter int ROW_BITS       = 7,
    parameter int COL_BITS       = 4,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 1024,
    parameter int MACRO_OFFSET   = 0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_wir_write,
    input  element_t                        i_wir_data,
    output logic                            o_wir_refused,
    input  logic                            i_reg_write,
    input  logic                            i_reg_read,
    input  reg_addr_t                       i_reg_read_addr,
    input  reg_addr_t                       i_reg_addr,
    input  reg_data_t                       i_reg_wdata,
    output reg_data_t                       o_reg_rdata,
    output logic                            o_reg_refused,
    input  logic       [N_MACROS-1:0][63:0] i_spare_map,
    output logic                            o_locked,
    output logic                            o_finish,
    output logic                            o_error,
    output logic                            o_halted,
    output macro_t                          o_macro,
    output flash_req_t                      o_flash,
    input  flash_rsp_t                      i_flash,
    input  logic                            i_preempt,
    output logic                            o_yield
);

  localparam int INDEX = MACRO_OFFSET;

  logic    sequencer_busy;
  logic    result_valid;
  result_t result;
  logic    op_ready;

  zmb_flash_sequencer #(
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (zmb_dedicated_formal.i_op_valid[INDEX]),
      .i_op            (zmb_dedicated_formal.i_op[INDEX]),
      .o_op_ready      (op_ready),
      .i_prog_width    (zmb_dedicated_formal.i_prog_width[INDEX]),
      .i_soft_width    (zmb_dedicated_formal.i_soft_width[INDEX]),
      .i_erase_width   (zmb_dedicated_formal.i_erase_width[INDEX]),
      .i_erase_prescale(zmb_dedicated_formal.i_erase_prescale[INDEX]),
      .i_prog_max      (zmb_dedicated_formal.i_prog_max[INDEX]),
      .i_erase_max     (zmb_dedicated_formal.i_erase_max[INDEX]),
      .i_soft_max      (zmb_dedicated_formal.i_soft_max[INDEX]),
      .i_halt_mode     (zmb_dedicated_formal.i_halt_mode[INDEX]),
      .i_start         (zmb_dedicated_formal.i_start[INDEX]),
      .i_abort         (zmb_dedicated_formal.i_abort[INDEX]),
      .i_diag_busy     (zmb_dedicated_formal.i_diag_busy[INDEX]),
      .i_halted        (zmb_dedicated_formal.i_halted[INDEX]),
      .o_result_valid  (result_valid),
      .o_result        (result),
      .o_flash         (o_flash),
      .i_flash         (i_flash),
      .i_preempt       (i_preempt),
      .o_yield         (o_yield),
      .o_busy          (sequencer_busy)
  );

  assign o_wir_refused = 1'b0;
  assign o_reg_rdata   = '0;
  assign o_reg_refused = 1'b0;
  assign o_locked      = zmb_dedicated_formal.i_locked[INDEX];
  assign o_finish      = 1'b0;
  assign o_error       = 1'b0;
  assign o_halted      = 1'b0;
  assign o_macro       = '0;

endmodule

// Only the spare maps reach the functional port
module zmb_controller
  import zmb_pkg::*;
#(
    parameter int N_MACROS = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_sys_valid,
    output logic                      o_sys_ready,
    input  logic [         3:0]       i_sys_cmd,
    input  logic [         1:0]       i_sys_wrapper,
    input  logic [         7:0]       i_sys_addr,
    input  logic [        31:0]       i_sys_wdata,
    output logic                      o_sys_rsp_valid,
    output logic                      o_sys_rsp_error,
    output logic [        31:0]       o_sys_rdata,
    output logic                      o_rom_read,
    output logic [         5:0]       o_rom_addr,
    input  logic [        31:0]       i_rom_data,
    output logic                      o_ram_write,
    output logic [         5:0]       o_ram_write_addr,
    output logic [        31:0]       o_ram_write_data,
    output logic                      o_ram_read,
    output logic [         5:0]       o_ram_read_addr,
    input  logic [        31:0]       i_ram_read_data,
    output logic                      o_link_req_valid,
    input  logic                      i_link_req_ready,
    output logic [         2:0]       o_link_req_kind,
    output logic [N_MACROS-1:0]       o_link_req_mask,
    output logic [        35:0]       o_link_req_data,
    input  logic                      i_link_rsp_valid,
    input  logic [        31:0]       i_link_rsp_data,
    output logic [N_MACROS-1:0]       o_link_reset_req,
    input  logic [N_MACROS-1:0]       i_finish,
    input  logic [N_MACROS-1:0]       i_error,
    input  logic [N_MACROS-1:0]       i_halted,
    input  logic [N_MACROS-1:0]       i_locked,
    output logic [N_MACROS-1:0][63:0] o_spare_map,
    output logic                      o_done,
    output logic                      o_fail,
    output logic                      o_halted
);

  assign o_sys_ready      = 1'b0;
  assign o_sys_rsp_valid  = 1'b0;
  assign o_sys_rsp_error  = 1'b0;
  assign o_sys_rdata      = '0;
  assign o_rom_read       = 1'b0;
  assign o_rom_addr       = '0;
  assign o_ram_write      = 1'b0;
  assign o_ram_write_addr = '0;
  assign o_ram_write_data = '0;
  assign o_ram_read       = 1'b0;
  assign o_ram_read_addr  = '0;
  assign o_link_req_valid = 1'b0;
  assign o_link_req_kind  = '0;
  assign o_link_req_mask  = '0;
  assign o_link_req_data  = '0;
  assign o_link_reset_req = '0;
  assign o_spare_map      = zmb_dedicated_formal.i_spare_map;
  assign o_done           = 1'b0;
  assign o_fail           = 1'b0;
  assign o_halted         = 1'b0;

endmodule

// Link resets are free, and the serial path stays idle
module zmb_link_master #(
    parameter int N_LINKS = 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_req_valid,
    output logic               o_req_ready,
    input  logic [        2:0] i_req_kind,
    input  logic [N_LINKS-1:0] i_req_mask,
    input  logic [       35:0] i_req_data,
    output logic               o_rsp_valid,
    output logic [       31:0] o_rsp_data,
    input  logic [N_LINKS-1:0] i_link_reset_req,
    output logic [N_LINKS-1:0] o_finish,
    output logic [N_LINKS-1:0] o_error,
    output logic [N_LINKS-1:0] o_halted,
    output logic [N_LINKS-1:0] o_link_wsi,
    input  logic [N_LINKS-1:0] i_link_wso,
    output logic [N_LINKS-1:0] o_link_select_wir,
    output logic [N_LINKS-1:0] o_link_select_control,
    output logic [N_LINKS-1:0] o_link_capture,
    output logic [N_LINKS-1:0] o_link_shift,
    output logic [N_LINKS-1:0] o_link_update,
    output logic [N_LINKS-1:0] o_link_rst_n,
    input  logic [N_LINKS-1:0] i_link_finish,
    input  logic [N_LINKS-1:0] i_link_error,
    input  logic [N_LINKS-1:0] i_link_halted
);

  assign o_req_ready           = 1'b0;
  assign o_rsp_valid           = 1'b0;
  assign o_rsp_data            = '0;
  assign o_finish              = i_link_finish;
  assign o_error               = i_link_error;
  assign o_halted              = i_link_halted;
  assign o_link_wsi            = '0;
  assign o_link_select_wir     = '0;
  assign o_link_select_control = '0;
  assign o_link_capture        = '0;
  assign o_link_shift          = '0;
  assign o_link_update         = '0;
  assign o_link_rst_n          = zmb_dedicated_formal.i_link_rst_n;

endmodule

// No program is fetched
module zmb_instr_rom
  import zmb_pkg::*;
#(
    parameter int SECTOR_BITS = 6
) (
    input  logic        i_clk,
    input  logic        i_read,
    input  logic [ 5:0] i_addr,
    output logic [31:0] o_data
);

  assign o_data = '0;

endmodule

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

  assign o_read_data = '0;

endmodule
