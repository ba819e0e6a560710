// =============================================================================
// zmb_wrapper_serial.sv: serial link front end of one wrapper
// =============================================================================

module zmb_wrapper_serial
  import zmb_pkg::*;
#(
    parameter int SECTOR_BITS    = 6,
    parameter int ROW_BITS       = 7,
    parameter int COL_BITS       = 4,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 1024,
    parameter int MACRO_INDEX    = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_link_wsi,
    output logic              o_link_wso,
    input  logic              i_link_select_wir,
    input  logic              i_link_select_control,
    input  logic              i_link_capture,
    input  logic              i_link_shift,
    input  logic              i_link_update,
    input  logic              i_link_rst_n,
    output logic              o_link_finish,
    output logic              o_link_error,
    output logic              o_link_halted,
    input  logic       [63:0] i_spare_map,
    output flash_req_t        o_flash,
    input  flash_rsp_t        i_flash,
    input  logic              i_preempt,
    output logic              o_yield,
    output logic              o_locked
);

  // ---------------------------------------------------------------------------
  // Shift register layout
  // ---------------------------------------------------------------------------
  localparam int OPCODE_W = 4;
  localparam int PAYLOAD_W = REG_DATA_W;
  localparam int WIR_SR_W = OPCODE_W + PAYLOAD_W;
  localparam int WDR_W = REG_DATA_W;
  localparam int CONTROL_W = 6;
  localparam int READ_ADDR_LSB = 8;

  localparam logic [OPCODE_W-1:0] OPCODE_ELEMENT = 4'd1;
  localparam logic [OPCODE_W-1:0] OPCODE_SELECT = 4'd2;

  typedef enum logic [1:0] {
    PATH_DATA    = 2'd0,
    PATH_WIR     = 2'd1,
    PATH_CONTROL = 2'd2
  } path_e;

  // ---------------------------------------------------------------------------
  // Reset and enables
  // ---------------------------------------------------------------------------
  logic rst_n;
  logic capture;
  logic shift;
  logic update;

  // The enables are not gated by the reset. Every flop behind them takes its
  // reset value in a reset cycle anyway, and the gate would put the reset tree
  // in front of the register write decode.
  assign rst_n   = i_rst_n & i_link_rst_n;
  assign capture = i_link_capture;
  assign shift   = i_link_shift;
  assign update  = i_link_update;

  // ---------------------------------------------------------------------------
  // Path select, latched for one access
  // ---------------------------------------------------------------------------
  // The control select wins when both selects are high, so the control path
  // stays reachable whatever the WIR select does.
  path_e live_path;
  path_e path_r;
  logic  active_r;
  path_e path;

  assign live_path = i_link_select_control ? PATH_CONTROL :
                     i_link_select_wir     ? PATH_WIR     : PATH_DATA;
  assign path = (active_r && !capture) ? path_r : live_path;

  // A read ends without an update, so an access also ends in a cycle without
  // enables whose selects name another path. A new path therefore needs its
  // selects one cycle ahead of its first enable.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      path_r   <= PATH_DATA;
    end else if (update) begin
      active_r <= 1'b0;
    end else if (capture || (shift && !active_r)) begin
      active_r <= 1'b1;
      path_r   <= live_path;
    end else if (!shift && live_path != path_r) begin
      active_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift registers
  // ---------------------------------------------------------------------------
  // A capture reads the wrapper register at once, and its data arrives in the
  // next cycle. In that cycle the captured word stands in for the shift
  // register, so a shift or update may follow the capture directly.
  logic                     capture_pending_r;
  path_e                    capture_path_r;
  reg_data_t                reg_rdata;

  logic      [WIR_SR_W-1:0] wir_sr_r;
  logic      [   WDR_W-1:0] data_sr_r;
  logic      [   WDR_W-1:0] control_sr_r;

  logic      [WIR_SR_W-1:0] wir_view;
  logic      [   WDR_W-1:0] data_view;
  logic      [   WDR_W-1:0] control_view;

  logic                     wir_pending;
  logic                     data_pending;
  logic                     control_pending;

  assign wir_pending     = capture_pending_r && capture_path_r == PATH_WIR;
  assign data_pending    = capture_pending_r && capture_path_r == PATH_DATA;
  assign control_pending = capture_pending_r && capture_path_r == PATH_CONTROL;

  assign wir_view        = wir_pending ? {{OPCODE_W{1'b0}}, reg_rdata} : wir_sr_r;
  assign data_view       = data_pending ? reg_rdata : data_sr_r;
  assign control_view    = control_pending ? reg_rdata : control_sr_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      capture_pending_r <= 1'b0;
      capture_path_r    <= PATH_DATA;
    end else begin
      capture_pending_r <= capture;
      capture_path_r    <= path;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wir_sr_r     <= '0;
      data_sr_r    <= '0;
      control_sr_r <= '0;
    end else begin
      if (shift && path == PATH_WIR) wir_sr_r <= {i_link_wsi, wir_view[WIR_SR_W-1:1]};
      else if (wir_pending) wir_sr_r <= wir_view;

      if (shift && path == PATH_DATA) data_sr_r <= {i_link_wsi, data_view[WDR_W-1:1]};
      else if (data_pending) data_sr_r <= data_view;

      if (shift && path == PATH_CONTROL) control_sr_r <= {i_link_wsi, control_view[WDR_W-1:1]};
      else if (control_pending) control_sr_r <= control_view;
    end
  end

  always_comb begin
    case (path)
      PATH_WIR:     o_link_wso = wir_view[0];
      PATH_CONTROL: o_link_wso = control_view[0];
      default:      o_link_wso = data_view[0];
    endcase
  end

  // ---------------------------------------------------------------------------
  // Update decode
  // ---------------------------------------------------------------------------
  logic      [OPCODE_W-1:0] opcode;
  reg_data_t                payload;
  logic                     wir_update;
  logic                     locked;

  assign opcode     = wir_view[WIR_SR_W-1:PAYLOAD_W];
  assign payload    = wir_view[PAYLOAD_W-1:0];
  assign wir_update = update && path == PATH_WIR;

  // Every WIR update while locked goes to the wrapper as a WIR write, which
  // refuses it and sets the sticky refused flag.
  logic wir_write;
  logic wir_refused;
  logic wir_accept;
  logic select_load;

  assign wir_write   = wir_update && (opcode == OPCODE_ELEMENT || locked);
  assign wir_accept  = wir_write && !wir_refused;
  assign select_load = wir_update && opcode == OPCODE_SELECT && !locked;

  reg_addr_t select_addr_r;
  reg_addr_t read_addr_r;
  logic      control_update;

  assign control_update = update && path == PATH_CONTROL;

  // The control read address starts at STATUS so that a first capture after
  // reset already returns the status word.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      select_addr_r <= REG_START_ADDR;
      read_addr_r   <= REG_STATUS;
    end else begin
      if (select_load) select_addr_r <= payload[REG_ADDR_W-1:0];
      if (control_update) read_addr_r <= control_view[READ_ADDR_LSB+:REG_ADDR_W];
    end
  end

  // A data update that follows a refused SELECT is dropped. The wrapper may
  // unlock between the two, and the data would then land on the register
  // selected before the lock, CONTROL for example.
  logic select_refused;
  logic select_valid_r;

  assign select_refused = wir_update && opcode == OPCODE_SELECT && locked;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      select_valid_r <= 1'b1;
    end else if (select_load) begin
      select_valid_r <= 1'b1;
    end else if (select_refused) begin
      select_valid_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Parallel port
  // ---------------------------------------------------------------------------
  logic      reg_write;
  reg_addr_t reg_addr;
  reg_data_t reg_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // Register refusals act inside the wrapper, nothing is returned on the link
  logic      reg_refused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reg_write = update && (path == PATH_CONTROL || (path == PATH_DATA && select_valid_r));

  always_comb begin
    reg_addr  = select_addr_r;
    reg_wdata = data_view;
    case (path)
      PATH_WIR: reg_addr = REG_ELEMENT;
      PATH_CONTROL: begin
        reg_addr  = capture ? read_addr_r : REG_CONTROL;
        reg_wdata = REG_DATA_W'(control_view[CONTROL_W-1:0]);
      end
      default:  ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Wrapper
  // ---------------------------------------------------------------------------
  logic   finish;
  logic   error;
  logic   halted;
  /* verilator lint_off UNUSEDSIGNAL */
  // One macro per wrapper, so the configured index has no consumer here
  macro_t macro;
  /* verilator lint_on UNUSEDSIGNAL */

  zmb_wrapper #(
      .N_MACROS      (1),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT),
      .MACRO_OFFSET  (MACRO_INDEX)
  ) u_wrapper (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_wir_write    (wir_write),
      .i_wir_data     (element_t'(payload)),
      .o_wir_refused  (wir_refused),
      .i_reg_write    (reg_write),
      .i_reg_read     (capture),
      .i_reg_read_addr(reg_addr),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_refused  (reg_refused),
      .i_spare_map    (i_spare_map),
      .o_locked       (locked),
      .o_finish       (finish),
      .o_error        (error),
      .o_halted       (halted),
      .o_macro        (macro),
      .o_flash        (o_flash),
      .i_flash        (i_flash),
      .i_preempt      (i_preempt),
      .o_yield        (o_yield)
  );

  assign o_locked = locked;

  // ---------------------------------------------------------------------------
  // Status lines
  // ---------------------------------------------------------------------------
  // Finish and error of the previous element are dropped at the accepting
  // update, so the master never sees them after its response.
  logic finish_r;
  logic error_r;
  logic halted_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      finish_r <= 1'b0;
      error_r  <= 1'b0;
      halted_r <= 1'b0;
    end else begin
      finish_r <= finish & ~wir_accept;
      error_r  <= error & ~wir_accept;
      halted_r <= halted & ~wir_accept;
    end
  end

  assign o_link_finish = finish_r;
  assign o_link_error  = error_r;
  assign o_link_halted = halted_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  enables_exclusive :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
      {i_link_capture, i_link_shift, i_link_update}
  ))
  else $error("more than one link enable in a cycle");

  selects_stable :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    active_r && (shift || update) |-> live_path == path_r)
  else $error("link select changed between capture and update");

  wir_refused_while_locked :
  assert property (@(posedge i_clk) disable iff (!rst_n) locked && wir_write |-> wir_refused)
  else $error("WIR write accepted while locked");

  wir_stable_while_locked :
  assert property (@(posedge i_clk) disable iff (!rst_n) locked |=> $stable(u_wrapper.wir_r))
  else $error("WIR changed while locked");

  select_stable_while_locked :
  assert property (@(posedge i_clk) disable iff (!rst_n) locked |=> $stable(select_addr_r))
  else $error("SELECT address changed while locked");

  one_parallel_access :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0({capture, reg_write, wir_write}))
  else $error("more than one parallel port access in a cycle");

  refused_select_blocks_data :
  assert property (@(posedge i_clk) disable iff (!rst_n) select_refused |=> !select_valid_r)
  else $error("SELECT refused while locked left the data path open");

  data_write_after_accepted_select :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    reg_write && path == PATH_DATA |-> select_valid_r)
  else $error("data update written after a refused SELECT");

endmodule
