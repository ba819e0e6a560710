// =============================================================================
// zmb_shared_standins.sv: wrapper and APB stand-ins for shared-top proofs
// =============================================================================

// The real sequencer sits inside. Every other wrapper output and every
// sequencer input is taken from the free inputs of zmb_shared_formal, whose
// assumptions keep them to what the wrapper can do.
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

  logic sequencer_busy;
  logic result_valid;
  result_t result;
  logic op_ready;

  zmb_flash_sequencer #(
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (zmb_shared_formal.i_op_valid),
      .i_op            (zmb_shared_formal.i_op),
      .o_op_ready      (op_ready),
      .i_prog_width    (zmb_shared_formal.i_prog_width),
      .i_soft_width    (zmb_shared_formal.i_soft_width),
      .i_erase_width   (zmb_shared_formal.i_erase_width),
      .i_erase_prescale(zmb_shared_formal.i_erase_prescale),
      .i_prog_max      (zmb_shared_formal.i_prog_max),
      .i_erase_max     (zmb_shared_formal.i_erase_max),
      .i_soft_max      (zmb_shared_formal.i_soft_max),
      .i_halt_mode     (zmb_shared_formal.i_halt_mode),
      .i_start         (zmb_shared_formal.i_start),
      .i_abort         (zmb_shared_formal.i_abort),
      .i_diag_busy     (zmb_shared_formal.i_diag_busy),
      .i_halted        (zmb_shared_formal.i_halted),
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
  assign o_locked      = zmb_shared_formal.i_locked;
  assign o_finish      = 1'b0;
  assign o_error       = 1'b0;
  assign o_halted      = 1'b0;
  assign o_macro       = zmb_shared_formal.i_macro;

endmodule

// Only the spare maps reach the functional port
module zmb_apb_regs
  import zmb_pkg::*;
#(
    parameter int N_MACROS    = 4,
    parameter int SECTOR_BITS = 6,
    parameter int ROW_BITS    = 7,
    parameter int COL_BITS    = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic      [        11:0]       i_paddr,
    input  logic      [        31:0]       i_pwdata,
    input  logic      [         3:0]       i_pstrb,
    input  logic      [         2:0]       i_pprot,
    output logic      [        31:0]       o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    output logic                           o_irq,
    output logic                           o_wir_write,
    output element_t                       o_wir_data,
    input  logic                           i_wir_refused,
    output logic                           o_reg_write,
    output logic                           o_reg_read,
    output reg_addr_t                      o_reg_read_addr,
    output reg_addr_t                      o_reg_addr,
    output reg_data_t                      o_reg_wdata,
    input  reg_data_t                      i_reg_rdata,
    input  logic                           i_reg_refused,
    input  logic                           i_locked,
    input  logic                           i_finish,
    input  logic                           i_error,
    input  logic                           i_halted,
    input  macro_t                         i_macro,
    output logic      [N_MACROS-1:0][63:0] o_spare_map
);

  assign o_prdata    = '0;
  assign o_pready    = 1'b1;
  assign o_pslverr   = 1'b0;
  assign o_irq       = 1'b0;
  assign o_wir_write = 1'b0;
  assign o_wir_data  = '0;
  assign o_reg_write = 1'b0;
  assign o_reg_read  = 1'b0;
  assign o_reg_read_addr = '0;
  assign o_reg_addr  = '0;
  assign o_reg_wdata = '0;
  assign o_spare_map = zmb_shared_formal.i_spare_map;

endmodule
