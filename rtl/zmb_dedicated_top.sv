// =============================================================================
// zmb_dedicated_top.sv: dedicated variant top, one wrapper per macro
// =============================================================================

module zmb_dedicated_top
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
    input  logic                      i_sys_valid,
    output logic                      o_sys_ready,
    input  logic [         3:0]       i_sys_cmd,
    input  logic [         1:0]       i_sys_wrapper,
    input  logic [         7:0]       i_sys_addr,
    input  logic [        31:0]       i_sys_wdata,
    output logic                      o_sys_rsp_valid,
    output logic                      o_sys_rsp_error,
    output logic [        31:0]       o_sys_rdata,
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
    input  logic [N_MACROS-1:0]       i_flash_busy,
    output logic                      o_done,
    output logic                      o_fail,
    output logic                      o_halted
);

  localparam int PC_W = 6;
  localparam int PROGRAM_DEPTH = 64;
  localparam int INSTRUCTION_W = 32;

  // ---------------------------------------------------------------------------
  // Controller and instruction memories
  // ---------------------------------------------------------------------------
  logic                           rom_read;
  logic [         PC_W-1:0]       rom_addr;
  logic [INSTRUCTION_W-1:0]       rom_data;
  logic                           ram_write;
  logic [         PC_W-1:0]       ram_write_addr;
  logic [INSTRUCTION_W-1:0]       ram_write_data;
  logic                           ram_read;
  logic [         PC_W-1:0]       ram_read_addr;
  logic [INSTRUCTION_W-1:0]       ram_read_data;
  logic                           link_req_valid;
  logic                           link_req_ready;
  logic [              2:0]       link_req_kind;
  logic [     N_MACROS-1:0]       link_req_mask;
  logic [             35:0]       link_req_data;
  logic                           link_rsp_valid;
  logic [             31:0]       link_rsp_data;
  logic [     N_MACROS-1:0]       link_reset_req;
  logic [     N_MACROS-1:0]       finish;
  logic [     N_MACROS-1:0]       error;
  logic [     N_MACROS-1:0]       halted;
  logic [     N_MACROS-1:0]       locked;
  logic [     N_MACROS-1:0][63:0] spare_map;

  zmb_controller #(
      .N_MACROS(N_MACROS)
  ) u_controller (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sys_valid     (i_sys_valid),
      .o_sys_ready     (o_sys_ready),
      .i_sys_cmd       (i_sys_cmd),
      .i_sys_wrapper   (i_sys_wrapper),
      .i_sys_addr      (i_sys_addr),
      .i_sys_wdata     (i_sys_wdata),
      .o_sys_rsp_valid (o_sys_rsp_valid),
      .o_sys_rsp_error (o_sys_rsp_error),
      .o_sys_rdata     (o_sys_rdata),
      .o_rom_read      (rom_read),
      .o_rom_addr      (rom_addr),
      .i_rom_data      (rom_data),
      .o_ram_write     (ram_write),
      .o_ram_write_addr(ram_write_addr),
      .o_ram_write_data(ram_write_data),
      .o_ram_read      (ram_read),
      .o_ram_read_addr (ram_read_addr),
      .i_ram_read_data (ram_read_data),
      .o_link_req_valid(link_req_valid),
      .i_link_req_ready(link_req_ready),
      .o_link_req_kind (link_req_kind),
      .o_link_req_mask (link_req_mask),
      .o_link_req_data (link_req_data),
      .i_link_rsp_valid(link_rsp_valid),
      .i_link_rsp_data (link_rsp_data),
      .o_link_reset_req(link_reset_req),
      .i_finish        (finish),
      .i_error         (error),
      .i_halted        (halted),
      .i_locked        (locked),
      .o_spare_map     (spare_map),
      .o_done          (o_done),
      .o_fail          (o_fail),
      .o_halted        (o_halted)
  );

  zmb_instr_rom #(
      .SECTOR_BITS(SECTOR_BITS)
  ) u_instr_rom (
      .i_clk (i_clk),
      .i_read(rom_read),
      .i_addr(rom_addr),
      .o_data(rom_data)
  );

  zmb_ram_1r1w #(
      .DEPTH(PROGRAM_DEPTH),
      .WIDTH(INSTRUCTION_W)
  ) u_instr_ram (
      .i_clk       (i_clk),
      .i_write     (ram_write),
      .i_write_addr(ram_write_addr),
      .i_write_data(ram_write_data),
      .i_read      (ram_read),
      .i_read_addr (ram_read_addr),
      .o_read_data (ram_read_data)
  );

  // ---------------------------------------------------------------------------
  // Link master
  // ---------------------------------------------------------------------------
  logic [N_MACROS-1:0] link_wsi;
  logic [N_MACROS-1:0] link_wso;
  logic [N_MACROS-1:0] link_select_wir;
  logic [N_MACROS-1:0] link_select_control;
  logic [N_MACROS-1:0] link_capture;
  logic [N_MACROS-1:0] link_shift;
  logic [N_MACROS-1:0] link_update;
  logic [N_MACROS-1:0] link_rst_n;
  logic [N_MACROS-1:0] link_finish;
  logic [N_MACROS-1:0] link_error;
  logic [N_MACROS-1:0] link_halted;

  zmb_link_master #(
      .N_LINKS(N_MACROS)
  ) u_link_master (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_req_valid          (link_req_valid),
      .o_req_ready          (link_req_ready),
      .i_req_kind           (link_req_kind),
      .i_req_mask           (link_req_mask),
      .i_req_data           (link_req_data),
      .o_rsp_valid          (link_rsp_valid),
      .o_rsp_data           (link_rsp_data),
      .i_link_reset_req     (link_reset_req),
      .o_finish             (finish),
      .o_error              (error),
      .o_halted             (halted),
      .o_link_wsi           (link_wsi),
      .i_link_wso           (link_wso),
      .o_link_select_wir    (link_select_wir),
      .o_link_select_control(link_select_control),
      .o_link_capture       (link_capture),
      .o_link_shift         (link_shift),
      .o_link_update        (link_update),
      .o_link_rst_n         (link_rst_n),
      .i_link_finish        (link_finish),
      .i_link_error         (link_error),
      .i_link_halted        (link_halted)
  );

  // ---------------------------------------------------------------------------
  // Wrappers, one per macro
  // ---------------------------------------------------------------------------
  flash_req_t [N_MACROS-1:0] test_flash;
  flash_rsp_t [N_MACROS-1:0] macro_response;
  logic       [N_MACROS-1:0] preempt;
  logic       [N_MACROS-1:0] yield;

  for (genvar k = 0; k < N_MACROS; k++) begin : g_wrapper
    zmb_wrapper_serial #(
        .SECTOR_BITS   (SECTOR_BITS),
        .ROW_BITS      (ROW_BITS),
        .COL_BITS      (COL_BITS),
        .T_ACC         (T_ACC),
        .WATCHDOG_LIMIT(WATCHDOG_LIMIT),
        .MACRO_INDEX   (k)
    ) u_wrapper_serial (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_link_wsi           (link_wsi[k]),
        .o_link_wso           (link_wso[k]),
        .i_link_select_wir    (link_select_wir[k]),
        .i_link_select_control(link_select_control[k]),
        .i_link_capture       (link_capture[k]),
        .i_link_shift         (link_shift[k]),
        .i_link_update        (link_update[k]),
        .i_link_rst_n         (link_rst_n[k]),
        .o_link_finish        (link_finish[k]),
        .o_link_error         (link_error[k]),
        .o_link_halted        (link_halted[k]),
        .i_spare_map          (spare_map[k]),
        .o_flash              (test_flash[k]),
        .i_flash              (macro_response[k]),
        .i_preempt            (preempt[k]),
        .o_yield              (yield[k]),
        .o_locked             (locked[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Functional arbiter and macro pins
  // ---------------------------------------------------------------------------
  flash_req_t [N_MACROS-1:0] macro_flash;

  always_comb begin
    for (int m = 0; m < N_MACROS; m++) begin
      macro_response[m].rdata = i_flash_rdata[m];
      macro_response[m].busy  = i_flash_busy[m];
    end
  end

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
      .i_test_flash  (test_flash),
      .i_yield       (yield),
      .o_preempt     (preempt),
      .i_locked      (locked),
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
    $error("zmb_dedicated_top: T_ACC must be 2 to 4 cycles, got %0d", T_ACC);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  macro_count_in_range :
  assert property (@(posedge i_clk) N_MACROS >= 1 && N_MACROS <= MAX_MACROS)
  else $error("N_MACROS out of range");

  for (genvar k = 0; k < N_MACROS; k++) begin : g_spare_check
    spare_stable_while_locked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) locked[k] |=> $stable(spare_map[k]))
    else $error("spare map of a locked wrapper changed");
  end

endmodule
