// =============================================================================
// zmb_repair_regs.sv: repair registers, commands, status and chain owner
// =============================================================================

module zmb_repair_regs
  import zmb_repair_pkg::*;
#(
    parameter int FUSE_BITS = 2048
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Register port
    input  logic                   i_reg_write,
    input  logic       [      7:0] i_reg_addr,
    input  logic       [     31:0] i_reg_wdata,
    output logic       [     31:0] o_reg_rdata,
    output logic                   o_reg_hit,
    // Settings
    output width_t                 o_pulse_width,
    output width_t                 o_prog_setup,
    output width_t                 o_prog_hold,
    output logic       [      3:0] o_max_pulses,
    output fuse_addr_t             o_fuse_end,
    // Passes
    output logic                   o_load_start,
    output logic                   o_program_start,
    output logic                   o_busy,
    output logic       [      1:0] o_read_state,
    output logic                   o_access,
    output logic       [CMD_W-1:0] o_status_cmd,
    input  logic                   i_load_busy,
    input  logic                   i_load_idle_nxt,
    input  logic                   i_program_busy,
    input  logic                   i_program_idle_nxt,
    // Load pass status
    input  logic                   i_load_starting,
    input  logic                   i_counts_clear,
    input  logic                   i_passed_add,
    input  logic                   i_failed_add,
    input  logic                   i_header_error,
    input  logic                   i_list_full,
    input  logic                   i_apply_rerun,
    input  logic                   i_applied,
    input  fuse_addr_t             i_applied_start,
    input  logic                   i_load_finish,
    input  result_e                i_load_outcome,
    input  logic                   i_load_found,
    input  logic                   i_load_end_ok,
    input  logic                   i_load_fallback,
    input  fuse_addr_t             i_load_end_addr,
    // Program pass results
    input  logic                   i_program_result_write,
    input  result_e                i_program_result,
    input  logic                   i_fail_write,
    input  fuse_addr_t             i_fail_addr,
    input  logic                   i_program_end_write,
    input  fuse_addr_t             i_program_end_addr,
    // READ_FUSE request
    output logic                   o_req_valid,
    output fuse_addr_t             o_req_addr,
    output logic                   o_req_margin,
    input  logic                   i_req_ready,
    input  logic                   i_req_pending,
    input  logic                   i_done,
    input  logic                   i_timeout,
    input  fuse_word_t             i_rdata,
    // Repair chain node
    input  logic                   i_node_shift,
    input  logic                   i_node_scan_in,
    output logic                   o_node_scan_out,
    input  logic                   i_node_capture,
    input  logic                   i_node_update,
    // Repair chain
    input  logic                   i_own_shift,
    input  logic                   i_own_in,
    input  logic                   i_own_capture,
    input  logic                   i_own_update,
    input  logic                   i_own_clear,
    output logic                   o_chain_shift,
    output logic                   o_chain_in,
    input  logic                   i_chain_out,
    output logic                   o_chain_capture,
    output logic                   o_chain_update,
    output logic                   o_chain_clear,
    // Repair state
    output logic                   o_repair_valid,
    output logic                   o_repair_error
);

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam int COUNT_SAT_W = 8;
  localparam int WORD_ADDR_W = REPAIR_WORD_ADDR_W;

  localparam repair_word_addr_t LAST_WORD = repair_word_addr_t'((FUSE_BITS - 1) >> 5);

  typedef enum logic [1:0] {
    S_IDLE,
    S_READ,
    S_READ_WAIT
  } read_state_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  read_state_e                   read_state_r;
  read_state_e                   read_state_nxt;
  command_t                      command_r;
  command_t                      command_nxt;
  logic        [           31:0] key_r;
  logic        [           31:0] key_nxt;
  width_t                        pulse_width_r;
  width_t                        pulse_width_nxt;
  width_t                        prog_setup_r;
  width_t                        prog_setup_nxt;
  width_t                        prog_hold_r;
  width_t                        prog_hold_nxt;
  logic        [            3:0] max_pulses_r;
  logic        [            3:0] max_pulses_nxt;
  result_e                       result_r;
  result_e                       result_nxt;
  logic        [      CMD_W-1:0] result_cmd_r;
  logic        [      CMD_W-1:0] result_cmd_nxt;
  logic        [      CMD_W-1:0] status_cmd_r;
  logic        [      CMD_W-1:0] status_cmd_nxt;

  // Status
  logic                          access_r;
  logic                          access_nxt;
  logic                          dropped_r;
  logic                          dropped_nxt;
  logic                          no_session_r;
  logic                          no_session_nxt;
  logic                          fallback_r;
  logic                          fallback_nxt;
  logic                          header_error_r;
  logic                          header_error_nxt;
  logic                          apply_rerun_r;
  logic                          apply_rerun_nxt;
  logic                          cmd_refused_r;
  logic                          cmd_refused_nxt;
  logic                          list_full_r;
  logic                          list_full_nxt;
  logic                          loaded_r;
  logic                          loaded_nxt;
  logic                          repair_valid_r;
  logic                          repair_valid_nxt;
  logic                          repair_error_r;
  logic                          repair_error_nxt;
  logic        [COUNT_SAT_W-1:0] passed_r;
  logic        [COUNT_SAT_W-1:0] passed_nxt;
  logic        [COUNT_SAT_W-1:0] failed_r;
  logic        [COUNT_SAT_W-1:0] failed_nxt;
  fuse_addr_t                    applied_start_r;
  fuse_addr_t                    applied_start_nxt;
  fuse_addr_t                    fuse_end_r;
  fuse_addr_t                    fuse_end_nxt;
  fuse_addr_t                    fail_addr_r;
  fuse_addr_t                    fail_addr_nxt;
  fuse_word_t                    fuse_data_r;
  fuse_word_t                    fuse_data_nxt;

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  logic                          busy;
  logic                          idle_nxt;
  logic                          command_write;
  logic                          command_take;
  logic                          drop;
  logic                          read_done;
  logic                          load_begin;

  assign busy = (read_state_r != S_IDLE) || i_load_busy || i_program_busy;
  assign idle_nxt = (read_state_nxt == S_IDLE) && i_load_idle_nxt && i_program_idle_nxt;
  assign command_write = i_reg_write && (i_reg_addr == REG_COMMAND);
  assign command_take = command_write && !busy;
  assign drop = !access_r && (i_node_shift || i_node_capture || i_node_update);
  assign read_done = i_done && i_req_pending && (read_state_r == S_READ_WAIT);

  always_comb begin
    o_reg_rdata = '0;
    case (i_reg_addr)
      REG_COMMAND:     o_reg_rdata = command_r;
      REG_STATUS: begin
        o_reg_rdata[ST_BUSY]                       = busy;
        o_reg_rdata[ST_REPAIR_VALID]               = repair_valid_r;
        o_reg_rdata[ST_REPAIR_ERROR]               = repair_error_r;
        o_reg_rdata[ST_CHAIN_ACCESS]               = access_r;
        o_reg_rdata[ST_DROPPED]                    = dropped_r;
        o_reg_rdata[ST_NO_SESSION]                 = no_session_r;
        o_reg_rdata[ST_FALLBACK]                   = fallback_r;
        o_reg_rdata[ST_HEADER_ERROR]               = header_error_r;
        o_reg_rdata[ST_APPLY_RERUN]                = apply_rerun_r;
        o_reg_rdata[ST_CMD_REFUSED]                = cmd_refused_r;
        o_reg_rdata[ST_LIST_FULL]                  = list_full_r;
        o_reg_rdata[ST_LOADED]                     = loaded_r;
        o_reg_rdata[ST_COMMAND_MSB:ST_COMMAND_LSB] = status_cmd_r;
      end
      REG_RESULT:      o_reg_rdata = {20'b0, result_cmd_r, result_r};
      REG_SESSIONS:    o_reg_rdata = {applied_start_r, failed_r, passed_r};
      REG_FUSE_END:    o_reg_rdata = {16'b0, fuse_end_r};
      REG_FAIL_ADDR:   o_reg_rdata = {16'b0, fail_addr_r};
      REG_FUSE_DATA:   o_reg_rdata = fuse_data_r;
      REG_PULSE_WIDTH: o_reg_rdata = {16'b0, pulse_width_r};
      REG_PROG_TIMING: o_reg_rdata = {prog_hold_r, prog_setup_r};
      REG_MAX_PULSES:  o_reg_rdata = {28'b0, max_pulses_r};
      default:         o_reg_rdata = '0;
    endcase
  end

  always_comb begin
    case (i_reg_addr)
      REG_COMMAND, REG_KEY, REG_PULSE_WIDTH, REG_PROG_TIMING, REG_MAX_PULSES: o_reg_hit = 1'b1;
      REG_STATUS, REG_RESULT, REG_SESSIONS, REG_FUSE_END, REG_FAIL_ADDR, REG_FUSE_DATA:
      o_reg_hit = !i_reg_write;
      default: o_reg_hit = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Chain ownership
  // ---------------------------------------------------------------------------
  assign o_chain_shift   = access_r ? i_node_shift : i_own_shift;
  assign o_chain_in      = access_r ? i_node_scan_in : i_own_in;
  assign o_chain_capture = access_r ? i_node_capture : i_own_capture;
  assign o_chain_update  = access_r ? i_node_update : i_own_update;
  assign o_chain_clear   = !access_r && i_own_clear;
  assign o_node_scan_out = access_r && i_chain_out;

  // ---------------------------------------------------------------------------
  // Commands and status
  // ---------------------------------------------------------------------------
  always_comb begin
    read_state_nxt    = read_state_r;
    command_nxt       = command_r;
    key_nxt           = key_r;
    pulse_width_nxt   = pulse_width_r;
    prog_setup_nxt    = prog_setup_r;
    prog_hold_nxt     = prog_hold_r;
    max_pulses_nxt    = max_pulses_r;
    result_nxt        = result_r;
    result_cmd_nxt    = result_cmd_r;
    status_cmd_nxt    = status_cmd_r;
    access_nxt        = access_r;
    dropped_nxt       = dropped_r;
    no_session_nxt    = no_session_r;
    fallback_nxt      = fallback_r;
    header_error_nxt  = header_error_r;
    apply_rerun_nxt   = apply_rerun_r;
    cmd_refused_nxt   = cmd_refused_r;
    list_full_nxt     = list_full_r;
    loaded_nxt        = loaded_r;
    repair_valid_nxt  = repair_valid_r;
    repair_error_nxt  = repair_error_r;
    passed_nxt        = passed_r;
    failed_nxt        = failed_r;
    applied_start_nxt = applied_start_r;
    fuse_end_nxt      = fuse_end_r;
    fail_addr_nxt     = fail_addr_r;
    fuse_data_nxt     = fuse_data_r;

    load_begin        = 1'b0;
    o_program_start   = 1'b0;
    o_req_valid       = 1'b0;
    o_req_addr        = '0;
    o_req_margin      = 1'b0;

    // Register writes
    if (i_reg_write) begin
      case (i_reg_addr)
        REG_KEY:         key_nxt = i_reg_wdata;
        REG_PULSE_WIDTH: pulse_width_nxt = i_reg_wdata[15:0];
        REG_PROG_TIMING: begin
          prog_setup_nxt = i_reg_wdata[15:0];
          prog_hold_nxt  = i_reg_wdata[31:16];
        end
        REG_MAX_PULSES:  max_pulses_nxt = i_reg_wdata[3:0];
        default:         ;
      endcase
    end
    if (command_write && (i_reg_wdata[CMD_W-1:0] == CMD_PROGRAM)) key_nxt = '0;
    if (command_write && busy) cmd_refused_nxt = 1'b1;

    // Commands
    if (command_take) begin
      command_nxt          = command_t'(i_reg_wdata);
      command_nxt.reserved = '0;
      cmd_refused_nxt      = 1'b0;
      status_cmd_nxt       = i_reg_wdata[CMD_W-1:0];
      case (i_reg_wdata[CMD_W-1:0])
        CMD_LOAD: begin
          if (access_r) result_nxt = RES_REFUSED_CHAIN_HELD;
          else load_begin = 1'b1;
        end
        CMD_PROGRAM: begin
          if (access_r) result_nxt = RES_REFUSED_CHAIN_HELD;
          else if (key_r != PROGRAM_KEY) result_nxt = RES_REFUSED_KEY;
          else if (!loaded_r) result_nxt = RES_REFUSED_NOT_LOADED;
          else if (dropped_r) result_nxt = RES_REFUSED_DROPPED;
          else o_program_start = 1'b1;
        end
        CMD_READ_FUSE: begin
          if (i_reg_wdata[31:16] > 16'(LAST_WORD)) result_nxt = RES_REFUSED_ADDRESS;
          else read_state_nxt = S_READ;
        end
        CMD_CHAIN_ACCESS: begin
          access_nxt = 1'b1;
          result_nxt = RES_OK;
        end
        CMD_CHAIN_RELEASE: begin
          access_nxt = 1'b0;
          result_nxt = RES_OK;
        end
        default: result_nxt = RES_REFUSED_UNKNOWN;
      endcase
    end

    // READ_FUSE
    case (read_state_r)
      S_READ: begin
        o_req_valid  = 1'b1;
        o_req_addr   = {command_r.word[WORD_ADDR_W-1:0], 5'b0};
        o_req_margin = command_r.margin;
        if (i_req_ready) read_state_nxt = S_READ_WAIT;
      end
      S_READ_WAIT: begin
        if (read_done) begin
          if (i_timeout) begin
            result_nxt = RES_BUSY_TIMEOUT;
          end else begin
            result_nxt    = RES_OK;
            fuse_data_nxt = i_rdata;
          end
          read_state_nxt = S_IDLE;
        end
      end
      default: ;
    endcase

    // Load pass
    if (i_counts_clear) begin
      passed_nxt = '0;
      failed_nxt = '0;
    end
    if (i_passed_add && (passed_r != '1)) passed_nxt = passed_r + 1'b1;
    if (i_failed_add && (failed_r != '1)) failed_nxt = failed_r + 1'b1;
    if (i_header_error) header_error_nxt = 1'b1;
    if (i_list_full) list_full_nxt = 1'b1;
    if (i_apply_rerun) apply_rerun_nxt = 1'b1;
    if (i_applied) applied_start_nxt = i_applied_start;
    if (i_load_finish) begin
      result_nxt = i_load_outcome;
      repair_valid_nxt = 1'b1;
      repair_error_nxt = (i_load_outcome == RES_APPLY_FAILED)
          || (i_load_outcome == RES_BUSY_TIMEOUT);
      no_session_nxt = !i_load_found && i_load_end_ok;
      fallback_nxt = i_load_fallback;
      loaded_nxt = i_load_end_ok && !header_error_r;
      if (i_load_end_ok) fuse_end_nxt = i_load_end_addr;
      if (!i_load_found) applied_start_nxt = '0;
    end

    // Program pass
    if (i_program_result_write) result_nxt = i_program_result;
    if (i_fail_write) fail_addr_nxt = i_fail_addr;
    if (i_program_end_write) fuse_end_nxt = i_program_end_addr;

    // Load and autoload start
    if (load_begin || i_load_starting) begin
      repair_valid_nxt = 1'b0;
      repair_error_nxt = 1'b0;
      no_session_nxt   = 1'b0;
      fallback_nxt     = 1'b0;
      header_error_nxt = 1'b0;
      apply_rerun_nxt  = 1'b0;
      list_full_nxt    = 1'b0;
      loaded_nxt       = 1'b0;
      if (load_begin) dropped_nxt = 1'b0;
    end

    if (drop) dropped_nxt = 1'b1;

    // RESULT takes the command code with its result, when the command ends
    if (command_take && idle_nxt) result_cmd_nxt = i_reg_wdata[CMD_W-1:0];
    if (busy && idle_nxt) result_cmd_nxt = status_cmd_r;
  end

  assign o_load_start = load_begin;
  assign o_busy       = busy;
  assign o_read_state = read_state_r;
  assign o_access     = access_r;
  assign o_status_cmd = status_cmd_r;

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r    <= S_IDLE;
      command_r       <= '0;
      key_r           <= '0;
      pulse_width_r   <= PULSE_WIDTH_RESET;
      prog_setup_r    <= PROG_SETUP_RESET;
      prog_hold_r     <= PROG_HOLD_RESET;
      max_pulses_r    <= MAX_PULSES_RESET;
      result_r        <= RES_NONE;
      result_cmd_r    <= '0;
      status_cmd_r    <= '0;
      access_r        <= 1'b0;
      dropped_r       <= 1'b0;
      no_session_r    <= 1'b0;
      fallback_r      <= 1'b0;
      header_error_r  <= 1'b0;
      apply_rerun_r   <= 1'b0;
      cmd_refused_r   <= 1'b0;
      list_full_r     <= 1'b0;
      loaded_r        <= 1'b0;
      repair_valid_r  <= 1'b0;
      repair_error_r  <= 1'b0;
      passed_r        <= '0;
      failed_r        <= '0;
      applied_start_r <= '0;
      fuse_end_r      <= '0;
      fail_addr_r     <= '0;
      fuse_data_r     <= '0;
    end else begin
      read_state_r    <= read_state_nxt;
      command_r       <= command_nxt;
      key_r           <= key_nxt;
      pulse_width_r   <= pulse_width_nxt;
      prog_setup_r    <= prog_setup_nxt;
      prog_hold_r     <= prog_hold_nxt;
      max_pulses_r    <= max_pulses_nxt;
      result_r        <= result_nxt;
      result_cmd_r    <= result_cmd_nxt;
      status_cmd_r    <= status_cmd_nxt;
      access_r        <= access_nxt;
      dropped_r       <= dropped_nxt;
      no_session_r    <= no_session_nxt;
      fallback_r      <= fallback_nxt;
      header_error_r  <= header_error_nxt;
      apply_rerun_r   <= apply_rerun_nxt;
      cmd_refused_r   <= cmd_refused_nxt;
      list_full_r     <= list_full_nxt;
      loaded_r        <= loaded_nxt;
      repair_valid_r  <= repair_valid_nxt;
      repair_error_r  <= repair_error_nxt;
      passed_r        <= passed_nxt;
      failed_r        <= failed_nxt;
      applied_start_r <= applied_start_nxt;
      fuse_end_r      <= fuse_end_nxt;
      fail_addr_r     <= fail_addr_nxt;
      fuse_data_r     <= fuse_data_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_pulse_width  = pulse_width_r;
  assign o_prog_setup   = prog_setup_r;
  assign o_prog_hold    = prog_hold_r;
  assign o_max_pulses   = max_pulses_r;
  assign o_fuse_end     = fuse_end_r;
  assign o_repair_valid = repair_valid_r;
  assign o_repair_error = repair_error_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_chain_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_r |-> !(i_own_shift || i_own_capture || i_own_update || i_own_clear));

  a_valid_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_repair_valid
  ) |-> $past(
      o_chain_update
  ));

endmodule
