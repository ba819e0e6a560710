// =============================================================================
// zmb_wrapper.sv: WIR, configuration, status and test datapath
// =============================================================================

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

  // ---------------------------------------------------------------------------
  // Register address decode
  // ---------------------------------------------------------------------------
  localparam int MODE_HALT = 0;

  localparam int MAX_PROG_LSB = 0;
  localparam int MAX_ERASE_LSB = 4;
  localparam int MAX_SOFT_LSB = 8;

  localparam reg_addr_t REG_CONFIG_LAST = REG_MAX_PULSES;
  localparam reg_addr_t REG_HIST_LAST = REG_HIST_BASE + reg_addr_t'(HIST_BINS - 1);

  logic is_config;
  logic is_control;
  logic is_diag;

  assign is_config = i_reg_addr <= REG_CONFIG_LAST;
  assign is_control = i_reg_addr == REG_CONTROL;

  assign is_diag    = (i_reg_read_addr >= REG_ERR_ADDR && i_reg_read_addr <= REG_OVERFLOW)
                   || (i_reg_read_addr >= REG_LOG_ADDR && i_reg_read_addr <= REG_LOG_EXP2)
                   || (i_reg_read_addr >= REG_HIST_BASE && i_reg_read_addr <= REG_HIST_LAST);

  // ---------------------------------------------------------------------------
  // Write acceptance
  // ---------------------------------------------------------------------------
  logic locked_r;
  logic wir_load;
  logic config_write;
  logic control_write;

  assign o_wir_refused = i_wir_write & locked_r;
  assign wir_load      = i_wir_write & ~locked_r;

  // Read-only and unlisted words are refused without touching the sticky flag
  assign o_reg_refused = i_reg_write & (is_config ? locked_r : ~is_control);
  assign config_write  = i_reg_write & is_config & ~locked_r;
  assign control_write = i_reg_write & is_control;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  addr_t                             start_addr_r;
  logic         [SECTOR_COUNT_W-1:0] size_r;
  macro_t                            macro_r;
  logic                              halt_mode_r;
  width_t                            prog_width_r;
  width_t                            soft_width_r;
  width_t                            erase_width_r;
  width_t                            erase_prescale_r;
  pulse_count_t                      prog_max_r;
  pulse_count_t                      erase_max_r;
  pulse_count_t                      soft_max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_addr_r     <= '0;
      size_r           <= SECTOR_COUNT_W'(1);
      macro_r          <= '0;
      halt_mode_r      <= 1'b0;
      prog_width_r     <= PROG_WIDTH_RESET;
      soft_width_r     <= SOFT_WIDTH_RESET;
      erase_width_r    <= ERASE_WIDTH_RESET;
      erase_prescale_r <= ERASE_PRESCALE_RESET;
      prog_max_r       <= PROG_MAX_RESET;
      erase_max_r      <= ERASE_MAX_RESET;
      soft_max_r       <= SOFT_MAX_RESET;
    end else if (config_write) begin
      case (i_reg_addr)
        REG_START_ADDR:     start_addr_r <= i_reg_wdata[ADDR_W-1:0];
        REG_SIZE:           size_r <= i_reg_wdata[SECTOR_COUNT_W-1:0];
        REG_MACRO:          macro_r <= i_reg_wdata[MACRO_W-1:0];
        REG_MODE:           halt_mode_r <= i_reg_wdata[MODE_HALT];
        REG_PROG_WIDTH:     prog_width_r <= i_reg_wdata[WIDTH_W-1:0];
        REG_SOFT_WIDTH:     soft_width_r <= i_reg_wdata[WIDTH_W-1:0];
        REG_ERASE_WIDTH:    erase_width_r <= i_reg_wdata[WIDTH_W-1:0];
        REG_ERASE_PRESCALE: erase_prescale_r <= i_reg_wdata[WIDTH_W-1:0];
        REG_MAX_PULSES: begin
          prog_max_r  <= i_reg_wdata[MAX_PROG_LSB+:PULSE_COUNT_W];
          erase_max_r <= i_reg_wdata[MAX_ERASE_LSB+:PULSE_COUNT_W];
          soft_max_r  <= i_reg_wdata[MAX_SOFT_LSB+:PULSE_COUNT_W];
        end
        default:            ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // WIR, lock and control pulses
  // ---------------------------------------------------------------------------
  element_t  wir_r;
  logic      start_r;
  logic      abort_r;
  logic      hist_clear_r;
  logic      refused_r;
  logic      finish_r;
  logic      aborted_r;
  logic      timeout_r;
  end_code_e end_code_r;

  logic      locked_nxt;
  logic      refused_nxt;
  logic      finish_nxt;
  logic      aborted_nxt;
  logic      timeout_nxt;
  end_code_e end_code_nxt;

  logic      diag_done;
  end_code_e diag_done_code;

  always_comb begin
    locked_nxt   = locked_r;
    refused_nxt  = refused_r;
    finish_nxt   = finish_r;
    aborted_nxt  = aborted_r;
    timeout_nxt  = timeout_r;
    end_code_nxt = end_code_r;

    if (wir_load) begin
      locked_nxt   = 1'b1;
      finish_nxt   = 1'b0;
      aborted_nxt  = 1'b0;
      timeout_nxt  = 1'b0;
      end_code_nxt = END_OK;
    end else if (diag_done && locked_r) begin
      locked_nxt   = 1'b0;
      finish_nxt   = 1'b1;
      aborted_nxt  = diag_done_code == END_ABORTED;
      timeout_nxt  = diag_done_code == END_TIMEOUT;
      end_code_nxt = diag_done_code;
    end

    // A refusal in the same cycle as a clear request wins, so it is never lost
    if (control_write && i_reg_wdata[CONTROL_CLEAR_REFUSED]) begin
      refused_nxt = 1'b0;
    end
    if (o_wir_refused || (i_reg_write && is_config && locked_r)) begin
      refused_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wir_r <= '0;
    end else if (wir_load) begin
      wir_r <= i_wir_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r     <= 1'b0;
      start_r      <= 1'b0;
      abort_r      <= 1'b0;
      hist_clear_r <= 1'b0;
      refused_r    <= 1'b0;
      finish_r     <= 1'b0;
      aborted_r    <= 1'b0;
      timeout_r    <= 1'b0;
      end_code_r   <= END_OK;
    end else begin
      locked_r     <= locked_nxt;
      start_r      <= wir_load;
      abort_r      <= control_write & i_reg_wdata[CONTROL_ABORT] & locked_r;
      hist_clear_r <= control_write & i_reg_wdata[CONTROL_HIST_CLEAR];
      refused_r    <= refused_nxt;
      finish_r     <= finish_nxt;
      aborted_r    <= aborted_nxt;
      timeout_r    <= timeout_nxt;
      end_code_r   <= end_code_nxt;
    end
  end

  // Log pop, log clear and continue act in the cycle of the write, so a read in
  // the next APB setup phase already sees their effect. The histogram clear is
  // registered for timing, and the histogram read shows the bins as they stand
  // after the cycle, which hides the extra cycle. Abort is registered too, and
  // dropped when the element ended in the cycle after the write.
  logic continue_pulse;
  logic abort_pulse;
  logic log_pop_pulse;
  logic log_clear_pulse;
  logic hist_clear_pulse;

  assign continue_pulse   = control_write & i_reg_wdata[CONTROL_CONTINUE] & locked_r;
  assign abort_pulse      = abort_r & locked_r;
  assign log_pop_pulse    = control_write & i_reg_wdata[CONTROL_LOG_POP];
  assign log_clear_pulse  = control_write & i_reg_wdata[CONTROL_LOG_CLEAR];
  assign hist_clear_pulse = hist_clear_r;

  // ---------------------------------------------------------------------------
  // Test datapath
  // ---------------------------------------------------------------------------
  logic                           decoder_busy;
  logic                           queue_valid;
  queue_op_t                      queue_op;
  logic                           queue_ready;

  logic                           result_valid;
  result_t                        result_record;
  logic                           sequencer_busy;

  reg_data_t                      diag_read_data;
  logic                           diag_busy;
  logic                           diag_halted;
  logic                           diag_error;
  logic         [LOG_COUNT_W-1:0] diag_log_count;
  logic                           diag_saturated;
  logic                           diag_fail;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fail probe is watched by testbenches through the hierarchy
  fail_record_t                   diag_fail_record;
  /* verilator lint_on UNUSEDSIGNAL */

  zmb_march_decoder #(
      .N_MACROS   (N_MACROS),
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS)
  ) u_decoder (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start_r),
      .i_element   (wir_r),
      .i_start_addr(start_addr_r),
      .i_size      (size_r),
      .i_macro     (macro_r),
      .i_spare_map (i_spare_map),
      .i_abort     (abort_pulse),
      .i_done      (diag_done),
      .i_done_code (diag_done_code),
      .o_op_valid  (queue_valid),
      .o_op        (queue_op),
      .i_op_ready  (queue_ready),
      .o_busy      (decoder_busy)
  );

  zmb_flash_sequencer #(
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (queue_valid),
      .i_op            (queue_op),
      .o_op_ready      (queue_ready),
      .i_prog_width    (prog_width_r),
      .i_soft_width    (soft_width_r),
      .i_erase_width   (erase_width_r),
      .i_erase_prescale(erase_prescale_r),
      .i_prog_max      (prog_max_r),
      .i_erase_max     (erase_max_r),
      .i_soft_max      (soft_max_r),
      .i_halt_mode     (halt_mode_r),
      .i_start         (start_r),
      .i_abort         (abort_pulse),
      .i_diag_busy     (diag_busy),
      .i_halted        (diag_halted),
      .o_result_valid  (result_valid),
      .o_result        (result_record),
      .o_flash         (o_flash),
      .i_flash         (i_flash),
      .i_preempt       (i_preempt),
      .o_yield         (o_yield),
      .o_busy          (sequencer_busy)
  );

  zmb_result_diag #(
      .MACRO_OFFSET(MACRO_OFFSET)
  ) u_diag (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_result_valid(result_valid),
      .i_result      (result_record),
      .i_macro       (macro_r),
      .i_elem_id     (wir_r.elem_id),
      .i_halt_mode   (halt_mode_r),
      .i_start       (start_r),
      .i_continue    (continue_pulse),
      .i_log_pop     (log_pop_pulse),
      .i_log_clear   (log_clear_pulse),
      .i_hist_clear  (hist_clear_pulse),
      .i_read        (i_reg_read),
      .i_read_addr   (i_reg_read_addr),
      .o_read_data   (diag_read_data),
      .o_busy        (diag_busy),
      .o_halted      (diag_halted),
      .o_error       (diag_error),
      .o_done        (diag_done),
      .o_done_code   (diag_done_code),
      .o_log_count   (diag_log_count),
      .o_saturated   (diag_saturated),
      .o_fail        (diag_fail),
      .o_fail_record (diag_fail_record)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // Diagnosis clears its element error at the end of the start cycle, so the
  // error is masked in that cycle to show the new command's clean status
  logic      error_status;
  reg_data_t status_word;

  assign error_status = diag_error & ~start_r;

  always_comb begin
    status_word                                = '0;
    status_word[STATUS_FINISH]                 = finish_r;
    status_word[STATUS_ERROR]                  = error_status;
    status_word[STATUS_HALTED]                 = diag_halted;
    status_word[STATUS_BUSY]                   = locked_r;
    status_word[STATUS_REFUSED]                = refused_r;
    status_word[STATUS_ABORTED]                = aborted_r;
    status_word[STATUS_TIMEOUT]                = timeout_r;
    status_word[STATUS_SATURATED]              = diag_saturated;
    status_word[STATUS_END_CODE+:4]            = end_code_r;
    status_word[STATUS_LOG_COUNT+:LOG_COUNT_W] = diag_log_count;
  end

  assign o_locked = locked_r;
  assign o_finish = finish_r;
  assign o_error  = error_status;
  assign o_halted = diag_halted;
  assign o_macro  = macro_r;

  // ---------------------------------------------------------------------------
  // Register read
  // ---------------------------------------------------------------------------
  reg_data_t own_rdata;

  always_comb begin
    own_rdata = '0;
    case (i_reg_read_addr)
      REG_START_ADDR:     own_rdata[ADDR_W-1:0] = start_addr_r;
      REG_SIZE:           own_rdata[SECTOR_COUNT_W-1:0] = size_r;
      REG_MACRO:          own_rdata[MACRO_W-1:0] = macro_r;
      REG_MODE:           own_rdata[MODE_HALT] = halt_mode_r;
      REG_PROG_WIDTH:     own_rdata[WIDTH_W-1:0] = prog_width_r;
      REG_SOFT_WIDTH:     own_rdata[WIDTH_W-1:0] = soft_width_r;
      REG_ERASE_WIDTH:    own_rdata[WIDTH_W-1:0] = erase_width_r;
      REG_ERASE_PRESCALE: own_rdata[WIDTH_W-1:0] = erase_prescale_r;
      REG_MAX_PULSES: begin
        own_rdata[MAX_PROG_LSB+:PULSE_COUNT_W]  = prog_max_r;
        own_rdata[MAX_ERASE_LSB+:PULSE_COUNT_W] = erase_max_r;
        own_rdata[MAX_SOFT_LSB+:PULSE_COUNT_W]  = soft_max_r;
      end
      REG_ELEMENT:        own_rdata = wir_r;
      REG_STATUS:         own_rdata = status_word;
      default:            ;
    endcase
  end

  // Read data is loaded without reset, so a read issued in the last reset cycle
  // still returns the reset values
  reg_data_t own_rdata_r;
  logic      diag_select_r;

  always_ff @(posedge i_clk) begin
    if (i_reg_read) begin
      own_rdata_r   <= own_rdata;
      diag_select_r <= is_diag;
    end
  end

  assign o_reg_rdata = diag_select_r ? diag_read_data : own_rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  wir_stable_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |=> $stable(wir_r))
  else $error("WIR changed while locked");

  config_stable_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |=> $stable(
      {start_addr_r, size_r, macro_r, halt_mode_r}
  ))
  else $error("configuration changed while locked");

  finish_excludes_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(locked_r && finish_r))
  else $error("finish and lock both set");

  start_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |=> !start_r)
  else $error("start longer than one cycle");

  done_only_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) diag_done |-> locked_r)
  else $error("end record processed with the WIR unlocked");

  units_idle_when_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !locked_r |-> !decoder_busy && !sequencer_busy)
  else $error("decoder or sequencer busy with the WIR unlocked");

  fail_only_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    diag_fail |-> locked_r && diag_fail_record.macro == macro_r + MACRO_W'(MACRO_OFFSET))
  else $error("fail processed outside a command or for another macro");

  refusal_keeps_wir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wir_refused |=> $stable(wir_r))
  else $error("refused WIR write changed the WIR");

endmodule
