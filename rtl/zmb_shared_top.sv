// =============================================================================
// zmb_shared_top.sv: shared variant top, one wrapper for all macros
// =============================================================================

module zmb_shared_top
  import zmb_pkg::*;
#(
    parameter int N_MACROS       = 4,
    parameter int SECTOR_BITS    = 6,
    parameter int ROW_BITS       = 7,
    parameter int COL_BITS       = 4,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 1024
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [        11:0]       i_paddr,
    input  logic [        31:0]       i_pwdata,
    input  logic [         3:0]       i_pstrb,
    input  logic [         2:0]       i_pprot,
    output logic [        31:0]       o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    output logic                      o_irq,
    input  logic                      i_hsel,
    input  logic [        31:0]       i_haddr,
    input  logic [         1:0]       i_htrans,
    input  logic                      i_hwrite,
    input  logic [         2:0]       i_hsize,
    input  logic [         2:0]       i_hburst,
    input  logic [         3:0]       i_hprot,
    input  logic [        63:0]       i_hwdata,
    input  logic                      i_hready,
    output logic                      o_hreadyout,
    output logic                      o_hresp,
    output logic [        63:0]       o_hrdata,
    output logic [         7:0]       o_hrdata_check,
    output logic [N_MACROS-1:0][16:0] o_flash_addr,
    output logic [N_MACROS-1:0][71:0] o_flash_wdata,
    output logic [N_MACROS-1:0]       o_flash_read,
    output logic [N_MACROS-1:0][ 1:0] o_flash_margin,
    output logic [N_MACROS-1:0]       o_flash_prog,
    output logic [N_MACROS-1:0]       o_flash_erase,
    output logic [N_MACROS-1:0]       o_flash_erase_mass,
    output logic [N_MACROS-1:0]       o_flash_suspend,
    input  logic [N_MACROS-1:0][71:0] i_flash_rdata,
    input  logic [N_MACROS-1:0]       i_flash_busy
);

  // ---------------------------------------------------------------------------
  // APB block to wrapper
  // ---------------------------------------------------------------------------
  logic                           wir_write;
  element_t                       wir_data;
  logic                           wir_refused;
  logic                           reg_write;
  logic                           reg_read;
  reg_addr_t                      reg_read_addr;
  reg_addr_t                      reg_addr;
  reg_data_t                      reg_wdata;
  reg_data_t                      reg_rdata;
  logic                           reg_refused;
  logic                           locked;
  logic                           finish;
  logic                           error;
  logic                           halted;
  macro_t                         macro;
  logic      [N_MACROS-1:0][63:0] spare_map;

  zmb_apb_regs #(
      .N_MACROS   (N_MACROS),
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS)
  ) u_apb_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq),
      .o_wir_write    (wir_write),
      .o_wir_data     (wir_data),
      .i_wir_refused  (wir_refused),
      .o_reg_write    (reg_write),
      .o_reg_read     (reg_read),
      .o_reg_read_addr(reg_read_addr),
      .o_reg_addr     (reg_addr),
      .o_reg_wdata    (reg_wdata),
      .i_reg_rdata    (reg_rdata),
      .i_reg_refused  (reg_refused),
      .i_locked       (locked),
      .i_finish       (finish),
      .i_error        (error),
      .i_halted       (halted),
      .i_macro        (macro),
      .o_spare_map    (spare_map)
  );

  // ---------------------------------------------------------------------------
  // Wrapper
  // ---------------------------------------------------------------------------
  flash_req_t test_flash;
  flash_rsp_t test_response;
  logic       test_preempt;
  logic       test_yield;

  zmb_wrapper #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_wrapper (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wir_write    (wir_write),
      .i_wir_data     (wir_data),
      .o_wir_refused  (wir_refused),
      .i_reg_write    (reg_write),
      .i_reg_read     (reg_read),
      .i_reg_read_addr(reg_read_addr),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_refused  (reg_refused),
      .i_spare_map    (spare_map),
      .o_locked       (locked),
      .o_finish       (finish),
      .o_error        (error),
      .o_halted       (halted),
      .o_macro        (macro),
      .o_flash        (test_flash),
      .i_flash        (test_response),
      .i_preempt      (test_preempt),
      .o_yield        (test_yield)
  );

  // ---------------------------------------------------------------------------
  // Test channel routing
  // ---------------------------------------------------------------------------
  // The channel moves to a new macro only after a cycle in which that macro was
  // idle (busy low, no functional read), and a macro it leaves keeps its
  // address, data, margin and suspend, so no pin moves under a recovery or a
  // read. Until the move the wrapper sees a busy macro and an early command
  // waits under its watchdog.
  flash_rsp_t [N_MACROS-1:0] macro_response;
  flash_req_t [N_MACROS-1:0] channel_flash;
  flash_req_t [N_MACROS-1:0] parked_r;
  logic       [N_MACROS-1:0] channel_yield;
  logic       [N_MACROS-1:0] channel_locked;
  logic       [N_MACROS-1:0] preempt;
  macro_t                    route_r;
  logic                      route_pending;
  logic                      target_idle;
  logic                      reset_target_idle;

  assign route_pending     = route_r != macro;
  assign reset_target_idle = !i_flash_busy[0] && !preempt[0];

  always_comb begin
    target_idle = 1'b0;
    for (int m = 0; m < N_MACROS; m++) begin
      if (32'(macro) == m) begin
        target_idle = !i_flash_busy[m] && !preempt[m];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (reset_target_idle) begin
        route_r <= '0;
      end
    end else if (route_pending && target_idle) begin
      route_r <= macro;
    end
  end

  always_comb begin
    test_response      = '0;
    test_response.busy = 1'b1;
    test_preempt       = 1'b0;
    for (int m = 0; m < N_MACROS; m++) begin
      macro_response[m].rdata     = i_flash_rdata[m];
      macro_response[m].busy      = i_flash_busy[m];
      channel_flash[m]            = parked_r[m];
      channel_flash[m].read       = 1'b0;
      channel_flash[m].prog       = 1'b0;
      channel_flash[m].erase      = 1'b0;
      channel_flash[m].erase_mass = 1'b0;
      channel_yield[m]            = 1'b1;
      channel_locked[m]           = locked && 32'(macro) == m;
      if (!route_pending && 32'(route_r) == m) begin
        channel_flash[m] = test_flash;
        channel_yield[m] = test_yield;
        test_response    = macro_response[m];
        test_preempt     = preempt[m];
      end
    end
  end

  // Parked pins are cleared in reset only once their macro is idle
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < N_MACROS; m++) begin
      if (!i_rst_n && !i_flash_busy[m]) begin
        parked_r[m] <= '0;
      end else begin
        parked_r[m] <= channel_flash[m];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Functional arbiter and macro pins
  // ---------------------------------------------------------------------------
  flash_req_t [N_MACROS-1:0] macro_flash;

  zmb_func_arbiter #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_func_arbiter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hsel        (i_hsel),
      .i_haddr       (i_haddr),
      .i_htrans      (i_htrans),
      .i_hwrite      (i_hwrite),
      .i_hsize       (i_hsize),
      .i_hburst      (i_hburst),
      .i_hprot       (i_hprot),
      .i_hwdata      (i_hwdata),
      .i_hready      (i_hready),
      .o_hreadyout   (o_hreadyout),
      .o_hresp       (o_hresp),
      .o_hrdata      (o_hrdata),
      .o_hrdata_check(o_hrdata_check),
      .i_test_flash  (channel_flash),
      .i_yield       (channel_yield),
      .o_preempt     (preempt),
      .i_locked      (channel_locked),
      .i_spare_map   (spare_map),
      .o_flash       (macro_flash),
      .i_flash       (macro_response)
  );

  always_comb begin
    for (int m = 0; m < N_MACROS; m++) begin
      o_flash_addr[m]       = macro_flash[m].addr;
      o_flash_wdata[m]      = macro_flash[m].wdata;
      o_flash_read[m]       = macro_flash[m].read;
      o_flash_margin[m]     = macro_flash[m].margin;
      o_flash_prog[m]       = macro_flash[m].prog;
      o_flash_erase[m]      = macro_flash[m].erase;
      o_flash_erase_mass[m] = macro_flash[m].erase_mass;
      o_flash_suspend[m]    = macro_flash[m].suspend;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (T_ACC < 2 || T_ACC > 4) begin : gen_t_acc_check
    $error("zmb_shared_top: T_ACC must be 2 to 4 cycles, got %0d", T_ACC);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  routing_stable_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked |=> $stable(macro))
  else $error("test channel rerouted while a command runs");

  route_moves_to_idle_macro :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !target_idle |=> $stable(route_r))
  else $error("test channel moved to a busy or functionally read macro");

  one_channel_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(channel_locked))
  else $error("more than one macro locked");

endmodule
