// =============================================================================
// zmb_wrapper_formal.sv: WIR and configuration hold under the lock
// =============================================================================

module zmb_wrapper_formal
  import zmb_pkg::*;
#(
    parameter int N_MACROS       = 1,
    parameter int SECTOR_BITS    = 1,
    parameter int ROW_BITS       = 1,
    parameter int COL_BITS       = 1,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 4
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_wir_write,
    input element_t                        i_wir_data,
    input logic                            i_reg_write,
    input logic                            i_reg_read,
    input reg_addr_t                       i_reg_addr,
    input reg_data_t                       i_reg_wdata,
    input logic       [N_MACROS-1:0][63:0] i_spare_map,
    input flash_rsp_t                      i_flash,
    input logic                            i_preempt
);

  logic       wir_refused;
  reg_data_t  reg_rdata;
  logic       reg_refused;
  logic       locked;
  logic       finish;
  logic       error;
  logic       halted;
  macro_t     macro;
  flash_req_t flash;
  logic       yield;

  zmb_wrapper #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wir_write    (i_wir_write),
      .i_wir_data     (i_wir_data),
      .o_wir_refused  (wir_refused),
      .i_reg_write    (i_reg_write),
      .i_reg_read     (i_reg_read),
      .i_reg_read_addr(i_reg_addr),
      .i_reg_addr     (i_reg_addr),
      .i_reg_wdata    (i_reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_refused  (reg_refused),
      .i_spare_map    (i_spare_map),
      .o_locked       (locked),
      .o_finish       (finish),
      .o_error        (error),
      .o_halted       (halted),
      .o_macro        (macro),
      .o_flash        (flash),
      .i_flash        (i_flash),
      .i_preempt      (i_preempt),
      .o_yield        (yield)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic past_reset_r;
  logic check;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    past_reset_r <= !i_rst_n;
  end

  assign check = started_r && i_rst_n && !past_reset_r;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                                       past_locked_r;
  logic                                       past_wir_write_r;
  element_t                                   past_wir_r;
  logic     [ADDR_W+SECTOR_COUNT_W+MACRO_W:0] past_scope_r;
  logic     [  4*WIDTH_W+3*PULSE_COUNT_W-1:0] past_timing_r;

  logic     [ADDR_W+SECTOR_COUNT_W+MACRO_W:0] scope;
  logic     [  4*WIDTH_W+3*PULSE_COUNT_W-1:0] timing;

  assign scope = {u_dut.start_addr_r, u_dut.size_r, u_dut.macro_r, u_dut.halt_mode_r};
  assign timing = {
    u_dut.prog_width_r,
    u_dut.soft_width_r,
    u_dut.erase_width_r,
    u_dut.erase_prescale_r,
    u_dut.prog_max_r,
    u_dut.erase_max_r,
    u_dut.soft_max_r
  };

  always_ff @(posedge i_clk) begin
    past_locked_r    <= locked;
    past_wir_write_r <= i_wir_write;
    past_wir_r       <= u_dut.wir_r;
    past_scope_r     <= scope;
    past_timing_r    <= timing;
  end

  // ---------------------------------------------------------------------------
  // Lock properties
  // ---------------------------------------------------------------------------
  wir_stable_while_locked :
  assert property (@(posedge i_clk) !check || !past_locked_r || u_dut.wir_r == past_wir_r);

  configuration_stable_while_locked :
  assert property (@(posedge i_clk)
    !check || !past_locked_r || (scope == past_scope_r && timing == past_timing_r));

  wir_write_refused_while_locked :
  assert property (@(posedge i_clk) !i_rst_n || wir_refused == (i_wir_write && locked));

  load_locks :
  assert property (@(posedge i_clk) !check || !past_wir_write_r || past_locked_r || locked);

endmodule
